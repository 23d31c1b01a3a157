#!/usr/bin/env python3
"""Print the line and branch coverage of the RTL from merged Verilator coverage data."""
import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

RTL_LIST = "rtl/tvr.f"
COVER_FILE = "dv/coverage/tvr_cover.sv"


def fail(message):
    print(f"COVERAGE FAILED: {message}", flush=True)
    sys.exit(1)


def write_info(data, info, kind):
    command = ["verilator_coverage", "--write-info", str(info), "--filter-type", kind, str(data)]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not info.is_file():
        fail(f"{' '.join(command)} stopped with code {result.returncode}\n{result.stdout}")
    return read_info(info)


def read_info(info):
    """Return {file: {line: count}} from the DA records of an lcov file."""
    records = {}
    source = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        tag, _, value = text.partition(":")
        if tag == "SF":
            source = value
            records.setdefault(source, {})
        elif tag in ("DA", "BRDA") and source is None:
            fail(f"{info}:{number}: record outside a source file")
        elif tag == "DA":
            line, count = value.split(",")[:2]
            lines = records[source]
            lines[int(line)] = max(lines.get(int(line), 0), int(count))
        elif tag in ("TN", "BRDA", "BRF", "BRH", "LF", "LH") or text == "end_of_record":
            continue
        else:
            fail(f"{info}:{number}: unexpected record '{text}'")
    return records


