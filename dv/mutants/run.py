#!/usr/bin/env python3
"""Run each fault of the mutation table against its test, from one schemata build."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import draw  # noqa: E402
import faults  # noqa: E402
import schema  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
COPIED = ("rtl", "dv", "Makefile")
EQUIV = ROOT / "dv" / "mutants" / "equiv"
MAX_WAIVERS = 2
# A full rebuild of the top testbench compiles its three largest files at once, at about
# 2.5 GiB each.
ROW_MEMORY = 6 << 30
DEFINES = {"large": [], "small": ["+define+TVR_BUILD_SMALL"]}

# Outcomes. Killed, equivalent and waived count for the check; gone and build-error rows
# are listed for removal from the table; the rest mean the row could not be judged.
KILLED, EQUIVALENT, SURVIVED, WAIVED = "killed", "equivalent", "survived", "waived"
GONE, BUILD_ERROR, TIMEOUT, NOT_RUN = "gone", "build-error", "timeout", "not-run"
OUTCOMES = (KILLED, EQUIVALENT, SURVIVED, WAIVED, GONE, BUILD_ERROR, TIMEOUT, NOT_RUN)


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


def error_lines(text):
    """(file, line) of every Verilator error."""
    return {(m.group(1), int(m.group(2)))
            for m in re.finditer(r"^%Error[^:]*: ([\w/.]+):(\d+)", text, re.MULTILINE)}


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
        self.schemata = self.work / "schemata"
        self.placed = {}  # row id to (file, line, form) in the schemata copy
        self.fallback = {}  # row id to the reason it runs on its own copy
        self.sims = threading.Semaphore(args.jobs)
        self.copies = threading.Semaphore(args.copy_jobs)
        self.baseline = {}  # test to (passed, seconds, message)
        self.baseline_done = {}  # test to event
        self.bench_ok = {}  # testbench to whether its baseline build passed
        self.bench_folder = {}  # testbench to the copy of its baseline, where not self.folder
        self.folder = self.schemata
        self.base_lock = threading.Lock()
        self.test_seconds = {}  # row id to the time its tests ran
        self.lock = threading.Lock()

    def log(self, text):
        with self.lock:
            print(text, flush=True)

    def copy(self, folder, names=COPIED):
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        for name in names:
            source = ROOT / name
            if source.is_dir():
                shutil.copytree(source, folder / name, ignore=shutil.ignore_patterns("__pycache__"))
            else:
                shutil.copy2(source, folder / name)

    def build(self, folder, bench):
        """Build one testbench in a copy; returns (ok, timed_out, message, log text)."""
        command = ["make", "-C", str(folder), f"tb-{bench}", f"BUILD={self.args.build}",
                   f"BDIR={folder / 'build'}"]
        try:
            result = subprocess.run(command, env=self.env, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True,
                                    timeout=self.args.build_timeout)
        except subprocess.TimeoutExpired:
            return False, True, f"tb-{bench} build over {self.args.build_timeout} s", ""
        if result.returncode != 0:
            log = folder / "build" / f"{bench}.build.log"
            text = log.read_text(errors="replace") if log.exists() else result.stdout
            errors = [line for line in text.splitlines() if line.startswith("%Error")]
            return False, False, errors[0] if errors else tail(result.stdout), text
        return True, False, "", ""

    # TESTS
    def command(self, folder, name, row_id):
        """Shell command and judge of a test in a copy, with the row selected if row_id."""
        command = self.tests[name][1].format(build=self.args.build, bdir=folder / "build")
        if not row_id:
            return command, "last"
        if testbenches(self.tests[name][1]):
            return f"{command} +{schema.PLUSARG}={row_id}", "last"
        script = self.script_sim(folder, name)
        if script is None:
            return None, None
        return f"{script} +{schema.PLUSARG}={row_id}", "mark"

    def script_sim(self, folder, name):
        """The simulation line of a test script that builds its own testbench.

        The script is run whole for the baseline, which builds the testbench and writes
        its inputs into its output folder; a row then runs only the simulation line.
        """
        words = self.tests[name][1].format(build=self.args.build, bdir=folder / "build").split()
        path = ROOT / words[0]
        if not path.is_file() or len(words) < 3:
            return None
        text = path.read_text()
        if not re.search(r"^out=\$\{2:", text, re.MULTILINE):
            return None
        found = re.findall(r'^\s*("\$out/[^"]+"[^>\n]*?)\s*>\s*"\$out/sim\.log"', text, re.MULTILINE)
        if len(found) != 1:
            return None
        return found[0].replace("$out", words[2])

    def run_test(self, folder, name, timeout, row_id="", log_dir=None):
        """Run one test; returns (verdict, seconds, message)."""
        command, judge = self.command(folder, name, row_id)
        if command is None:
            return "build-error", 0.0, f"{name}: no way to select the row"
        log = (log_dir or folder) / f"{name}.log"
        start = time.time()
        # a session of its own, so that a time-out ends the simulation and not only the shell
        process = subprocess.Popen(command, shell=True, cwd=folder, env=self.env,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, errors="replace", start_new_session=True)
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            log.write_text(output or "")
            return "timeout", time.time() - start, f"{name} over {timeout:.0f} s wall clock"
        result = subprocess.CompletedProcess(command, process.returncode, output)
        log.write_text(result.stdout)
        if judge == "mark":
            # the script's own rule: exit code 0 and a last TEST line that passes
            marks = [line.strip() for line in result.stdout.splitlines() if line.startswith("TEST ")]
            last = marks[-1] if marks else f"TEST FAILED: simulation stopped with exit code {result.returncode}"
        else:
            last = tail(result.stdout)
        if result.returncode == 0 and last == "TEST PASSED":
            return "pass", time.time() - start, ""
        if "TEST FAILED: verilator build" in result.stdout:
            return "build-error", time.time() - start, f"{name}: verilator build"
        return "fail", time.time() - start, f"{name}: {last}"

    def limit(self, name):
        return max(self.args.test_timeout_min, self.args.test_timeout_factor * self.baseline[name][1])

    def usable(self, row):
        for name in row["tests"]:
            if name not in self.tests:
                return f"{name} not in dv/tests.list for {self.args.build}"
            if self.tests[name][0] != "pass":
                return f"{name} has status {self.tests[name][0]} on {self.args.build}"
        return ""

    def wait_baseline(self, row):
        for name in row["tests"]:
            self.baseline_done[name].wait()
        for name in row["tests"]:
            if not self.baseline[name][0]:
                return f"{name} fails without the fault"
        return ""

    # SCHEMATA COPY
    def make_schemata(self, rows):
        """Copy the sources with every row's line on a run-time selection and lint it."""
        self.copy(self.schemata)
        paths = sorted({r["file"] for r in rows if (ROOT / r["file"]).is_file()})
        files = {p: (ROOT / p).read_text() for p in paths}
        candidates = [r for r in rows if r["id"] not in self.fallback]
        for attempt in range(1, 4):
            rewritten, placed, fallback = schema.build_files(files, candidates)
            problems = schema.check(files, rewritten, candidates, placed)
            for problem in problems:
                row_id = problem.split(":")[0]
                if row_id not in placed:
                    self.log(f"schemata check: {problem}")
                    return False
                fallback[row_id] = f"rewrite check: {problem}"
                placed.pop(row_id, None)
            if problems:
                rewritten, placed, _ = schema.build_files(
                    files, [r for r in candidates if r["id"] in placed])
            for path, text in rewritten.items():
                (self.schemata / path).write_text(text)
            self.fallback.update(fallback)
            self.placed = placed
            (self.schemata / schema.PACKAGE_FILE).write_text(schema.PACKAGE_TEXT)
            self.add_package()

            start = time.time()
            result = subprocess.run(
                ["verilator", "--lint-only", "-Wno-fatal", *DEFINES[self.args.build],
                 "-f", "rtl/tvr.f", "--top-module", "tvr_top"],
                cwd=self.schemata, env=self.env, stdout=subprocess.PIPE,
                stderr=subprocess.STDOUT, text=True)
            (self.work / f"lint-{attempt}.log").write_text(result.stdout)
            self.log(f"schemata lint {attempt}: rc {result.returncode} [{time.time() - start:.0f}s]")
            if result.returncode == 0:
                return True
            blamed = self.blame(result.stdout, "lint")
            if not blamed:
                self.log("schemata lint fails on lines that carry no row:\n" + tail(result.stdout, 5))
                return False
            candidates = [r for r in candidates if r["id"] not in blamed]
            files = {p: (ROOT / p).read_text() for p in paths}
        return False

    def blame(self, text, stage):
        """Move the rows on lines with errors to the fallback list; returns their ids."""
        with self.lock:
            where = {(path, number): row_id for row_id, (path, number, _) in self.placed.items()}
            blamed = {where[key] for key in error_lines(text) if key in where}
            for row_id in blamed:
                line = [l for l in text.splitlines() if l.startswith("%Error") and
                        f"{self.placed[row_id][0]}:{self.placed[row_id][1]}:" in l]
                self.fallback[row_id] = f"{stage} error: {line[0] if line else 'on its line'}"
                del self.placed[row_id]
        return blamed

    def add_package(self):
        """List the selection package ahead of the RTL in every file list that names RTL."""
        for flist in list((self.schemata / "rtl").glob("*.f")) + list((self.schemata / "dv").rglob("*.f")):
            lines = flist.read_text().split("\n")
            if schema.PACKAGE_FILE in lines:
                continue
            first = next((i for i, l in enumerate(lines) if re.fullmatch(r"rtl/\S+\.sv", l.strip())), None)
            if first is not None:
                lines.insert(first, schema.PACKAGE_FILE)
                flist.write_text("\n".join(lines))

    def build_schemata(self, bench, rows):
        """Build one testbench of the schemata copy; a row whose line fails is moved out once."""
        for attempt in (1, 2):
            start = time.time()
            ok, timed_out, message, text = self.build(self.schemata, bench)
            self.log(f"schemata tb-{bench}: {'built' if ok else 'FAILED ' + message} "
                     f"[{time.time() - start:.0f}s]")
            if ok or timed_out or attempt == 2:
                return ok
            blamed = self.blame(text, "build")
            if not blamed:
                return False
            # put the old text back on the blamed rows' lines
            for row in rows:
                if row["id"] in blamed:
                    self.restore_line(row)
        return False

    def restore_line(self, row):
        source = (ROOT / row["file"]).read_text().split("\n")
        target = self.schemata / row["file"]
        lines = target.read_text().split("\n")
        for number, line in enumerate(lines):
            if re.search(schema.PACKAGE + r"\s*::\s*row\s*==\s*" + str(schema.row_number(row["id"])) + r"\b", line):
                lines[number] = source[number]
        target.write_text("\n".join(lines))

    # BASELINE
    def abandon(self, rows, uses, reason):
        """Send the placed rows that use a test or testbench to their own copies."""
        with self.lock:
            for row in rows:
                if row["id"] in self.placed and uses(row):
                    self.fallback[row["id"]] = reason
                    del self.placed[row["id"]]
        self.log(f"schemata: {reason}, its rows go to their own copies")

    def base(self):
        """An unchanged copy, made once, for a baseline that the schemata copy cannot give."""
        with self.base_lock:
            folder = self.work / "base"
            if not folder.exists():
                self.copy(folder)
            return folder

    def baseline_on(self, names, built, rows):
        """Run the named tests without a row, each once its testbench is built."""
        def one(name):
            benches = testbenches(self.tests[name][1])
            for bench in benches:
                built[bench].wait()
            folder = self.bench_folder.get(benches[0], self.folder) if benches else self.folder
            if not all(self.bench_ok.get(b) for b in benches):
                verdict, seconds, message = "fail", 0.0, "testbench did not build"
            else:
                with self.sims:
                    verdict, seconds, message = self.run_test(folder, name, self.args.test_timeout)
                if verdict == "build-error" and folder == self.schemata:
                    self.abandon(rows, lambda row: name in row["tests"],
                                 f"{name} does not build its testbench")
                    folder = self.base()
                    with self.sims:
                        verdict, seconds, message = self.run_test(folder, name, self.args.test_timeout)
            self.baseline[name] = (verdict == "pass", seconds, message)
            self.log(f"baseline {name}: {verdict} [{seconds:.0f}s] {message}".rstrip())
            self.baseline_done[name].set()

        threads = [threading.Thread(target=one, args=(name,)) for name in names]
        for thread in threads:
            thread.start()
        return threads

    def start_builds(self, benches, rows):
        built = {b: threading.Event() for b in benches}

        def one(bench):
            ok = False
            if self.folder == self.schemata:
                ok = self.build_schemata(bench, rows)
                if not ok:
                    self.abandon(rows, lambda row: bench in testbenches(
                        " ".join(self.tests[n][1] for n in row["tests"])),
                        f"schemata tb-{bench} does not build")
            if not ok:
                folder = self.base()
                start = time.time()
                ok, _, message, _ = self.build(folder, bench)
                self.log(f"baseline tb-{bench}: {'built' if ok else 'FAILED ' + message} "
                         f"[{time.time() - start:.0f}s]")
                self.bench_folder[bench] = folder
            self.bench_ok[bench] = ok
            built[bench].set()

        threads = [threading.Thread(target=one, args=(b,)) for b in benches]
        for thread in threads:
            thread.start()
        return built, threads

    # ONE ROW, SCHEMATA
    def run_schemata(self, row):
        folder = self.work / row["id"]
        folder.mkdir(parents=True, exist_ok=True)
        path, number, form = self.placed[row["id"]]
        note = f"line moved to {number}; " if str(number) != row["line"] else ""
        return self.judge(row, note, lambda name, limit: self.run_test(
            self.schemata, name, limit, row_id=row["id"], log_dir=folder))

    def judge(self, row, note, run):
        """Run the row's tests in order until one fails, then apply the baseline.

        A test may start before its own baseline has finished. It then runs under the
        baseline's own limit, and is judged against its proper limit afterwards.
        """
        outcome, details = SURVIVED, []
        for name in row["tests"]:
            if not testbenches(self.tests[name][1]):
                self.baseline_done[name].wait()
            known = self.baseline_done[name].is_set()
            limit = self.limit(name) if known else max(
                self.args.test_timeout_min, self.args.test_timeout_factor * self.args.test_timeout)
            with self.sims:
                verdict, seconds, message = run(name, limit)
            with self.lock:
                self.test_seconds[row["id"]] = self.test_seconds.get(row["id"], 0.0) + seconds
            if not known:
                self.baseline_done[name].wait()
                if self.baseline[name][0] and verdict != "timeout" and seconds > self.limit(name):
                    verdict, message = "timeout", f"{name} over {self.limit(name):.0f} s wall clock"
            if verdict in ("fail", "build-error"):
                outcome, details = (KILLED if verdict == "fail" else BUILD_ERROR), [message]
                break
            if verdict == "timeout":
                outcome = TIMEOUT
                details.append(message)
        reason = self.wait_baseline(row)
        if reason:
            return NOT_RUN, reason
        if outcome == SURVIVED:
            return self.survivor(row, note)
        return outcome, note + "; ".join(details)

    def survivor(self, row, note):
        proof = self.args.equiv / f"{row['id']}.eqy"
        if proof.is_file():
            equivalent, detail = self.prove(row, proof)
            if equivalent:
                return EQUIVALENT, note + detail
            if row["waiver"] == "-":
                return SURVIVED, note + "every test passed; " + detail
        if row["waiver"] != "-":
            return WAIVED, note + row["waiver"]
        return SURVIVED, note + "every test passed"

    def prove(self, row, proof):
        """Run the row's eqy file on an unmodified and a faulty copy of rtl/."""
        folder = self.work / row["id"]
        gold, gate = folder / "gold", folder / "gate"
        self.copy(gold, ("rtl",))
        self.copy(gate, ("rtl",))
        target = gate / row["file"]
        text = target.read_text()
        number = schema.locate(text.split("\n"), int(row["line"]), row["old"])
        if number is None:
            return False, "eqy: line not found for the faulty copy"
        target.write_text(faults.apply(text, number, row["old"], row["new"]))
        written = folder / proof.name
        written.write_text(proof.read_text().replace("@GOLD@", str(gold)).replace("@GATE@", str(gate)))
        start = time.time()
        try:
            result = subprocess.run(["eqy", "-f", "-d", str(folder / "eqy"), str(written)],
                                    cwd=folder, env=self.env, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True,
                                    timeout=self.args.eqy_timeout)
        except subprocess.TimeoutExpired:
            return False, f"eqy over {self.args.eqy_timeout} s"
        (folder / "eqy.log").write_text(result.stdout)
        seconds = time.time() - start
        if result.returncode == 0 and re.search(r"DONE \(PASS", result.stdout):
            return True, f"eqy {proof.name} passed [{seconds:.0f}s]"
        return False, f"eqy {proof.name} rc {result.returncode}: {tail(result.stdout, 2)}"

    # ONE ROW, OWN COPY
    def run_copy(self, row):
        folder = self.work / row["id"]
        with self.copies:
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
            benches = sorted({b for n in row["tests"] for b in testbenches(self.tests[n][1])})
            for bench in benches:
                ok, timed_out, message, _ = self.build(folder, bench)
                if timed_out:
                    return TIMEOUT, note + message
                if not ok:
                    return BUILD_ERROR, note + message
        try:
            reason = self.wait_baseline(row)
            if reason:
                return NOT_RUN, reason
            return self.judge(row, note, lambda name, limit: self.run_test(folder, name, limit))
        finally:
            if not self.args.keep:
                shutil.rmtree(folder / "build", ignore_errors=True)

    # ALL ROWS
    def run(self, rows):
        results = {}
        for row in rows:
            reason = self.usable(row)
            if reason:
                results[row["id"]] = (NOT_RUN, reason, 0.0, "-")
        live = [r for r in rows if r["id"] not in results]
        names = sorted({t for r in live for t in r["tests"]})
        self.baseline_done = {n: threading.Event() for n in names}
        copy_ids = set(self.args.copy.split(",")) if self.args.copy else set()
        for row in live:
            if "all" in copy_ids or row["id"] in copy_ids:
                self.fallback[row["id"]] = "asked for on its own copy"
            elif not (ROOT / row["file"]).is_file():
                self.fallback[row["id"]] = f"{row['file']} is gone"
            for name in row["tests"]:
                if not testbenches(self.tests[name][1]) and self.script_sim(self.schemata, name) is None:
                    self.fallback.setdefault(row["id"], f"{name} has no simulation line to select a row in")

        start = time.time()
        schemata_ok = False
        if any(r["id"] not in self.fallback for r in live):
            schemata_ok = self.make_schemata(live)
            if not schemata_ok:
                for row in live:
                    self.fallback.setdefault(row["id"], "schemata copy does not lint")
                self.placed = {}
        self.log(f"schemata: {len(self.placed)} rows placed, {len(self.fallback)} on their own copy "
                 f"[{time.time() - start:.0f}s]")
        for row_id in sorted(self.fallback):
            self.log(f"  {row_id} on its own copy: {self.fallback[row_id]}")

        # Builds of the schemata copy, or of an unchanged copy where it is not used; the
        # baseline runs there with no row selected.
        self.folder = self.schemata if schemata_ok else self.base()
        benches = sorted({b for n in names for b in testbenches(self.tests[n][1])})
        built, build_threads = self.start_builds(benches, live)
        base_threads = self.baseline_on(names, built, live)

        def one(row):
            row_start = time.time()
            if row["id"] not in self.fallback:
                for name in row["tests"]:
                    for bench in testbenches(self.tests[name][1]):
                        built[bench].wait()
                    if not testbenches(self.tests[name][1]):
                        self.baseline_done[name].wait()
                row_start = time.time()
            with self.lock:
                schemata_row = row["id"] in self.placed
            try:
                if schemata_row:
                    outcome, detail = self.run_schemata(row)
                else:
                    outcome, detail = self.run_copy(row)
            except Exception as error:  # a crash in the runner is a row that was not run
                outcome, detail = NOT_RUN, f"runner error: {error}"
            seconds = time.time() - row_start
            self.log(f"{row['id']} {outcome} [{seconds:.0f}s]")
            return row["id"], outcome, detail, seconds, "schemata" if schemata_row else "copy"

        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(live))) as pool:
            for row_id, outcome, detail, seconds, how in pool.map(one, live):
                results[row_id] = (outcome, detail, seconds, how)
        for thread in build_threads + base_threads:
            thread.join()
        if not self.args.keep:
            for folder in (self.schemata, self.work / "base"):
                shutil.rmtree(folder / "build", ignore_errors=True)
        return results


