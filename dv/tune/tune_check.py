#!/usr/bin/env python3
"""Runs a tuner test and checks its result with the loop model.

Usage: tune_check.py [--phase-tol DEG] -- <simulation command>
"""
import argparse
import math
import pathlib
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import loop_model as lm  # noqa: E402

GAIN_TOL_DB = 1.0
PHASE_TOL = 5.0  # degrees from TUNE_PM_TARGET


def parse(line):
    fields = {}
    for item in line.split()[1:]:
        key, _, value = item.partition("=")
        fields[key] = value
    return fields


def ints(text):
    return [int(v) for v in text.split(",")]


def check(fields):
    """Returns a list of failures and prints the figures of one result line."""
    plant = lm.Plant(built=int(fields["built"]), active=int(fields["active"]),
                     period=int(fields["period"]), duty=float(fields["duty"]),
                     duty_latency=int(fields["latency"]))
    a_int = ints(fields["a"])
    b_int = ints(fields["b"])
    freq = plant.injection_freq(int(fields["tune_freq"]))
    gain = lm.loop_gain(plant, freq, a_int, b_int)[0]
    model_db = lm.db(abs(gain))
    model_margin = lm.phase_margin(plant, freq, a_int, b_int)
    measured_db = lm.db(float(fields["mag_u"]) / float(fields["mag_d"]))
    measured_margin = float(fields["margin"]) * 360.0 / lm.PHASE_TURN
    f_cross, cross_margin = lm.crossover(plant, a_int, b_int)
    radius = lm.pole_radius(plant, a_int, b_int)
    print(f"MODEL injection {freq / 1e3:.3f} kHz: |T| {model_db:+.3f} dB and margin "
          f"{model_margin:.2f} degrees by the model, {measured_db:+.3f} dB and "
          f"{measured_margin:.2f} degrees measured by the testbench; highest crossover "
          f"{f_cross / 1e3:.2f} kHz at {cross_margin:.2f} degrees, pole radius {radius:.4f}; "
          f"K {int(fields['k'])}, MIX {int(fields['mix'])}, ITER {int(fields['iter'])}, "
          f"{int(fields['cycles'])} cycles, latency {plant.duty_latency}, duty {plant.duty:.0f}")
    failures = []
    if abs(model_db) > GAIN_TOL_DB:
        failures.append(f"|T| {model_db:+.3f} dB at the injection frequency by the model")
    if int(fields["mode"]):
        target = int(fields["target"]) * 360.0 / lm.PHASE_TURN
        if abs(model_margin - target) > PHASE_TOL:
            failures.append(f"margin {model_margin:.2f} degrees by the model, target {target:.2f}")
    if radius >= 1.0:
        failures.append(f"tuned loop unstable by the model (pole radius {radius:.4f})")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    start = time.time()
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    lines = result.stdout.splitlines()
    for line in lines:
        print(line)
    print(f"WALL {time.time() - start:.1f} s")
    last = next((l.strip() for l in reversed(lines) if l.strip()), "no output")
    if result.returncode != 0 or last != "TEST PASSED":
        print(f"TEST FAILED: simulation ended with '{last}' (exit {result.returncode})")
        return 1
    results = [parse(l) for l in lines if l.startswith("TUNE_RESULT ")]
    if not results:
        print("TEST FAILED: no TUNE_RESULT line")
        return 1
    failures = []
    for fields in results:
        failures += check(fields)
    if failures:
        print(f"TEST FAILED: {failures[0]}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
