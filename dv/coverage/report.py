#!/usr/bin/env python3
import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

COVER_FILE = "dv/coverage/tvr_cover.sv"


def fail(message):
    print(f"COVERAGE FAILED: {message}", flush=True)
    sys.exit(1)


def coverage_tool(*args):
    result = subprocess.run(["verilator_coverage", *args], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode:
        fail(f"verilator_coverage {' '.join(args)} stopped with code {result.returncode}\n{result.stdout}")
    return result.stdout


def read_points(data):
    """(type, file, line, comment, count) of every point of a data file."""
    points = []
    for number, text in enumerate(data.read_text().splitlines(), 1):
        found = re.fullmatch(r"C '(.*)' (\d+)", text)
        keys = dict(re.findall("\x01([^\x02]*)\x02([^\x01]*)", found[1])) if found else {}
        if not found and text.strip() and not text.startswith("#"):
            fail(f"{data}:{number}: unexpected line")
        if found and not {"t", "f", "l"} <= keys.keys():
            fail(f"{data}:{number}: point without type, file or line")
        points += [(keys["t"], keys["f"], int(keys["l"]), keys.get("o", ""), int(found[2]))] if found else []
    return points


def read_lines(data, out):
    """{file: {line: count}} from the lcov DA records of the line and branch points."""
    lines = {}
    for kind in ("line", "branch"):
        info = out / f"{kind}.info"
        coverage_tool("--write-info", str(info), "--filter-type", kind, str(data))
        source = None
        for number, text in enumerate(info.read_text().splitlines() if info.is_file() else ["no file"], 1):
            tag, _, value = text.partition(":")
            if tag == "SF":
                source = lines.setdefault(value, {})
            elif tag in ("DA", "BRDA") and source is None:
                fail(f"{info}:{number}: record outside a source file")
            elif tag == "DA":
                line, count = map(int, value.split(",")[:2])
                source[line] = max(source.get(line, 0), count)
            elif tag not in ("TN", "BRDA", "BRF", "BRH", "LF", "LH") and text != "end_of_record":
                fail(f"{info}:{number}: unexpected record '{text}'")
    return lines


def block_end(lines, start, kind):
    """Index of the last line of the directive, statement or function that opens at lines[start]."""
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


def read_exclusions(path, sources, build):
    """Excluded and unreachable (file, line) pairs, a row per rule, and the excluded cover points."""
    excluded, unreachable, rules, covers = set(), set(), [], {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        fields = [field.strip() for field in text.split("|")]
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        if len(fields) != 4 or not all(fields):
            fail(f"{path}:{number}: expected 'files | kind | text | reason'")
        pattern, kind, match, reason = fields
        if kind == "cover" and not set(pattern.split(",")) <= {"large", "small"}:
            fail(f"{path}:{number}: a cover rule names its builds, large or small")
        if kind == "cover":
            covers.update({match: reason} if build in pattern.split(",") else {})
            continue
        if kind not in ("block", "unreachable"):
            fail(f"{path}:{number}: kind must be block, unreachable or cover")

        count = 0
        for source in (s for s in sources if fnmatch.fnmatch(s, pattern)):
            lines = pathlib.Path(source).read_text().splitlines()
            for index in (i for i, line in enumerate(lines) if line.strip().startswith(match)):
                end = block_end(lines, index, kind)
                if end is None:
                    fail(f"{path}:{number}: no end of the block at {source}:{index + 1}")
                excluded |= {(source, n) for n in range(index + 1, end + 2)}
                unreachable |= {(source, n) for n in range(index + 1, end + 2)} if kind == "unreachable" else set()
                count += 1
        if count == 0 or (kind == "unreachable" and count != 1):
            fail(f"{path}:{number}: '{match}' matches {count} lines in {pattern}" + (", not one" if count else ""))
        rules.append(f"  {pattern} {kind} '{match}' x{count}")
    return excluded, unreachable, rules, covers


def cover_points(points, excluded, tests, out):
    """Print each cover point of the test plan, and return why the target fails, or ''."""
    counts = {}
    for kind, source, line, name, count in points:
        if kind == "user" and source == COVER_FILE and name in counts:
            fail(f"cover point {name} appears twice in the data")
        counts.update({name: (line, count)} if kind == "user" and source == COVER_FILE else {})
    if not counts:
        fail(f"no cover point of {COVER_FILE} in the data, built without --coverage-user?")

    # a point under an if on NUM_PHASES exists only on the builds with that many phases
    guard = 0
    for text in pathlib.Path(COVER_FILE).read_text().splitlines():
        found = re.match(r"\s*if \(NUM_PHASES >= (\d+)\) begin", text)
        guard = int(found[1]) if found else (0 if re.match(r"\s*end\b", text) else guard)
        label = re.match(r"\s*(c_\w+)\s*:", text)
        if label and label[1] not in counts and guard == 0:
            fail(f"cover point {label[1]} is not in the data")
    if set(excluded) - set(counts):
        fail(f"exclusion names cover point {sorted(set(excluded) - set(counts))[0]}, which this build does not have")

    hits = {}
    for data in sorted(pathlib.Path(tests).glob("*.dat")) or fail(f"no coverage data of single tests in {tests}"):
        for kind, source, _, name, count in read_points(data):
            if kind == "user" and source == COVER_FILE and count > 0:
                hits.setdefault(name, []).append(data.stem)
    missed = [name for name, (_, count) in counts.items() if count == 0 and name not in excluded]
    wrong = [name for name, (_, count) in counts.items() if count > 0 and name in excluded]
    rows = []
    print(f"cover points: {len(counts)}")
    for name, (line, count) in sorted(counts.items(), key=lambda item: item[1][0]):
        verdict = "excluded" if name in excluded else ("hit" if count else "MISSED")
        print(f"  {name:26s} {count:9d}  {verdict:8s} {len(hits.get(name, [])):3d} tests")
        rows.append(f"{name} {count} {verdict} {' '.join(hits.get(name, []))}\n")
    (out / "cover.txt").write_text("".join(rows))
    print(f"cover points hit {len(counts) - len(missed) - len(excluded)}, missed {len(missed)}, excluded "
          f"{len(excluded)}; the tests that hit each point are listed in {out / 'cover.txt'}")
    return "; ".join(([f"cover points never hit: {', '.join(missed)}"] if missed else []) +
                     ([f"cover points excluded but hit: {', '.join(wrong)}"] if wrong else []))


def figures(name, counts):
    return f"{name:20s} " + " ".join(f"{hit:5d}/{found:<5d}" + (f"{100.0 * hit / found:5.1f}%" if found else "    -")
                                     for hit, found in (counts[:2], counts[2:]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--out", required=True, help="folder for the lcov files and the cover point list")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, required=True, help="lowest passing total, percent")
    parser.add_argument("--build", required=True, choices=("large", "small"))
    parser.add_argument("--tests", required=True, help="folder of the data file of each test")
    args = parser.parse_args()
    data, out = pathlib.Path(args.data), pathlib.Path(args.out)
    if not data.is_file():
        fail(f"no coverage data {data}")
    sources = re.findall(r"^\s*(rtl/\S+\.sv)\s*$", pathlib.Path("rtl/tvr.f").read_text(), re.M)
    excluded, unreachable, rules, cover_excluded = read_exclusions(pathlib.Path(args.exclusions), sources,
                                                                   args.build)
    lines = read_lines(data, out)
    if not any(source in lines for source in sources):
        fail("no line coverage of the RTL in the data")

    # Branches are counted as points, because lcov lists a branch again on every line of a
    # nested branch inside it.
    points = read_points(data)
    branches = [p for p in points if p[0] == "branch"]
    summary = re.search(r"^\s*branch\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)",
                        coverage_tool("--report", "summary", str(data)), re.M)
    if not summary or (int(summary[1]), int(summary[2])) != (sum(p[4] > 0 for p in branches), len(branches)):
        fail("the branch points read here disagree with verilator_coverage --report summary")

    # FIGURES PER UNIT
    totals, dropped = [0, 0, 0, 0], [0, 0]
    print(f"{'unit':20s} {'lines':>16s} {'branches':>16s}")
    for source in sources:
        mine = lines.get(source, {})
        reached = [n for n, count in mine.items() if count > 0 and (source, n) in unreachable]
        if reached:
            fail(f"{source}:{reached[0]} is excluded as unreachable but was reached")
        kept_lines = [count for n, count in mine.items() if (source, n) not in excluded]
        kept_branches = [p[4] for p in branches if p[1] == source and (source, p[2]) not in excluded]
        dropped[0] += len(mine) - len(kept_lines)
        dropped[1] += sum(p[1] == source for p in branches) - len(kept_branches)
        counts = [sum(c > 0 for c in kept_lines), len(kept_lines), sum(c > 0 for c in kept_branches),
                  len(kept_branches)]
        totals = [t + c for t, c in zip(totals, counts)]
        if mine or re.search(r"^\s*module\s", pathlib.Path(source).read_text(), re.M):
            print(figures(pathlib.Path(source).stem, counts))
    print(figures("total", totals))
    print(f"excluded {dropped[0]} lines and {dropped[1]} branches:\n" + "\n".join(rules))
    cover_fails = cover_points(points, cover_excluded, args.tests, out)

    # VERDICT
    if not totals[1] or not totals[3]:
        fail("no lines or no branches counted")
    if cover_fails:
        fail(cover_fails)
    short = [name for name, hit, found in (("lines", *totals[:2]), ("branches", *totals[2:]))
             if 100.0 * hit / found < args.min]
    if short:
        fail(f"{' and '.join(short)} below {args.min:g}%")
    print(f"COVERAGE PASSED: lines and branches at or above {args.min:g}%, every cover point hit or excluded")
    return 0


if __name__ == "__main__":
    sys.exit(main())
