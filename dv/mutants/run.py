#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from draw import COLUMNS, ROOT, TABLE, TOKEN_RE, read_table, shape  # noqa: E402

PACKAGE_FILE = "rtl/tvr_mutant_pkg.sv"
PACKAGE_TEXT = """// Row of the mutation table picked by +MUTANT=M<n>, or 0 for none.
package tvr_mutant_pkg;
  function automatic int from_plusarg();
    int row = 0;
    if (!$value$plusargs("MUTANT=M%d", row)) row = 0;
    return row;
  endfunction

  int row = from_plusarg();
endpackage
"""
MAX_WAIVERS, NEAR = 2, 100  # rows, lines
BUILD_TIMEOUT, BASELINE_TIMEOUT, EQY_TIMEOUT, TEST_TIMEOUT_MIN = 3600, 1200, 1800, 120  # seconds
TEST_TIMEOUT_FACTOR, WRAP_TIMEOUT_FACTOR = 5, 3  # times the baseline, times a build limit
PASSING = ("killed", "equivalent", "waived")
RESULTS = PASSING + ("survived", "gone", "ambiguous", "build-error", "timeout", "not-run")
SIM_LINE_RE = re.compile(r'^\s*("\$out/[^"]+"[^>\n]*?)\s*>\s*"\$out/sim\.log"', re.M)


def norm(code):
    return " ".join(TOKEN_RE.findall(code.split("//")[0]))


def source(path):
    return (ROOT / path).read_text().split("\n") if (ROOT / path).is_file() else []


def benches(command):
    return re.findall(r"\{bdir\}/(\w+)/sim", command)


def skipped(names):
    """Defines that leave out of the top testbench every test family that holds none of the names."""
    text = "".join(path.read_text() for path in (ROOT / "dv" / "tests").glob("*.svh"))
    return [f"+define+TVR_TB_SKIP_{family.upper()}" for family, body in
            re.findall(r"task automatic run_(\w+)_test\b(.*?)endtask", text, re.S)
            if not names & set(re.findall(r'"(\w+)"\s*:', body))]


def tail(text, count=1):
    return " | ".join([line.strip() for line in text.splitlines() if line.strip()][-count:]) or "no output"


def execute(command, cwd, env, timeout):
    """(output, exit code), or (output, None) once the whole process group was ended late."""
    process = subprocess.Popen(command, shell=isinstance(command, str), cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace", start_new_session=True)
    try:
        return process.communicate(timeout=timeout)[0], process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        return process.communicate()[0], None


def locate(lines, number, old):
    """The row's own line, else the one copy within NEAR lines, else the one copy in the file."""
    found = [n for n, text in enumerate(lines, 1) if norm(text) == norm(old)]
    near = [n for n in found if abs(n - number) <= NEAR]
    if number in found:
        return number, ""
    if len(near) == 1 or (not near and len(found) == 1):
        return (near or found)[0], f"line moved from {number} to {(near or found)[0]}; "
    if found:
        return None, f"old text of line {number} is on lines {', '.join(map(str, found))}, give the row its line"
    return None, f"old text of line {number} is gone"


def put(lines, number, text):
    lines[number - 1] = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())] + text


def width_sign(text):
    found = re.fullmatch(r"(\d+)'([sS]?)[bBoOdDhH][0-9a-fA-F_]+", text)
    return (int(found[1]), bool(found[2])) if found else ((32, True) if text.isdigit() else None)


def condition(code):
    found, level = re.match(r"(end\s+)?(else\s+)?if\s*\(", code), 1
    for k in range(found.end() if found else len(code), len(code)):
        level += (code[k] == "(") - (code[k] == ")")
        if level == 0:
            return code[:found.end()], code[found.end():k].strip(), code[k:]
    return None