def default_jobs():
    """Simulations at once (one per core), and rows on their own copy at once (memory)."""
    cores = os.cpu_count() or 1
    available = 0
    for text in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if text.startswith("MemAvailable:"):
            available = int(text.split()[1]) * 1024
    return cores, max(1, min(cores, available // ROW_MEMORY))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=("large", "small"))
    parser.add_argument("--bdir", required=True)
    parser.add_argument("--table", type=pathlib.Path, default=draw.TABLE)
    parser.add_argument("--only", default="", help="row ids, comma-separated")
    parser.add_argument("--units", default="", help="units, comma-separated")
    parser.add_argument("--copy", default="",
                        help="row ids, comma-separated, or all, to run on their own copy")
    parser.add_argument("--jobs", type=int, default=0, help="simulations at once, 0 for automatic")
    parser.add_argument("--copy-jobs", type=int, default=0,
                        help="own-copy builds at once, 0 for automatic")
    parser.add_argument("--equiv", type=pathlib.Path, default=EQUIV,
                        help="folder of the rows' eqy files")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--test-timeout", type=int, default=1200, help="baseline, seconds")
    parser.add_argument("--test-timeout-factor", type=float, default=5.0)
    parser.add_argument("--test-timeout-min", type=float, default=120.0)
    parser.add_argument("--eqy-timeout", type=int, default=1800)
    parser.add_argument("--keep", action="store_true", help="keep the testbench builds")
    args = parser.parse_args()

    start = time.time()
    sims, copies = default_jobs()
    args.jobs = args.jobs if args.jobs > 0 else sims
    args.copy_jobs = args.copy_jobs if args.copy_jobs > 0 else copies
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
        print("mutants: ccache not found, so every build compiles in full")
    print(f"mutants: {len(rows)} rows, {args.build} build, {args.jobs} simulations and "
          f"{args.copy_jobs} own-copy builds at once, in {runner.work}", flush=True)
    results = runner.run(rows)

    # REPORT
    print()
    print(f"{'id':4s} {'unit':10s} {'class':8s} {'operator':8s} {'run':8s} {'result':11s} detail")
    report = ["\t".join(("id", "unit", "file", "line", "class", "operator", "test", "run",
                         "result", "seconds", "detail"))]
    for row in rows:
        outcome, detail, seconds, how = results[row["id"]]
        print(f"{row['id']:4s} {row['unit']:10s} {row['class']:8s} {row['operator']:8s} "
              f"{how:8s} {outcome:11s} {detail[:110]}")
        report.append("\t".join((row["id"], row["unit"], row["file"], row["line"], row["class"],
                                 row["operator"], row["test"], how, outcome, f"{seconds:.0f}",
                                 detail)))
    (runner.work / "results.tsv").write_text("\n".join(report) + "\n")

    tally = {k: 0 for k in OUTCOMES}
    for outcome, _, _, _ in results.values():
        tally[outcome] += 1
    print()
    print(f"mutants: rows took {sum(r[2] for r in results.values()):.0f}s in sum, "
          f"their tests {sum(runner.test_seconds.values()):.0f}s")
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in tally.items()) +
          f" [{time.time() - start:.0f}s]")
    copied = sorted(i for i, r in results.items() if r[3] == "copy")
    if copied:
        print(f"mutants: on their own copy: {', '.join(copied)}")
    for kind in (GONE, BUILD_ERROR):
        if tally[kind]:
            print(f"mutants: rows that are {kind} leave the table in a separate commit")
    for problem in problems:
        print(f"mutants: {problem}")
    failed = problems or tally[SURVIVED] or tally[TIMEOUT] or tally[NOT_RUN]
    print("mutants: " + ("FAILED" if failed else
                         "every row killed, equivalent, waived, gone or build-error"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
