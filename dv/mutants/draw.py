#!/usr/bin/env python3
"""Draw RTL lines for the mutation check and append their faults to the table."""
import argparse
import hashlib
import math
import pathlib
import subprocess
import sys
import tempfile

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import faults  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
DEFAULT_SEED = "tuvalu-vrc-mutants-1"

HEADER = [
    "# Deliberate test bugs. Each row is a fault that dv/mutants/run.py applies to a copy of",
    "# rtl/ and dv/ to check that the named test catches it. The repository RTL never carries",
    "# them. Rows are only added, by dv/mutants/draw.py. A row leaves only when it does not",
    "# build or its line is gone. The waiver column holds the reason for a waived survivor.",
]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "waiver"]

# UNIT TO TEST MAP
# A unit's own test where one exists, otherwise top-level tests with status pass on both
# builds that drive the unit. Two tests are joined by "+", and either one failing kills.
UNIT_TESTS = {
    "adc_fe": "sys_telem+ref_latency",
    "balance": "sys_share",
    "comp": "comp_unit",
    "dl_cal": "prot_cal_wait+ref_edge_ol_frac",
    "dpwm": "dpwm_unit",
    "phase_mgr": "sys_auto_ph+sys_add_drop_low",
    "protect": "prot_uvp_timing+prot_ocp_count",
    "regs": "main_reg_access+main_reg_hold",
    "setpoint": "ref_ramp+main_dvfs_race",
    "sync": "prot_ocp_cycle",
    "telemetry": "sys_telem",
    "transient": "prot_tr_detect+prot_coef_transient",
}


def unit_of(path):
    stem = path.stem[len("tvr_"):]
    if stem.startswith("dpwm"):
        return "dpwm"
    if stem.startswith("regs"):
        return "regs"
    return stem


def unit_files(root):
    files = []
    for path in sorted((root / "rtl").glob("tvr_*.sv")):
        if path.name.endswith("_pkg.sv") or path.name == "tvr_top.sv":
            continue
        files.append(path)
    return files


def random_source(seed, size=1 << 20):
    """A byte stream fixed by the seed, for shuf --random-source."""
    chunks = []
    counter = 0
    while sum(len(c) for c in chunks) < size:
        chunks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        counter += 1
    return b"".join(chunks)[:size]


def shuffle(keys, seed):
    with tempfile.TemporaryDirectory() as folder:
        source = pathlib.Path(folder) / "random"
        source.write_bytes(random_source(seed))
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return [k for k in result.stdout.split("\n") if k]


def passing_tests(path):
    """Builds on which each test has status pass."""
    builds = {}
    for text in path.read_text().splitlines():
        fields = text.split(None, 3)
        if len(fields) == 4 and not text.startswith("#") and fields[2] == "pass":
            builds.setdefault(fields[0], set()).update(fields[1].split(","))
    return builds


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for number, text in enumerate(path.read_text().split("\n"), 1):
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def pick(order, count):
    """Take lines in shuffled order with at most an even share per unit, then fill up."""
    units = {c["unit"] for c in order}
    if not units or count == 0:
        return []
    share = math.ceil(count / len(units))
    chosen = []
    taken = {}
    for candidate in order:
        if len(chosen) == count:
            break
        if taken.get(candidate["unit"], 0) < share:
            chosen.append(candidate)
            taken[candidate["unit"]] = taken.get(candidate["unit"], 0) + 1
    for candidate in order:
        if len(chosen) == count:
            break
        if candidate not in chosen:
            chosen.append(candidate)
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--root", type=pathlib.Path, default=ROOT)
    parser.add_argument("--list", action="store_true", help="print every candidate line and stop")
    parser.add_argument("--dry-run", action="store_true", help="print the draw, leave the table")
    args = parser.parse_args()

    rows = read_table(args.table)
    table_text = args.table.read_text() if args.table.exists() else ""
    if f"seed {args.seed}," in table_text and not (args.list or args.dry_run):
        sys.exit(f"seed {args.seed} was drawn before; a later draw takes a new seed")
    taken = {(r["file"], r["old"]) for r in rows} | {(r["file"], r["line"]) for r in rows}

    # CANDIDATES
    pool = {"control": [], "datapath": []}
    for path in unit_files(args.root):
        name = path.relative_to(args.root).as_posix()
        for number, old, kind, operator, new in faults.candidates(name, path.read_text()):
            if (name, old) in taken or (name, str(number)) in taken:
                continue
            pool[kind].append({"unit": unit_of(path), "file": name, "line": number, "class": kind,
                               "operator": operator, "old": old, "new": new})
    if args.list:
        for kind in pool:
            for c in pool[kind]:
                print("\t".join(str(c[k]) for k in ("file", "line", "class", "operator", "old", "new")))
        return 0

    # DRAW
    drawn = []
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        by_key = {f"{c['file']}:{c['line']}": c for c in pool[kind]}
        order = [by_key[k] for k in shuffle(sorted(by_key), f"{args.seed}:{kind}")]
        chosen = pick(order, count)
        if len(chosen) < count:
            sys.exit(f"only {len(chosen)} {kind} lines to draw from, {count} asked")
        drawn.extend(sorted(chosen, key=lambda c: (c["file"], c["line"])))

    missing = sorted({c["unit"] for c in drawn} - set(UNIT_TESTS))
    if missing:
        sys.exit(f"no test mapped for unit {', '.join(missing)}")
    passing = passing_tests(args.root / "dv" / "tests.list")
    for unit in sorted({c["unit"] for c in drawn}):
        for name in UNIT_TESTS[unit].split("+"):
            if passing.get(name) != {"large", "small"}:
                sys.exit(f"{name}, mapped to {unit}, does not have status pass on both builds")

    first = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    lines = []
    for offset, c in enumerate(drawn):
        row = dict(c, id=f"M{first + offset:02d}", test=UNIT_TESTS[c["unit"]], waiver="-")
        lines.append("\t".join(str(row[k]) for k in COLUMNS))

    revision = subprocess.run(["git", "-C", str(args.root), "rev-parse", "--short", "HEAD"],
                              capture_output=True, text=True).stdout.strip() or "unknown"
    note = (f"# draw: seed {args.seed}, {args.control} control and {args.datapath} datapath "
            f"lines, RTL at {revision}")
    if args.dry_run:
        print(note)
        print("\n".join(lines))
        return 0

    text = table_text
    if not text:
        text = "\n".join(HEADER + ["# " + "\t".join(COLUMNS)]) + "\n"
    if not text.endswith("\n"):
        text += "\n"
    args.table.write_text(text + note + "\n" + "\n".join(lines) + "\n")
    print(f"{len(lines)} rows appended to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