def choice(old, new, sel):
    """The old code rewritten to take the new code when sel holds, or None. A form (prefix, old part,
    new part, suffix) is used only if it gives back both texts."""
    forms, (before, after), (shape_old, shape_new) = [], map(condition, (old, new)), map(shape, (old, new))
    if before and after:
        forms.append((before[0], before[1], after[1], before[2], ""))
    if shape_old and shape_new and shape_old[0] == shape_new[0] != "if" and not re.search(
            r"\b(begin|end|else|if|case|for|fork|assert)\b", old + " " + new):
        o, n = shape_old[1], shape_new[1]
        if o["head"].startswith("assign") and n["head"].startswith("assign") and o["lhs"] == n["lhs"]:
            forms.append((f"assign {o['lhs']} = ", o["body"].strip(), n["body"].strip(), ";", f"type({o['lhs']})'"))
        elif not o["head"].startswith("assign") and not n["head"].startswith("assign"):
            forms.append(("", old, new, "", "statement"))

    # a lone literal of the same width and sign
    old_tok, new_tok = list(TOKEN_RE.finditer(old)), TOKEN_RE.findall(new)
    differ = [k for k in range(len(old_tok)) if len(old_tok) == len(new_tok) and old_tok[k][0] != new_tok[k]]
    if len(differ) == 1 and (width := width_sign(old_tok[differ[0]][0])) and width == width_sign(new_tok[differ[0]]):
        start, end = old_tok[differ[0]].span()
        forms.append((old[:start], old_tok[differ[0]][0], new_tok[differ[0]], old[end:], ""))

    for prefix, old_part, new_part, suffix, kind in forms:
        if norm(prefix + old_part + suffix) == norm(old) and norm(prefix + new_part + suffix) == norm(new):
            if kind == "statement":
                return f"if ({sel}) begin {new_part} end else begin {old_part} end"
            if kind:
                new_part, old_part = f"{kind}({new_part})", f"{kind}({old_part})"
            return f"{prefix}(({sel}) ? ({new_part}) : ({old_part})){suffix}"
    return None


