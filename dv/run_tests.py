#!/usr/bin/env python3
"""Run the tests of dv/tests.list for one build and print the tally."""
import argparse
import concurrent.futures
import pathlib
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
                        help="folder for the coverage data of each simulation; "
                        "tests whose model is not in the build folder are left out")
    args = parser.parse_args()

    tests = load(args.list, args.build)
    if args.only:
        tests = [t for t in tests if t[0] in args.only.split(",")]
    if args.status:
        tests = [t for t in tests if t[1] == args.status]
    if args.coverage:
        covdir = pathlib.Path(args.coverage)
        covdir.mkdir(parents=True, exist_ok=True)
        kept = []
        for test in tests:
            model = test[2].split()[0]
            if model.startswith("{bdir}/") and pathlib.Path(
                    model.format(build=args.build, bdir=args.bdir)).is_file():
                kept.append(test)
            else:
                print(f"{'SKIP':10s} {test[0]} (no coverage model)", flush=True)
        tests = kept
    if not tests:
        sys.exit("no tests selected")

    logdir = pathlib.Path(args.bdir) / "logs"
    logdir.mkdir(parents=True, exist_ok=True)

    def run(test):
        name, status, command = test
        command = command.format(build=args.build, bdir=args.bdir)
        if args.coverage:
            (covdir / f"{name}.dat").unlink(missing_ok=True)
            command += f" +verilator+coverage+file+{covdir / name}.dat"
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
        ok = code == 0 and bool(lines) and lines[-1].strip() == "TEST PASSED"
        tail = "" if ok else f"  ({lines[-1].strip() if lines else 'no output'})"
        if ok and args.coverage and not (covdir / f"{name}.dat").is_file():
            ok, tail = False, "  (no coverage data written)"
        return name, status, ok, time.time() - start, tail

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, status, ok, seconds, tail in pool.map(run, tests):
            verdict = "PASS" if ok else "FAIL"
            if status == "known":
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
