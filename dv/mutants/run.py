#!/usr/bin/env python3
"""Apply each fault of the mutation table to a copy of the sources and run its test."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import draw  # noqa: E402
import faults  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
COPIED = ("rtl", "dv", "Makefile")
MAX_WAIVERS = 2
# A full rebuild of the top testbench compiles its three largest files at once, at about
# 2.5 GiB each.
ROW_MEMORY = 6 << 30

# Outcomes. Only killed and waived count for the check; gone and build-error rows are
# listed for removal from the table; the rest mean the row could not be judged.
KILLED, SURVIVED, WAIVED = "killed", "survived", "waived"
GONE, BUILD_ERROR, TIMEOUT, NOT_RUN = "gone", "build-error", "timeout", "not-run"


def load_tests(path, build):
    tests = {}
    for text in path.read_text().splitlines():
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, builds, status, command = text.split(None, 3)
        if build in builds.split(","):
            tests[name] = (status, command)
    return tests


def testbenches(command):
    return re.findall(r"\{bdir\}/(\w+)/sim", command)


def tail(text, count=1):
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    return " | ".join(lines[-count:]) if lines else "no output"


class Runner:

    def __init__(self, args):
        self.args = args
        self.work = (pathlib.Path(args.bdir).resolve() / "mutants")
        self.tests = load_tests(ROOT / "dv" / "tests.list", args.build)
        self.env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
        # The precompiled header is left out: gcc writes a different one on every
        # compile, which would defeat the cache for every file that reads it.
        self.env["MAKEFLAGS"] = "VK_PCH_I_FAST= VK_PCH_I_SLOW="
        self.cached = shutil.which("ccache") is not None
        if self.cached:
            self.env.update(OBJCACHE="ccache", CCACHE_DIR=str(self.work / "ccache"),
                            CCACHE_BASEDIR=str(self.work), CCACHE_NOHASHDIR="1",
                            CCACHE_MAXSIZE="8G",
                            CCACHE_SLOPPINESS="include_file_mtime,include_file_ctime")
        self.baseline = {}

    def copy(self, folder):
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        for name in COPIED:
            source = ROOT / name
            if source.is_dir():
                shutil.copytree(source, folder / name, ignore=shutil.ignore_patterns("__pycache__"))
            else:
                shutil.copy2(source, folder / name)

    def build(self, folder, bench):
        """Build one testbench in a copy; returns (ok, timed_out, message)."""
        command = ["make", "-C", str(folder), f"tb-{bench}", f"BUILD={self.args.build}",
                   f"BDIR={folder / 'build'}"]
        try:
            result = subprocess.run(command, env=self.env, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True,
                                    timeout=self.args.build_timeout)
        except subprocess.TimeoutExpired:
            return False, True, f"tb-{bench} build over {self.args.build_timeout} s"
        if result.returncode != 0:
            log = folder / "build" / f"{bench}.build.log"
            errors = [line for line in (log.read_text(errors="replace") if log.exists() else "").splitlines()
                      if line.startswith("%Error")]
            return False, False, errors[0] if errors else tail(result.stdout)
        return True, False, ""

    def run_test(self, folder, name, timeout):
        """Run one test in a copy; returns (verdict, seconds, message)."""
        status, command = self.tests[name]
        command = command.format(build=self.args.build, bdir=folder / "build")
        start = time.time()
        try:
            result = subprocess.run(command, shell=True, cwd=folder, env=self.env,
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=timeout)
        except subprocess.TimeoutExpired as error:
            output = error.stdout or b""
            if isinstance(output, bytes):
                output = output.decode(errors="replace")
            (folder / f"{name}.log").write_text(output)
            return "timeout", time.time() - start, f"{name} over {timeout:.0f} s wall clock"
        (folder / f"{name}.log").write_text(result.stdout)
        last = tail(result.stdout)
        if result.returncode == 0 and last == "TEST PASSED":
            return "pass", time.time() - start, ""
        if "TEST FAILED: verilator build" in result.stdout:
            return "build-error", time.time() - start, f"{name}: verilator build"
        return "fail", time.time() - start, f"{name}: {last}"

    # BASELINE
    def prepare(self, rows):
        names = sorted({t for row in rows for t in row["tests"] if t in self.tests})
        folder = self.work / "base"
        self.copy(folder)
        benches = sorted({b for n in names for b in testbenches(self.tests[n][1])})
        built = {}
        for bench in benches:
            start = time.time()
            ok, _, message = self.build(folder, bench)
            built[bench] = ok
            print(f"baseline tb-{bench}: {'built' if ok else 'FAILED ' + message} "
                  f"[{time.time() - start:.0f}s]", flush=True)

        def one(name):
            if not all(built[b] for b in testbenches(self.tests[name][1])):
                return name, "fail", 0.0, "testbench did not build"
            return (name,) + self.run_test(folder, name, self.args.test_timeout)

        with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            for name, verdict, seconds, message in pool.map(one, names):
                self.baseline[name] = (verdict == "pass", seconds)
                print(f"baseline {name}: {verdict} [{seconds:.0f}s] {message}".rstrip(), flush=True)
        if not self.args.keep:
            shutil.rmtree(folder / "build", ignore_errors=True)

    # ONE ROW
    def mutate(self, row):
        for name in row["tests"]:
            if name not in self.tests:
                return NOT_RUN, f"{name} not in dv/tests.list for {self.args.build}"
            if self.tests[name][0] != "pass":
                return NOT_RUN, f"{name} has status {self.tests[name][0]} on {self.args.build}"
            if not self.baseline.get(name, (False, 0))[0]:
                return NOT_RUN, f"{name} fails without the fault"

        folder = self.work / row["id"]
        self.copy(folder)
        target = folder / row["file"]
        if not target.exists():
            return GONE, f"{row['file']} is gone"
        text = target.read_text()
        number = int(row["line"])
        note = ""
        new_text = faults.apply(text, number, row["old"], row["new"])
        if new_text is None:
            found = [n for n, line in enumerate(text.split("\n"), 1) if line.strip() == row["old"]]
            if len(found) != 1:
                return GONE, f"line {number} no longer reads as the table" + (
                    f", text found on {len(found)} lines" if found else "")
            number = found[0]
            note = f"line moved to {number}; "
            new_text = faults.apply(text, number, row["old"], row["new"])
        target.write_text(new_text)

        try:
            benches = sorted({b for n in row["tests"] for b in testbenches(self.tests[n][1])})
            for bench in benches:
                ok, timed_out, message = self.build(folder, bench)
                if timed_out:
                    return TIMEOUT, note + message
                if not ok:
                    return BUILD_ERROR, note + message
            outcome, details = SURVIVED, []
            for name in row["tests"]:
                limit = max(self.args.test_timeout_min, self.args.test_timeout_factor * self.baseline[name][1])
                verdict, seconds, message = self.run_test(folder, name, limit)
                if verdict == "fail":
                    return KILLED, note + message
                if verdict == "build-error":
                    return BUILD_ERROR, note + message
                if verdict == "timeout":
                    outcome = TIMEOUT
                    details.append(message)
            if outcome == SURVIVED and row["waiver"] != "-":
                return WAIVED, note + row["waiver"]
            return outcome, note + "; ".join(details) if details else note + "every test passed"
        finally:
            if not self.args.keep:
                shutil.rmtree(folder / "build", ignore_errors=True)


def default_jobs():
    """One row per core, but no more rows than fit in memory at a full rebuild each."""
    cores = os.cpu_count() or 1
    available = 0
    for text in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if text.startswith("MemAvailable:"):
            available = int(text.split()[1]) * 1024
    return max(1, min(cores, available // ROW_MEMORY))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=("large", "small"))
    parser.add_argument("--bdir", required=True)
    parser.add_argument("--table", type=pathlib.Path, default=draw.TABLE)
    parser.add_argument("--only", default="", help="row ids, comma-separated")
    parser.add_argument("--units", default="", help="units, comma-separated")
    parser.add_argument("--jobs", type=int, default=0, help="rows at once, 0 for automatic")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--test-timeout", type=int, default=1200, help="baseline, seconds")
    parser.add_argument("--test-timeout-factor", type=float, default=5.0)
    parser.add_argument("--test-timeout-min", type=float, default=120.0)
    parser.add_argument("--keep", action="store_true", help="keep the testbench builds")
    args = parser.parse_args()

    start = time.time()
    if args.jobs <= 0:
        args.jobs = default_jobs()
    rows = draw.read_table(args.table)
    waived = [r for r in rows if r["waiver"] != "-"]
    problems = []
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} waivers, at most {MAX_WAIVERS} allowed")
    for row in waived:
        if len(row["waiver"].split()) < 3:
            problems.append(f"{row['id']}: a waiver needs a reason")
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units.split(",")]
    if not rows:
        print(f"mutants: no rows selected from {args.table}")
        return 1
    for row in rows:
        row["tests"] = row["test"].split("+")

    runner = Runner(args)
    runner.work.mkdir(parents=True, exist_ok=True)
    for old in runner.work.iterdir():
        if old.name != "ccache":
            shutil.rmtree(old) if old.is_dir() else old.unlink()
    if not runner.cached:
        print("mutants: ccache not found, so every row compiles its testbench in full")
    print(f"mutants: {len(rows)} rows, {args.build} build, {args.jobs} at once, in {runner.work}",
          flush=True)
    runner.prepare(rows)

    results = {}

    def one(row):
        row_start = time.time()
        try:
            outcome, detail = runner.mutate(row)
        except Exception as error:  # a crash in the runner is a row that was not run
            outcome, detail = NOT_RUN, f"runner error: {error}"
        return row["id"], outcome, detail, time.time() - row_start

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row_id, outcome, detail, seconds in pool.map(one, rows):
            results[row_id] = (outcome, detail, seconds)
            print(f"{row_id} {outcome} [{seconds:.0f}s]", flush=True)

    # REPORT
    print()
    print(f"{'id':4s} {'unit':10s} {'class':8s} {'operator':8s} {'result':11s} detail")
    report = ["\t".join(("id", "unit", "file", "line", "class", "operator", "test", "result", "detail"))]
    for row in rows:
        outcome, detail, _ = results[row["id"]]
        print(f"{row['id']:4s} {row['unit']:10s} {row['class']:8s} {row['operator']:8s} "
              f"{outcome:11s} {detail[:110]}")
        report.append("\t".join((row["id"], row["unit"], row["file"], row["line"], row["class"],
                                 row["operator"], row["test"], outcome, detail)))
    (runner.work / "results.tsv").write_text("\n".join(report) + "\n")

    tally = {k: 0 for k in (KILLED, SURVIVED, WAIVED, GONE, BUILD_ERROR, TIMEOUT, NOT_RUN)}
    for outcome, _, _ in results.values():
        tally[outcome] += 1
    print()
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in tally.items()) +
          f" [{time.time() - start:.0f}s]")
    for kind in (GONE, BUILD_ERROR):
        if tally[kind]:
            print(f"mutants: rows that are {kind} leave the table in a separate commit")
    for problem in problems:
        print(f"mutants: {problem}")
    failed = problems or tally[SURVIVED] or tally[TIMEOUT] or tally[NOT_RUN]
    print("mutants: " + ("FAILED" if failed else "every row killed, waived, gone or build-error"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