class Runner:

    def __init__(self, args, rows):
        self.args, self.rows, self.wrap = args, rows, shlex.split(args.wrap)
        # the wait for a build slot counts against the limit
        self.build_limit = BUILD_TIMEOUT * (WRAP_TIMEOUT_FACTOR if self.wrap else 1)
        self.work = pathlib.Path(args.bdir).resolve() / "mutants"
        self.home = self.work / "schemata"
        lines = [text.split(None, 3) for text in (ROOT / "dv" / "tests.list").read_text().splitlines()
                 if text.strip() and not text.startswith("#")]
        self.tests = {name: (status, command) for name, builds, status, command in lines
                      if args.build in builds.split(",")}

        self.env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
        if shutil.which("ccache"):
            self.env.update(OBJCACHE="ccache", CCACHE_DIR=str(self.work / "ccache"), CCACHE_NOHASHDIR="1",
                            CCACHE_BASEDIR=str(self.work), CCACHE_SLOPPINESS="include_file_mtime,include_file_ctime")
        self.where, self.placed, self.own, self.results, self.baseline = {}, {}, {}, {}, {}
        self.sims, self.builds = threading.Semaphore(args.jobs), threading.Lock()

    def copy(self, folder, names=("rtl", "dv", "Makefile"), row=None):
        shutil.rmtree(folder, ignore_errors=True)
        shutil.copytree(ROOT, folder, ignore=lambda path, found: [name for name in found if name == "__pycache__" or (
            path == str(ROOT) and name not in names)])
        if row:
            lines = source(row["file"])
            put(lines, self.where[row["id"]][0], row["new"])
            (folder / row["file"]).write_text("\n".join(lines))

    def build(self, folder, bench):
        """Empty once built, else the first error, a newline and the build log."""
        # The precompiled header is left out, because gcc writes a different one on every
        # compile and that would miss the cache for every file that reads it. MAKEFLAGS is
        # passed on, so the build draws its jobs from the pool of make check.
        command = self.wrap + ["make", "-C", str(folder), f"tb-{bench}", f"BUILD={self.args.build}",
                               f"BDIR={folder / 'build'}", f"TB_OPTIONS={' '.join(self.options)}",
                               "VK_PCH_I_FAST=", "VK_PCH_I_SLOW="]
        output, code = execute(command, ROOT, self.env, self.build_limit)
        if code is None:
            return f"timeout: tb-{bench} build over {self.build_limit} s"
        log = folder / "build" / f"{bench}.build.log"
        text = log.read_text(errors="replace") if log.exists() else output
        errors = [line for line in text.splitlines() if line.startswith("%Error")]
        return "" if code == 0 else (errors + [tail(output)])[0] + "\n" + text

    # SCHEMATA COPY
    def make_schemata(self):
        self.copy(self.home)
        files = {}
        for row in (r for r in self.rows if r["id"] not in self.own and r["id"] not in self.results):
            path, number = row["file"], self.where[row["id"]][0]
            lines = files.setdefault(path, source(path))
            code, mark, comment = lines[number - 1].partition("//")
            line = choice(code.strip(), row["new"].split("//")[0].strip(),
                          f"tvr_mutant_pkg::row == {int(row['id'][1:])}")
            if line is None or (path, number) in self.placed.values():
                self.own[row["id"]] = "no form takes a run-time selection" if line is None else "line shared"
            else:
                put(lines, number, f"{line} {mark}{comment}".rstrip())
                self.placed[row["id"]] = (path, number)
        for path, lines in files.items():
            original = source(path)
            changed = {n for n, (a, b) in enumerate(zip(original, lines), 1) if a != b}
            if len(original) != len(lines) or changed != {n for p, n in self.placed.values() if p == path}:
                sys.exit(f"mutants: FAILED, the schemata copy of {path} changes lines that carry no row")
            (self.home / path).write_text("\n".join(lines))

        (self.home / PACKAGE_FILE).write_text(PACKAGE_TEXT)
        for flist in list(self.home.glob("rtl/*.f")) + list(self.home.glob("dv/**/*.f")):
            lines = flist.read_text().split("\n")
            first = next((i for i, text in enumerate(lines) if re.fullmatch(r"rtl/\S+\.sv", text.strip())), None)
            if first is not None:
                flist.write_text("\n".join(lines[:first] + [PACKAGE_FILE] + lines[first:]))

    def build_schemata(self, bench):
        """Rows with an error on their line go back to their old text and to their own copies."""
        start, error = time.time(), self.build(self.home, bench)
        while error:
            errors = set(re.findall(r"^%Error[^:]*: ([\w/.]+):(\d+)", error, re.M))
            blamed = [i for i, (path, number) in self.placed.items() if (path, str(number)) in errors]
            if not blamed:
                sys.exit(f"mutants: FAILED, the schemata tb-{bench} does not build: {error.splitlines()[0]}")
            for row_id in blamed:
                path, number = self.placed.pop(row_id)
                self.own[row_id] = f"error on its line {path}:{number} in the schemata copy"
                lines = (self.home / path).read_text().split("\n")
                lines[number - 1] = source(path)[number - 1]
                (self.home / path).write_text("\n".join(lines))
                print(f"  {row_id} on its own copy: {self.own[row_id]}")
            error = self.build(self.home, bench)
        print(f"schemata tb-{bench}: built [{time.time() - start:.0f}s]")

    # TESTS
    def sim_line(self, folder, name):
        """The simulation line of a test script that builds its own testbench, or None."""
        words = self.tests[name][1].format(build=self.args.build, bdir=folder / "build").split()
        script = (ROOT / words[0]).read_text() if (ROOT / words[0]).is_file() else ""
        found = SIM_LINE_RE.findall(script)
        if len(found) == 1 and len(words) >= 3 and re.search(r"^out=\$\{2:", script, re.M):
            return found[0].replace("$out", words[2])
        return None

    def run_test(self, folder, name, timeout, row_id="", log_dir=None):
        """(verdict, seconds, message) of one test, with the row selected if row_id."""
        # A test script builds its own testbench, so its baseline runs under the wrapper, and a row
        # runs only the script's simulation line and judges it by the script's rule.
        command = self.tests[name][1].format(build=self.args.build, bdir=folder / "build")
        script = not benches(self.tests[name][1])
        if script:
            command = self.sim_line(folder, name) if row_id else shlex.join(self.wrap + ["sh", "-c", command])
        command += f" +MUTANT={row_id}" if row_id else ""
        timeout += self.build_limit if script and not row_id else 0
        with self.sims:
            start = time.time()
            output, code = execute(command, folder, self.env, timeout)
        (log_dir or folder).mkdir(parents=True, exist_ok=True)
        ((log_dir or folder) / f"{name}.log").write_text(output)
        seconds = time.time() - start
        if code is None:
            return "timeout", seconds, f"{name} over {timeout:.0f} s wall clock"
        marks = [line.strip() for line in output.splitlines() if line.startswith("TEST ")]
        last = (marks or [f"TEST FAILED: exit code {code}"])[-1] if script else tail(output)
        if code == 0 and last == "TEST PASSED":
            return "pass", seconds, ""
        if "TEST FAILED: verilator build" in output:
            return "build-error", seconds, f"{name}: verilator build"
        return "fail", seconds, f"{name}: {last}"

    def judge(self, row, folder, select):
        """The tests in order until one fails, then the eqy proof or the waiver of a survivor."""
        note, timeouts = self.where[row["id"]][1], []
        for name in row["tests"]:
            self.ready[name].result()
            if not self.baseline[name][0]:
                return "not-run", f"{name} fails without the fault"
            limit = max(TEST_TIMEOUT_MIN, TEST_TIMEOUT_FACTOR * self.baseline[name][1])
            verdict, _, message = self.run_test(folder, name, limit, select, self.work / row["id"])
            if verdict in ("fail", "build-error"):
                return ("killed" if verdict == "fail" else "build-error"), note + message
            timeouts += [message] if verdict == "timeout" else []
        if timeouts:
            return "timeout", note + "; ".join(timeouts)

        # eqy on the repository rtl/ and a faulty copy of it
        proof = ROOT / "dv" / "mutants" / "equiv" / f"{row['id']}.eqy"
        if proof.is_file():
            folder = self.work / row["id"]
            self.copy(folder / "gate", ("rtl",), row)
            text = proof.read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(folder / "gate"))
            (folder / proof.name).write_text(text)
            output, code = execute(["eqy", "-f", "-d", "eqy", proof.name], folder, self.env, EQY_TIMEOUT)
            (folder / "eqy.log").write_text(output)
            if code == 0 and "DONE (PASS" in output:
                return "equivalent", note + f"eqy {proof.name} passed"
            if row["waiver"] == "-":
                return "survived", note + f"eqy {proof.name} " + (
                    f"rc {code}: {tail(output, 2)}" if code is not None else f"over {EQY_TIMEOUT} s")
        return ("survived", note + "every test passed") if row["waiver"] == "-" else ("waived", note + row["waiver"])

    def run_one(self, row):
        start, way = time.time(), "schemata" if row["id"] in self.placed else "copy"
        try:
            if way == "schemata":
                result, detail = self.judge(row, self.home, row["id"])
            else:
                result, detail = self.run_copy(row)
        except Exception as error:  # a crash of the runner leaves the row not run
            result, detail, way = "not-run", f"runner error: {error!r}", "-"
        print(f"{row['id']} {result} [{time.time() - start:.0f}s]")
        return row["id"], (result, detail, time.time() - start, way)

    def run_copy(self, row):
        folder = self.work / row["id"]
        with self.builds:  # own copies run one at a time, because a test script builds its testbench too
            self.copy(folder, row=row)
            for bench in sorted({b for name in row["tests"] for b in benches(self.tests[name][1])}):
                error = self.build(folder, bench).split("\n")[0]
                if error:
                    return "timeout" if error.startswith("timeout") else "build-error", self.where[row["id"]][1] + error
            outcome = self.judge(row, folder, "")
        shutil.rmtree(folder / "build", ignore_errors=True)
        return outcome

    def run_baseline(self, name):
        verdict, seconds, message = self.run_test(self.home, name, BASELINE_TIMEOUT)
        self.baseline[name] = (verdict == "pass", seconds)
        print(f"baseline {name}: {verdict} [{seconds:.0f}s] {message}".rstrip())

    def run(self):
        copies = self.args.copy.split(",")
        for row in self.rows:
            number, note = self.where[row["id"]] = locate(source(row["file"]), int(row["line"]), row["old"])
            missing = [n for n in row["tests"] if self.tests.get(n, ("-",))[0] != "pass"]
            if number is None:
                kind = "gone" if note.endswith("gone") else "ambiguous"
                self.results[row["id"]] = (kind, f"{row['file']}: {note}", 0.0, "-")
            elif missing:
                self.results[row["id"]] = ("not-run", f"{missing[0]} is not pass on {self.args.build}", 0.0, "-")
            elif "all" in copies or row["id"] in copies:
                self.own[row["id"]] = "asked for on its own copy"
            elif any(not benches(self.tests[n][1]) and not self.sim_line(self.home, n) for n in row["tests"]):
                self.own[row["id"]] = "a test script without a simulation line to select the row in"
        self.make_schemata()
        print(f"schemata: {len(self.placed)} rows placed, {len(self.own)} on their own copy")
        for row_id, reason in sorted(self.own.items()):
            print(f"  {row_id} on its own copy: {reason}")
        live = [r for r in self.rows if r["id"] not in self.results]
        names = sorted({n for r in live for n in r["tests"]}, key=list(self.tests).index)
        self.options = skipped(set(names))
        print(f"schemata: top testbench without {len(self.options)} test families that no row names")
        for bench in sorted({b for n in names for b in benches(self.tests[n][1])}):
            self.build_schemata(bench)

        # Every named test runs once with no row selected, longest first, and a row starts on the
        # baselines of its own tests.
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(names) + len(live))) as pool:
            self.ready = {name: pool.submit(self.run_baseline, name) for name in names}
            self.results.update(pool.map(self.run_one, live))


