#!/usr/bin/env python3
"""Run the tests of dv/tests.list for one build and print the tally."""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time


def load(list_path, build):
    tests = []
    for number, line in enumerate(pathlib.Path(list_path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        if len(fields) != 4:
            sys.exit(f"{list_path}:{number}: expected 'name builds status command'")
        name, builds, status, command = fields
        if status not in ("pass", "known"):
            sys.exit(f"{list_path}:{number}: status must be pass or known")
        if build in builds.split(","):
            tests.append((name, status, command))
    return tests


def seed_list(text):
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        seeds += range(int(low), int(high or low) + 1)
    return seeds


def reseed(tests, seeds):
    runs = []
    for name, status, command in tests:
        if "+SEED=" not in command:
            sys.exit(f"{name} takes no seed")
        for seed in seeds:
            command_seeded = re.sub(r"(\+SEED=|\+verilator\+seed\+)\d+", rf"\g<1>{seed}", command)
            runs.append((f"{name}@{seed}", status, command_seeded))
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--bdir", required=True)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--only", default="")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--status", choices=("pass", "known"), default="",
                        help="run only the tests of this status")
    parser.add_argument("--coverage", default="",
                        help="folder for the coverage data of each passing test of status pass "
                        "that runs on the instrumented testbench")
    parser.add_argument("--coverage-tb", default="top",
                        help="the testbench built with coverage, under the build folder")
    parser.add_argument("--seeds", default="",
                        help="run each selected test once per seed of this list (3-22 or 3,5,9)")
    args = parser.parse_args()

    tests = load(args.list, args.build)
    if args.only:
        tests = [t for t in tests if t[0] in args.only.split(",")]
    if args.status:
        tests = [t for t in tests if t[1] == args.status]
    if not tests:
        sys.exit("no tests selected")
    if args.seeds:
        tests = reseed(tests, seed_list(args.seeds))
    if args.coverage:
        covdir = pathlib.Path(args.coverage)
        covdir.mkdir(parents=True, exist_ok=True)
        model = pathlib.Path(args.bdir) / args.coverage_tb / "sim"
        if not model.is_file():
            sys.exit(f"no coverage model {model}")

    logdir = pathlib.Path(args.bdir) / "logs"
    logdir.mkdir(parents=True, exist_ok=True)

    def run(test):
        name, status, command = test
        # A checker that wraps the simulation passes the options after its own on to it.
        covered = args.coverage and f"{{bdir}}/{args.coverage_tb}/sim " in command
        command = command.format(build=args.build, bdir=args.bdir)
        if covered:
            # Only passing tests of status pass count, so a known issue writes its data aside.
            data = (covdir if status == "pass" else logdir) / f"{name}.dat"
            data.unlink(missing_ok=True)
            command += f" +verilator+coverage+file+{data}"
        start = time.time()
        try:
            result = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True,
                                    timeout=args.timeout)
            output, code = result.stdout, result.returncode
        except subprocess.TimeoutExpired as error:
            output = (error.stdout or b"")
            if isinstance(output, bytes):
                output = output.decode(errors="replace")
            output, code = output + "\nwall-clock time-out\n", 124
        (logdir / f"{name}.log").write_text(output)
        lines = [l for l in output.splitlines() if l.strip()]
        last = lines[-1].strip() if lines else "no output"
        ok = code == 0 and last == "TEST PASSED"
        # A known issue must still end in its own verdict. A crash, a time-out or a run
        # without a verdict fails like any other test.
        judged = ok or last.startswith("TEST FAILED")
        tail = "" if ok else f"  ({last})"
        if ok and covered and status == "pass" and not data.is_file():
            ok, judged, tail = False, False, "  (no coverage data written)"
        return name, status, ok, judged, time.time() - start, tail

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Tests start in list order, so the longest come first there.
        futures = [pool.submit(run, test) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            name, status, ok, judged, seconds, tail = future.result()
            verdict = "PASS" if ok else "FAIL"
            if status == "known" and judged:
                verdict = "KNOWN-PASS" if ok else "KNOWN"
                known += 1
            elif ok:
                passed += 1
            else:
                failed += 1
            print(f"{verdict:10s} {name} [{seconds:.0f}s]{tail}", flush=True)
    if known:
        print(f"{known} known issues run, not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