def read_points(data):
    """Return (type, file, line, comment, count) for each point of a coverage data file."""
    points = []
    for number, text in enumerate(data.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        found = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not found:
            fail(f"{data}:{number}: unexpected line")
        keys = dict(re.findall("\x01([^\x02]*)\x02([^\x01]*)", found.group(1)))
        if not {"t", "f", "l"} <= keys.keys():
            fail(f"{data}:{number}: point without type, file or line")
        points.append((keys["t"], keys["f"], int(keys["l"]), keys.get("o", ""),
                       int(found.group(2))))
    return points


def check_summary(data, points):
    """Stop unless the branch points read here agree with the summary of verilator_coverage."""
    command = ["verilator_coverage", "--report", "summary", str(data)]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    found = re.search(r"^\s*branch\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", result.stdout, re.M)
    if result.returncode != 0 or not found:
        fail(f"{' '.join(command)} gave no branch summary\n{result.stdout}")
    branches = [p for p in points if p[0] == "branch"]
    mine = (sum(1 for p in branches if p[4] > 0), len(branches))
    if mine != (int(found.group(1)), int(found.group(2))):
        fail(f"branch points read {mine[0]}/{mine[1]}, verilator_coverage reports "
             f"{found.group(1)}/{found.group(2)}")


def block_end(lines, start, kind):
    """Return the index of the last line of the block that opens at lines[start]."""
    first = lines[start].strip()
    if kind == "block":
        opens, closes = r"^`(ifdef|ifndef)\b", r"^`endif\b"
    elif first.startswith("function"):
        opens, closes = r"^function\b", r"^endfunction\b"
    elif re.search(r"\bbegin$", first):
        opens, closes = r"\bbegin\b", r"\bend\b"
    else:
        return start
    depth = 0
    for index in range(start, len(lines)):
        text = lines[index].split("//")[0].strip()
        depth += len(re.findall(opens, text)) - len(re.findall(closes, text))
        if depth == 0:
            return index
    return None


def load_exclusions(path, sources, build):
    """Return the excluded (file, line) pairs, the unreachable ones, a row per rule and the
    cover points excluded on this build with their reasons."""
    excluded = set()
    unreachable = set()
    rows = []
    covers = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 4 or not all(fields):
            fail(f"{path}:{number}: expected 'files | kind | text | reason'")
        pattern, kind, match, reason = fields
        if kind == "cover":
            builds = pattern.split(",")
            if not set(builds) <= {"large", "small"}:
                fail(f"{path}:{number}: a cover rule names its builds, large or small")
            if build in builds:
                covers[match] = reason
            continue
        if kind not in ("block", "unreachable"):
            fail(f"{path}:{number}: kind must be block, unreachable or cover")
        count = 0
        for source in sources:
            if not fnmatch.fnmatch(source, pattern):
                continue
            lines = pathlib.Path(source).read_text().splitlines()
            for index, line in enumerate(lines):
                if not line.strip().startswith(match):
                    continue
                end = block_end(lines, index, kind)
                if end is None:
                    fail(f"{path}:{number}: no end of the block at {source}:{index + 1}")
                span = {(source, n) for n in range(index + 1, end + 2)}
                excluded |= span
                if kind == "unreachable":
                    unreachable |= span
                count += 1
        if count == 0:
            fail(f"{path}:{number}: '{match}' matches nothing in {pattern}")
        if kind == "unreachable" and count != 1:
            fail(f"{path}:{number}: '{match}' matches {count} lines in {pattern}, not one")
        rows.append((pattern, kind, match, count))
    return excluded, unreachable, rows, covers


def cover_labels(path):
    """Return (label, guard) for each cover property of the test-plan module, where guard is
    the phase count its generate block needs, or 0."""
    labels = []
    guard = 0
    for text in pathlib.Path(path).read_text().splitlines():
        found = re.match(r"\s*if \(NUM_PHASES >= (\d+)\) begin", text)
        if found:
            guard = int(found.group(1))
        elif re.match(r"\s*end\b", text):
            guard = 0
        found = re.match(r"\s*(c_\w+)\s*:", text)
        if found:
            labels.append((found.group(1), guard))
    if not labels:
        fail(f"no cover property in {path}")
    return labels


def test_hits(folder):
    """Return {cover point: [tests that hit it]} from the data file of each test."""
    hits = {}
    files = sorted(pathlib.Path(folder).glob("*.dat"))
    if not files:
        fail(f"no coverage data of single tests in {folder}")
    for data in files:
        for kind, source, _, name, count in read_points(data):
            if kind == "user" and source == COVER_FILE and count > 0:
                hits.setdefault(name, []).append(data.stem)
    return hits


def cover_report(points, excluded, hits, out):
    """Print every cover point of the test plan with its count, and return the reason the
    target fails, or an empty string."""
    counts = {}
    for kind, source, line, name, count in points:
        if kind == "user" and source == COVER_FILE:
            if name in counts:
                fail(f"cover point {name} appears twice in the data")
            counts[name] = (line, count)
    if not counts:
        fail(f"no cover point of {COVER_FILE} in the data, built without --coverage-user?")
    built = set(counts)
    for label, guard in cover_labels(COVER_FILE):
        if label not in built and guard == 0:
            fail(f"cover point {label} is not in the data")
    unknown = sorted(set(excluded) - built)
    if unknown:
        fail(f"exclusion names cover point {unknown[0]}, which this build does not have")

    missed = []
    wrong = []
    rows = []
    print(f"cover points: {len(counts)}")
    for name, (line, count) in sorted(counts.items(), key=lambda item: item[1][0]):
        tests = hits.get(name, [])
        if name in excluded:
            verdict = "excluded"
            if count > 0:
                wrong.append(name)
        else:
            verdict = "hit" if count > 0 else "MISSED"
            if count == 0:
                missed.append(name)
        print(f"  {name:26s} {count:9d}  {verdict:8s} {len(tests):3d} tests")
        rows.append(f"{name} {count} {verdict} {' '.join(tests)}\n")
    (out / "cover.txt").write_text("".join(rows))
    print(f"cover points hit {len(counts) - len(missed) - len(excluded)}, "
          f"missed {len(missed)}, excluded {len(excluded)}; the tests that hit each point "
          f"are listed in {out / 'cover.txt'}")
    reasons = []
    if missed:
        reasons.append(f"cover points never hit: {', '.join(missed)}")
    if wrong:
        reasons.append(f"cover points excluded but hit: {', '.join(wrong)}")
    return "; ".join(reasons)


def percent(hit, found):
    return f"{100.0 * hit / found:5.1f}%" if found else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--out", required=True, help="folder for the lcov files and the list of misses")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, required=True, help="lowest passing total, percent")
    parser.add_argument("--build", required=True, choices=("large", "small"))
    parser.add_argument("--tests", required=True, help="folder of the data file of each test")
    args = parser.parse_args()

    data = pathlib.Path(args.data)
    out = pathlib.Path(args.out)
    if not data.is_file():
        fail(f"no coverage data {data}")
    sources = [line.strip() for line in pathlib.Path(RTL_LIST).read_text().splitlines()
               if re.fullmatch(r"rtl/\S+\.sv", line.strip())]
    excluded, unreachable, exclusion_rows, cover_excluded = load_exclusions(
        pathlib.Path(args.exclusions), sources, args.build)

    # Lines are the DA records of line and branch points. Branches are counted as points,
    # because lcov lists a branch again on every line of a nested branch inside it.
    line_info = write_info(data, out / "line.info", "line")
    branch_info = write_info(data, out / "branch.info", "branch")
    if not any(source in line_info for source in sources):
        fail("no line coverage of the RTL in the data")
    points = read_points(data)
    check_summary(data, points)

    rows = []
    misses = []
    totals = [0, 0, 0, 0]
    dropped = [0, 0]
    for source in sources:
        lines = dict(line_info.get(source, {}))
        for line, count in branch_info.get(source, {}).items():
            lines[line] = max(lines.get(line, 0), count)
        branches = [(p[2], p[3], p[4]) for p in points if p[0] == "branch" and p[1] == source]
        is_module = re.search(r"^\s*module\s", pathlib.Path(source).read_text(), re.M)

        reached = [n for n, c in lines.items() if c > 0 and (source, n) in unreachable]
        if reached:
            fail(f"{source}:{reached[0]} is excluded as unreachable but was reached")
        kept_lines = {n: c for n, c in lines.items() if (source, n) not in excluded}
        kept_branches = [b for b in branches if (source, b[0]) not in excluded]
        dropped[0] += len(lines) - len(kept_lines)
        dropped[1] += len(branches) - len(kept_branches)
        counts = [sum(1 for c in kept_lines.values() if c > 0), len(kept_lines),
                  sum(1 for b in kept_branches if b[2] > 0), len(kept_branches)]
        totals = [t + c for t, c in zip(totals, counts)]
        if is_module or lines:
            rows.append((pathlib.Path(source).stem, counts))

        text = pathlib.Path(source).read_text().splitlines()
        misses += [f"{source}:{n}: line  {text[n - 1].strip()}"
                   for n, c in sorted(kept_lines.items()) if c == 0]
        misses += [f"{source}:{n}: {name:5s} {text[n - 1].strip()}"
                   for n, name, c in sorted(kept_branches) if c == 0]

    print(f"{'unit':20s} {'lines':>16s} {'branches':>16s}")
    for name, (lh, lf, bh, bf) in rows:
        print(f"{name:20s} {lh:5d}/{lf:<5d}{percent(lh, lf)} {bh:5d}/{bf:<5d}{percent(bh, bf)}")
    lh, lf, bh, bf = totals
    print(f"{'total':20s} {lh:5d}/{lf:<5d}{percent(lh, lf)} {bh:5d}/{bf:<5d}{percent(bh, bf)}")

    print(f"excluded {dropped[0]} lines and {dropped[1]} branches:")
    for pattern, kind, match, count in exclusion_rows:
        print(f"  {pattern} {kind} '{match}' x{count}")

    covers = sorted((p[1], p[2], p[3], p[4]) for p in points
                    if p[0] == "user" and p[1] in sources)
    print(f"cover properties in the RTL: {len(covers)}, hit {sum(1 for c in covers if c[3] > 0)}")
    for source, line, comment, count in covers:
        if count == 0:
            print(f"  not hit: {source}:{line} {comment}")
    cover_fails = cover_report(points, cover_excluded, test_hits(args.tests), out)

    (out / "misses.txt").write_text("".join(f"{m}\n" for m in misses))
    print(f"missed lines and branches are listed in {out / 'misses.txt'}")

    if not lf or not bf:
        fail("no lines or no branches counted")
    if cover_fails:
        fail(cover_fails)
    short = [name for name, hit, found in (("lines", lh, lf), ("branches", bh, bf))
             if 100.0 * hit / found < args.min]
    if short:
        fail(f"{' and '.join(short)} below {args.min:g}%")
    print(f"COVERAGE PASSED: lines and branches at or above {args.min:g}%, "
          "every cover point hit or excluded")
    return 0


if __name__ == "__main__":
    sys.exit(main())