def renumber(path):
    """Rewrite the line of every row whose old text moved, and return the rows not found."""
    text, lost = path.read_text().split("\n"), []
    for k, row in ((k, dict(zip(COLUMNS, e.split("\t")))) for k, e in enumerate(text) if e and e[0] != "#"):
        number, note = locate(source(row["file"]), int(row["line"]), row["old"])
        if number is None:
            lost.append(f"mutants: {row['id']} {row['file']}: {note}")
        elif note:
            text[k] = "\t".join(str(number) if c == "line" else row[c] for c in COLUMNS)
            print(f"{row['id']}: {note.rstrip('; ')}")
    path.write_text("\n".join(text))
    return lost


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=("large", "small"))
    parser.add_argument("--bdir", help="build folder, build/<build> by default")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--only", default="", help="row ids, comma-separated")
    parser.add_argument("--copy", default="", help="row ids, or all, to run on their own copy")
    parser.add_argument("--jobs", type=int, default=0, help="simulations at once, 0 for one per core")
    parser.add_argument("--wrap", default="", help="command that every testbench build runs under")
    parser.add_argument("--renumber", action="store_true", help="rewrite the lines of moved rows, run nothing")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)
    args.jobs = args.jobs if args.jobs > 0 else (os.cpu_count() or 1)
    args.bdir = args.bdir or f"build/{args.build}"
    if args.renumber:
        lost = renumber(args.table)
        print("\n".join(lost), end="\n" * bool(lost))
        return 1 if lost else 0

    start, rows = time.time(), read_table(args.table)
    waived = [r for r in rows if r["waiver"] != "-"]
    problems = [f"{len(waived)} waivers, at most {MAX_WAIVERS} allowed"] if len(waived) > MAX_WAIVERS else []
    problems += [f"{r['id']}: a waiver needs a reason" for r in waived if len(r["waiver"].split()) < 3]
    rows = [dict(r, tests=r["test"].split("+")) for r in rows if not args.only or r["id"] in args.only.split(",")]
    proofs = any((ROOT / "dv" / "mutants" / "equiv" / f"{r['id']}.eqy").is_file() for r in rows)
    missing = [tool for tool in ["make", "verilator"] + ["eqy"] * proofs if not shutil.which(tool)]
    if missing or not rows:
        sys.exit(f"mutants: FAILED, missing {', '.join(missing)}" if missing else f"mutants: no rows in {args.table}")
    runner = Runner(args, rows)
    runner.work.mkdir(parents=True, exist_ok=True)
    for old in (path for path in runner.work.iterdir() if path.name != "ccache"):
        shutil.rmtree(old) if old.is_dir() else old.unlink()
    print(f"mutants: {len(rows)} rows, {args.build} build, {args.jobs} simulations at once, in {runner.work}")
    runner.run()

    # REPORT
    print()
    for row in rows:
        result, detail, seconds, way = runner.results[row["id"]]
        print(f"{row['id']:4s} {row['unit']:10s} {row['class']:8s} {row['operator']:8s} {way:8s} {result:11s} "
              f"{seconds:5.0f}s {detail}")
        problems += [f"{row['id']} {result}: {detail}"] if result not in PASSING else []
    tally = {k: sum(r[0] == k for r in runner.results.values()) for k in RESULTS}
    print(f"\nmutants: rows took {sum(r[2] for r in runner.results.values()):.0f}s in sum")
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in tally.items()) + f" [{time.time() - start:.0f}s]")
    print("".join(f"mutants: {problem}\n" for problem in problems), end="")
    if tally["gone"] or tally["build-error"]:
        print("mutants: a row that is gone or does not build leaves the table, in a commit of its own")
    print("mutants: " + ("FAILED" if problems else "every row killed, equivalent or waived"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
