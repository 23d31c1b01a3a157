#!/usr/bin/env python3
"""Run each fault of the mutation table against its tests, from one schemata build."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from draw import ROOT, TABLE, TOKEN_RE, Line, read_table  # noqa: E402

PACKAGE_FILE = "rtl/tvr_mutant_pkg.sv"
PACKAGE_TEXT = """// Row of the mutation table picked by +MUTANT=M<n>, or 0 for none.
package tvr_mutant_pkg;
  function automatic int from_plusarg();
    int row;
    row = 0;
    if (!$value$plusargs("MUTANT=M%d", row)) row = 0;
    return row;
  endfunction

  int row = from_plusarg();
endpackage
"""
MAX_WAIVERS = 2
BUILD_TIMEOUT, BASELINE_TIMEOUT, EQY_TIMEOUT = 3600, 1200, 1800  # seconds
RESULTS = ("killed", "equivalent", "survived", "waived", "gone", "build-error", "timeout", "not-run")
SIM_LINE_RE = re.compile(r'^\s*("\$out/[^"]+"[^>\n]*?)\s*>\s*"\$out/sim\.log"', re.M)


def norm(code):
    return " ".join(TOKEN_RE.findall(code.split("//")[0]))


def benches(command):
    return re.findall(r"\{bdir\}/(\w+)/sim", command)


def last_lines(text, count=1):
    return " | ".join([line.strip() for line in text.splitlines() if line.strip()][-count:]) or "no output"


def locate(lines, number, old):
    """The row's line number, or the one other line that holds its old text."""
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number
    found = [n for n, line in enumerate(lines, 1) if line.strip() == old]
    return found[0] if len(found) == 1 else None


def replace_line(lines, number, text):
    lines[number - 1] = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())] + text


def balanced(text):
    depth = 0
    for char in text:
        depth += (char in "([{") - (char in ")]}")
        if depth < 0:
            return False
    return depth == 0


def width_sign(text):
    found = re.fullmatch(r"(\d+)'([sS]?)[bBoOdDhH][0-9a-fA-F_]+", text)
    return (int(found[1]), bool(found[2])) if found else ((32, True) if text.isdigit() else None)


def choice(old, new, sel):
    """The old code rewritten to take the new code when sel holds, or None.

    A form is prefix, choice and suffix, and is used only if prefix + new + suffix and
    prefix + old + suffix give back the two texts.
    """
    o, n = Line(old), Line(new)
    forms = []
    if o.cond and n.cond:
        forms.append((o.code[:o.at[o.cond[0]][1]], o.text(o.cond[0] + 1, o.cond[1] - 1),
                      n.text(n.cond[0] + 1, n.cond[1] - 1), o.code[o.at[o.cond[1]][0]:], ""))
    words = set(norm(old).split()) | set(norm(new).split())
    whole = all(text.endswith(";") and balanced(text) for text in (old, new)) and not words & {
        "begin", "end", "else", "if", "case", "for", "fork", "assert"}
    if whole and old.startswith("assign") and new.startswith("assign") and o.lhs == n.lhs and o.rhs and n.rhs:
        forms.append((f"assign {o.lhs} = ", o.rhs_text(), n.rhs_text(), ";", f"type({o.lhs})'"))
    if whole and "assign" not in words and all(text.startswith("return") or (line.assign and text.startswith(
            line.lhs)) for text, line in ((old, o), (new, n))):
        forms.append(("", old, new, "", "statement"))
    differ = [k for k in range(len(o.tok)) if len(o.tok) == len(n.tok) and o.tok[k] != n.tok[k]]
    if len(differ) == 1 and width_sign(o.tok[differ[0]]) and width_sign(o.tok[differ[0]]) == width_sign(
            n.tok[differ[0]]):
        start, end = o.at[differ[0]]
        forms.append((old[:start], o.tok[differ[0]], n.tok[differ[0]], old[end:], ""))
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
        self.args, self.rows = args, rows
        self.work = pathlib.Path(args.bdir).resolve() / "mutants"
        self.home = self.work / "schemata"
        self.tests = {}
        for text in (ROOT / "dv" / "tests.list").read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                name, builds, status, command = text.split(None, 3)
                if args.build in builds.split(","):
                    self.tests[name] = (status, command)
        # The precompiled header is left out, because gcc writes a different one on every
        # compile and that would miss the cache for every file that reads it.
        self.env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"),
                        MAKEFLAGS="VK_PCH_I_FAST= VK_PCH_I_SLOW=")
        if shutil.which("ccache"):
            self.env.update(OBJCACHE="ccache", CCACHE_DIR=str(self.work / "ccache"), CCACHE_NOHASHDIR="1",
                            CCACHE_BASEDIR=str(self.work),
                            CCACHE_SLOPPINESS="include_file_mtime,include_file_ctime")
        self.placed, self.own, self.results, self.baseline = {}, {}, {}, {}
        self.sims, self.builds, self.lock = threading.Semaphore(args.jobs), threading.Lock(), threading.Lock()

    def log(self, text):
        with self.lock:
            print(text, flush=True)

    def copy(self, folder, names=("rtl", "dv", "Makefile")):
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        for name in names:
            if (ROOT / name).is_dir():
                shutil.copytree(ROOT / name, folder / name, ignore=shutil.ignore_patterns("__pycache__"))
            else:
                shutil.copy2(ROOT / name, folder / name)

    def build(self, folder, bench):
        """Build one testbench of a copy; returns an empty string, or its first error and log."""
        command = ["make", "-C", str(folder), f"tb-{bench}", f"BUILD={self.args.build}", f"BDIR={folder / 'build'}"]
        try:
            result = subprocess.run(command, env=self.env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=BUILD_TIMEOUT)
        except subprocess.TimeoutExpired:
            return f"timeout: tb-{bench} build over {BUILD_TIMEOUT} s"
        log = folder / "build" / f"{bench}.build.log"
        text = log.read_text(errors="replace") if log.exists() else result.stdout
        errors = [line for line in text.splitlines() if line.startswith("%Error")]
        return "" if result.returncode == 0 else (errors + [last_lines(result.stdout)])[0] + "\n" + text

    def blame(self, text):
        """Send the rows on lines with errors to their own copies and restore those lines."""
        errors = set(re.findall(r"^%Error[^:]*: ([\w/.]+):(\d+)", text, re.M))
        blamed = [i for i, (path, number) in self.placed.items() if (path, str(number)) in errors]
        for row_id in blamed:
            path, number = self.placed.pop(row_id)
            self.own[row_id] = f"error on its line {path}:{number} in the schemata copy"
            lines = (self.home / path).read_text().split("\n")
            lines[number - 1] = (ROOT / path).read_text().split("\n")[number - 1]
            (self.home / path).write_text("\n".join(lines))
        return blamed

    def make_schemata(self):
        """Copy the sources with every row's line on a run-time selection, and lint the copy."""
        self.copy(self.home)
        files = {}
        for row in (r for r in self.rows if r["id"] not in self.own and r["id"] not in self.results):
            path = row["file"]
            lines = files.setdefault(path, (ROOT / path).read_text().split("\n") if (ROOT / path).is_file() else [])
            number = locate(lines, int(row["line"]), row["old"])
            line = number and choice(lines[number - 1].split("//")[0].strip(), row["new"].split("//")[0].strip(),
                                     f"tvr_mutant_pkg::row == {int(row['id'][1:])}")
            if number is None:
                self.results[row["id"]] = ("gone", f"line {row['line']} of {path} is gone", 0.0, "-")
            elif line is None or (path, number) in self.placed.values():
                self.own[row["id"]] = "no form takes a run-time selection" if line is None else "line shared"
            else:
                comment = lines[number - 1][len(lines[number - 1].split("//")[0]):].strip()
                replace_line(lines, number, line + (" " + comment if comment else ""))
                self.placed[row["id"]] = (path, number)
        for path, lines in files.items():
            original = (ROOT / path).read_text().split("\n") if lines else []
            changed = {n for n, (a, b) in enumerate(zip(original, lines), 1) if a != b}
            if len(original) != len(lines) or changed != {n for p, n in self.placed.values() if p == path}:
                sys.exit(f"mutants: FAILED, the schemata copy of {path} changes lines that carry no row")
            if lines:
                (self.home / path).write_text("\n".join(lines))
        (self.home / PACKAGE_FILE).write_text(PACKAGE_TEXT)
        for flist in list(self.home.glob("rtl/*.f")) + list(self.home.glob("dv/**/*.f")):
            lines = flist.read_text().split("\n")
            first = next((i for i, text in enumerate(lines) if re.fullmatch(r"rtl/\S+\.sv", text.strip())), None)
            if first is not None:
                flist.write_text("\n".join(lines[:first] + [PACKAGE_FILE] + lines[first:]))
        for attempt in (1, 2, 3):
            defines = ["+define+TVR_BUILD_SMALL"] if self.args.build == "small" else []
            result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-f", "rtl/tvr.f", "--top-module",
                                     "tvr_top"] + defines, cwd=self.home, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True)
            self.log(f"schemata lint {attempt}: rc {result.returncode}")
            if result.returncode == 0:
                return
            if not self.blame(result.stdout):
                break
        sys.exit("mutants: FAILED, the schemata copy does not lint\n" + last_lines(result.stdout, 5))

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
        """Run one test, with the row selected if row_id; returns (verdict, seconds, message).

        A test script builds its own testbench in the baseline, so a row runs only the
        script's simulation line and judges it by the script's rule.
        """
        script = row_id and not benches(self.tests[name][1])
        command = self.sim_line(folder, name) if script else self.tests[name][1].format(
            build=self.args.build, bdir=folder / "build")
        command += f" +MUTANT={row_id}" if row_id else ""
        late = False
        with self.sims:
            start = time.time()
            process = subprocess.Popen(command, shell=True, cwd=folder, env=self.env, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, text=True, errors="replace",
                                       start_new_session=True)
            try:
                output = process.communicate(timeout=timeout)[0]
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, 9)
                output, late = process.communicate()[0], True
        (log_dir or folder).mkdir(parents=True, exist_ok=True)
        ((log_dir or folder) / f"{name}.log").write_text(output)
        seconds = time.time() - start
        if late:
            return "timeout", seconds, f"{name} over {timeout:.0f} s wall clock"
        marks = [line.strip() for line in output.splitlines() if line.startswith("TEST ")]
        last = (marks or [f"TEST FAILED: exit code {process.returncode}"])[-1] if script else last_lines(output)
        if process.returncode == 0 and last == "TEST PASSED":
            return "pass", seconds, ""
        if "TEST FAILED: verilator build" in output:
            return "build-error", seconds, f"{name}: verilator build"
        return "fail", seconds, f"{name}: {last}"

    def judge(self, row, folder, note, select):
        """The tests in order until one fails, then the eqy proof or the waiver of a survivor."""
        timeouts = []
        for name in row["tests"]:
            if not self.baseline[name][0]:
                return "not-run", f"{name} fails without the fault"
            limit = max(self.args.test_timeout_min, self.args.test_timeout_factor * self.baseline[name][1])
            verdict, _, message = self.run_test(folder, name, limit, select, self.work / row["id"])
            if verdict in ("fail", "build-error"):
                return ("killed" if verdict == "fail" else "build-error"), note + message
            timeouts += [message] if verdict == "timeout" else []
        if timeouts:
            return "timeout", note + "; ".join(timeouts)
        proof = ROOT / "dv" / "mutants" / "equiv" / f"{row['id']}.eqy"
        if proof.is_file():
            equivalent, detail = self.prove(row, proof)
            if equivalent or row["waiver"] == "-":
                return ("equivalent" if equivalent else "survived"), note + detail
        if row["waiver"] != "-":
            return "waived", note + row["waiver"]
        return "survived", note + "every test passed"

    def prove(self, row, proof):
        """The row's eqy file on an unchanged and a faulty copy of rtl/."""
        folder = self.work / row["id"]
        gold, gate = folder / "gold", folder / "gate"
        self.copy(gold, ("rtl",))
        self.copy(gate, ("rtl",))
        lines = (gate / row["file"]).read_text().split("\n")
        number = locate(lines, int(row["line"]), row["old"])
        if number is None:
            return False, "eqy: line not found for the faulty copy"
        replace_line(lines, number, row["new"])
        (gate / row["file"]).write_text("\n".join(lines))
        text = proof.read_text().replace("@GOLD@", str(gold)).replace("@GATE@", str(gate))
        (folder / proof.name).write_text(text)
        try:
            result = subprocess.run(["eqy", "-f", "-d", "eqy", proof.name], cwd=folder, env=self.env, text=True,
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=EQY_TIMEOUT)
        except subprocess.TimeoutExpired:
            return False, f"eqy over {EQY_TIMEOUT} s"
        (folder / "eqy.log").write_text(result.stdout)
        if result.returncode == 0 and "DONE (PASS" in result.stdout:
            return True, f"eqy {proof.name} passed"
        return False, f"eqy {proof.name} rc {result.returncode}: {last_lines(result.stdout, 2)}"

    def run_row(self, row):
        if row["id"] in self.placed:
            number = self.placed[row["id"]][1]
            note = f"line moved to {number}; " if str(number) != row["line"] else ""
            return self.judge(row, self.home, note, row["id"]) + ("schemata",)
        folder = self.work / row["id"]
        with self.builds:  # own copies build one at a time, for the memory
            self.copy(folder)
            target = folder / row["file"]
            lines = target.read_text().split("\n") if target.is_file() else []
            number = locate(lines, int(row["line"]), row["old"])
            if number is None:
                return "gone", f"line {row['line']} of {row['file']} is gone", "copy"
            note = f"line moved to {number}; " if str(number) != row["line"] else ""
            replace_line(lines, number, row["new"])
            target.write_text("\n".join(lines))
            for bench in sorted({b for name in row["tests"] for b in benches(self.tests[name][1])}):
                error = self.build(folder, bench).split("\n")[0]
                if error:
                    return ("timeout" if error.startswith("timeout") else "build-error"), note + error, "copy"
        outcome = self.judge(row, folder, note, "")
        shutil.rmtree(folder / "build", ignore_errors=True)
        return outcome + ("copy",)

    def run(self):
        copies = self.args.copy.split(",")
        for row in self.rows:
            missing = [n for n in row["tests"] if self.tests.get(n, ("-",))[0] != "pass"]
            if missing:
                self.results[row["id"]] = ("not-run", f"{missing[0]} is not pass on {self.args.build}", 0.0, "-")
            elif "all" in copies or row["id"] in copies:
                self.own[row["id"]] = "asked for on its own copy"
            elif any(not benches(self.tests[n][1]) and not self.sim_line(self.home, n) for n in row["tests"]):
                self.own[row["id"]] = "a test script without a simulation line to select the row in"
        self.make_schemata()
        self.log(f"schemata: {len(self.placed)} rows placed, {len(self.own)} on their own copy")
        for row_id, reason in sorted(self.own.items()):
            self.log(f"  {row_id} on its own copy: {reason}")
        live = [r for r in self.rows if r["id"] not in self.results]
        names = sorted({n for r in live for n in r["tests"]})
        for bench in sorted({b for n in names for b in benches(self.tests[n][1])}):
            start = time.time()
            error = self.build(self.home, bench)
            if error and self.blame(error):
                error = self.build(self.home, bench)
            self.log(f"schemata tb-{bench}: {error.split(chr(10))[0] or 'built'} [{time.time() - start:.0f}s]")
            if error:
                sys.exit(f"mutants: FAILED, the schemata tb-{bench} does not build")

        # Every named test runs once with no row selected.
        def base(name):
            verdict, seconds, message = self.run_test(self.home, name, BASELINE_TIMEOUT)
            self.baseline[name] = (verdict == "pass", seconds)
            self.log(f"baseline {name}: {verdict} [{seconds:.0f}s] {message}".rstrip())

        def one(row):
            start = time.time()
            try:
                result, detail, way = self.run_row(row)
            except Exception as error:  # a crash of the runner leaves the row not run
                result, detail, way = "not-run", f"runner error: {error!r}", "-"
            self.log(f"{row['id']} {result} [{time.time() - start:.0f}s]")
            return row["id"], (result, detail, time.time() - start, way)

        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(names), len(live))) as pool:
            list(pool.map(base, names))
            self.results.update(pool.map(one, live))
        shutil.rmtree(self.home / "build", ignore_errors=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=("large", "small"))
    parser.add_argument("--bdir", required=True)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--only", default="", help="row ids, comma-separated")
    parser.add_argument("--units", default="", help="units, comma-separated")
    parser.add_argument("--copy", default="", help="row ids, or all, to run on their own copy")
    parser.add_argument("--jobs", type=int, default=0, help="simulations at once, 0 for one per core")
    parser.add_argument("--test-timeout-factor", type=float, default=5.0, help="times the baseline")
    parser.add_argument("--test-timeout-min", type=float, default=120.0, help="seconds")
    args = parser.parse_args()
    args.jobs = args.jobs if args.jobs > 0 else (os.cpu_count() or 1)

    start = time.time()
    rows = read_table(args.table)
    waived = [r for r in rows if r["waiver"] != "-"]
    problems = [f"{len(waived)} waivers, at most {MAX_WAIVERS} allowed"] if len(waived) > MAX_WAIVERS else []
    problems += [f"{r['id']}: a waiver needs a reason" for r in waived if len(r["waiver"].split()) < 3]
    rows = [r for r in rows if (not args.only or r["id"] in args.only.split(","))
            and (not args.units or r["unit"] in args.units.split(","))]
    if not rows:
        print(f"mutants: no rows selected from {args.table}")
        return 1
    for row in rows:
        row["tests"] = row["test"].split("+")
    runner = Runner(args, rows)
    runner.work.mkdir(parents=True, exist_ok=True)
    for old in (path for path in runner.work.iterdir() if path.name != "ccache"):
        shutil.rmtree(old) if old.is_dir() else old.unlink()
    print(f"mutants: {len(rows)} rows, {args.build} build, {args.jobs} simulations at once, in {runner.work}",
          flush=True)
    runner.run()

    # REPORT
    keys = ("id", "unit", "file", "line", "class", "operator", "test")
    report = ["\t".join(keys + ("run", "result", "seconds", "detail"))]
    print(f"\n{'id':4s} {'unit':10s} {'class':8s} {'operator':8s} {'run':8s} {'result':11s} detail")
    for row in rows:
        result, detail, seconds, way = runner.results[row["id"]]
        print(f"{row['id']:4s} {row['unit']:10s} {row['class']:8s} {row['operator']:8s} {way:8s} {result:11s} "
              f"{detail[:110]}")
        report.append("\t".join([row[k] for k in keys] + [way, result, f"{seconds:.0f}", detail]))
    (runner.work / "results.tsv").write_text("\n".join(report) + "\n")
    tally = {k: sum(r[0] == k for r in runner.results.values()) for k in RESULTS}
    print(f"\nmutants: rows took {sum(r[2] for r in runner.results.values()):.0f}s in sum")
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in tally.items()) + f" [{time.time() - start:.0f}s]")
    if tally["gone"] or tally["build-error"]:
        print("mutants: rows that are gone or build-error leave the table in a separate commit")
    for problem in problems:
        print(f"mutants: {problem}")
    failed = problems or tally["survived"] or tally["timeout"] or tally["not-run"]
    print("mutants: " + ("FAILED" if failed else "every row killed, equivalent, waived, gone or build-error"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
