#!/usr/bin/env python3

import argparse
import pathlib
import sys

import numpy as np
from scipy import signal

A_FRAC = 20
B_FRAC = 8
COEF_W = 24
HIST_FRAC = 8
X_FRAC = 4
X_SCALE = 2**X_FRAC
X_Q_MAX = 4095
DUTY_MAX_RESET = 0xE000
COEF_NAMES = ("a1", "a2", "a3", "b0", "b1", "b2", "b3")

REPO = pathlib.Path(__file__).resolve().parents[3]
CASES = REPO / "dv" / "tests" / "cases"

# Real-valued designs: gain (b0, duty LSB per mV), zeros and poles.
DESIGNS = {
    # leaky integrator, two zeros near crossover and two high-frequency poles
    "pid": (24.0, (0.92, 0.80, -0.30), (0.9998, 0.45, 0.10)),
    # slow pole at 0.999 against two poles near 0.68
    "slow_pole": (16.0, (0.97, 0.90, 0.20), (0.999, 0.68, 0.68)),
    # three poles close together
    "close_poles": (2.0, (0.60, 0.50, 0.30), (0.88, 0.90, 0.92)),
    # Type III: integrator at exactly 1, two zeros near the LC resonance, two poles
    "type3": (20.0, (0.96, 0.94, -0.40), (1.0, 0.55, 0.15)),
}
LIFT_SAMPLES = 2000
RAND_SPAN = 100.0
RAND_LEVEL = 28000.0
WINDUP_DUTY = (0x1C00, 0x2400)
WINDUP_LIFT = 20
WINDUP_STEPS = (127, 100, 60)
WINDUP_HOLD = 40
WINDUP_RAMP = 24
WINDUP_SETTLE = 200
KICK_TOL = 1


def quantize(gain, zeros, poles):
    b = gain * np.poly(zeros)
    a = np.poly(poles)
    b_int = [int(round(v * 2**B_FRAC)) for v in b]
    a_int = [int(round(v * 2**A_FRAC)) for v in a[1:]]
    if 1.0 in poles:
        # keep the pole at exactly 1 after rounding
        a_int[2] = -(2**A_FRAC + a_int[0] + a_int[1])
    coefs = a_int + b_int
    for value in coefs:
        if not -(2 ** (COEF_W - 1)) <= value < 2 ** (COEF_W - 1):
            raise ValueError("coefficient out of range")
    return coefs


def write_cases(folder):
    for name, design in DESIGNS.items():
        coefs = quantize(*design)
        path = folder / f"comp_coef_{name}.txt"
        path.write_text("".join(f"{n} {v}\n" for n, v in zip(COEF_NAMES, coefs)))
        print(f"wrote {path}")


def read_case(path):
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2:
            values[fields[0].lower()] = int(fields[1])
    return [values[n] for n in COEF_NAMES]


def real_coefs(coefs):
    a = np.array([1.0] + [v / 2**A_FRAC for v in coefs[0:3]])
    b = np.array([v / 2**B_FRAC for v in coefs[3:7]])
    return b, a


def back_calc(y, partial, b0):
    """Input history entry of a clamped sample, in 1/X_SCALE mV, truncated toward zero."""
    d = y - partial
    q = X_Q_MAX if b0 == 0 else min(abs(d) * X_SCALE // abs(b0), X_Q_MAX)
    return -q if (d < 0) != (b0 < 0) else q


def exact_step(coefs, state, x, lo, hi):
    """One output of the specified arithmetic and the filter state it leaves.

    state is (x history in 1/X_SCALE mV, y history, residue), newest first. A clamped
    sample leaves the clamped output in the y history and, in the x history, the input
    that would have produced it from the same history.
    """
    a1, a2, a3, b0, b1, b2, b3 = coefs
    xh, yh, resid = state
    acc = (b0 * x * X_SCALE + b1 * xh[0] + b2 * xh[1] + b3 * xh[2]) * 2 ** (A_FRAC - X_FRAC)
    acc -= a1 * yh[0] + a2 * yh[1] + a3 * yh[2]
    acc += resid
    r = (acc + 2 ** (A_FRAC - 1)) >> A_FRAC
    y = min(max(r, lo), hi)
    if y != r:
        return y, ([back_calc(y, r - b0 * x, b0), xh[0], xh[1]], [y, yh[0], yh[1]], 0)
    return y, ([x * X_SCALE, xh[0], xh[1]], [y, yh[0], yh[1]], acc - (r << A_FRAC))


def start_state(lo, hi, preload=0):
    """State after a clear: the start-up duty, clamped, in every output tap."""
    y = min(max(preload << HIST_FRAC, lo), hi)
    return ([0, 0, 0], [y, y, y], 0)


def exact_duty(y, duty_hi):
    return min((y + 2 ** (HIST_FRAC - 1)) >> HIST_FRAC, duty_hi)


def loop_gain(coefs):
    """Error feedback gain that damps the loop x = c * (target - y[n-1])."""
    b, a = real_coefs(coefs)
    best = None
    for c in np.geomspace(1e-4, 1.0, 200) / max(abs(b[0]), 1e-3):
        den = np.concatenate((a, [0.0])) + c * np.concatenate(([0.0], b))
        radius = max(abs(np.roots(den)))
        if best is None or radius < best[0]:
            best = (radius, c)
    if best[0] >= 0.9995:
        raise ValueError("no stable stimulus loop")
    return best[1]


def closed_loop(coefs, target, noise, clamp=None):
    """Error samples from a loop around the float filter, or the exact clamped one."""
    b, a = real_coefs(coefs)
    c = loop_gain(coefs)
    count = len(target)
    x = np.zeros(count, dtype=np.int64)
    y_out = np.zeros(count)
    xh = [0, 0, 0]
    yh = [0, 0, 0]
    state = start_state(*clamp) if clamp else None
    y_prev = 0.0
    noise = noise.tolist()
    target = target.tolist()
    for n in range(count):
        xn = min(max(round(noise[n] + c * (target[n] - y_prev)), -128), 127)
        if clamp is None:
            yn = b[0] * xn + b[1] * xh[0] + b[2] * xh[1] + b[3] * xh[2]
            yn -= a[1] * yh[0] + a[2] * yh[1] + a[3] * yh[2]
            y_prev = yn
            xh = [xn, xh[0], xh[1]]
            yh = [yn, yh[0], yh[1]]
        else:
            yn, state = exact_step(coefs, state, xn, *clamp)
            y_prev = yn / 2**HIST_FRAC
        x[n] = xn
        y_out[n] = yn
    return x, y_out


def windup_stimulus(coefs):
    """Error steps into both limits of an integrating bank, with the exact expected duty.

    The bank is first lifted to the middle of the limits and settled at zero error. Each
    step either returns to zero at once or ramps back to zero.
    """
    duty_lo, duty_hi = WINDUP_DUTY
    lo = duty_lo << HIST_FRAC
    hi = (duty_hi << HIST_FRAC) + 2**HIST_FRAC - 1
    state = start_state(lo, hi)
    x = []
    duty = []

    def push(xn, count=1):
        nonlocal state
        for _ in range(count):
            y, state = exact_step(coefs, state, xn, lo, hi)
            x.append(xn)
            duty.append(exact_duty(y, duty_hi))

    while not duty or duty[-1] < (duty_lo + duty_hi) // 2:
        if len(duty) > 20000:
            raise ValueError("lift does not reach the middle of the limits")
        push(WINDUP_LIFT)
    push(0, WINDUP_SETTLE)
    for amp in WINDUP_STEPS:
        for sign in (-1, 1):
            push(sign * amp, WINDUP_HOLD)
            push(0, WINDUP_SETTLE)
            push(sign * amp, WINDUP_HOLD)
            for k in range(WINDUP_RAMP):
                push(round(sign * amp * (WINDUP_RAMP - 1 - k) / WINDUP_RAMP))
            push(0, WINDUP_SETTLE)
    return np.array(x, dtype=np.int64), np.array(duty, dtype=float)


def windup_faults(x, duty, duty_lo, duty_hi):
    """Samples where the duty winds up or kicks after an error step into a limit.

    Checked after the first settled stretch. After a step whose first sample put the
    duty at the limit, the duty stays on the limit's side of its level before the step,
    within KICK_TOL, for as long as the error keeps the sign of the step, ramp back
    included. Unclamped excursions are checked only against the model.
    """
    faults = []
    zeros = 0
    armed = False
    level = None
    exc_level = None
    exc_first = 0
    exc_clamped = False
    for n in range(len(x)):
        xn = int(x[n])
        dn = duty[n]
        if not armed:
            zeros = zeros + 1 if xn == 0 else 0
            armed = zeros >= WINDUP_SETTLE // 2
            level = dn
            continue
        if xn != 0:
            limit = duty_lo if xn < 0 else duty_hi
            if x[n - 1] == 0:
                exc_level, exc_first = level, xn
                exc_clamped = dn == limit
            same_sign = (xn < 0) == (exc_first < 0)
            past = dn - exc_level if exc_first < 0 else exc_level - dn
            if exc_clamped and same_sign and past > KICK_TOL:
                faults.append((n, f"duty {dn:.0f} past the level {exc_level:.0f} before the step"))
        else:
            level = dn
    if not armed:
        faults.append((len(x), "never settled"))
    return faults


# walk: closed loop around a moving duty target, checked against lfilter
# full: full-range error samples with the widest limits, checked against lfilter
# sat: error driving the output into narrow limits, checked exactly against the clamped formula
# windup: with a pole at exactly 1, error steps into both limits, checked exactly
# rand: with a pole at exactly 1, open-loop random samples after a lift to mid-range
def make_runs(name, coefs, count, rng):
    b, a = real_coefs(coefs)
    k = np.arange(count)
    runs = []

    # rand, halving the span until the output stays inside the limits
    if sum(coefs[0:3]) == -(2**A_FRAC):
        lift = signal.lfilter(b, a, np.ones(LIFT_SAMPLES))[-1]
        mean = np.where(k < LIFT_SAMPLES, RAND_LEVEL / lift, 0.0)
        unit = np.where(k < LIFT_SAMPLES, 0.0, rng.uniform(-1.0, 1.0, count))
        span = RAND_SPAN
        while True:
            x = np.clip(np.round(mean + span * unit), -128, 127).astype(np.int64)
            y_ref = signal.lfilter(b, a, x)
            if y_ref.min() > 2 and y_ref.max() < DUTY_MAX_RESET - 2:
                break
            if span < 1.0:
                sys.exit(f"{name}_rand: no span keeps the output inside the limits")
            span /= 2
        print(f"{name}_rand: span {span:g} mV after a lift of {mean[0]:.2f} mV")
        runs.append((f"{name}_rand", x, y_ref, 0, DUTY_MAX_RESET, 2))

    # walk, with the target kept where the loop needs no more than about 90 mV
    dc_gain = abs(np.sum(b)) / max(abs(np.sum(a)), 1e-12)
    center = min(26000.0, 60.0 * dc_gain)
    ramp_in = np.minimum(1.0, k / 2000.0)
    target = np.maximum(ramp_in * (center + 0.7 * center * np.sin(2 * np.pi * k / 25000.0)), 3000.0)
    noise = rng.normal(0.0, 3.0, count) + np.cumsum(rng.normal(0.0, 0.05, count))
    x, _ = closed_loop(coefs, target, noise)
    runs.append((f"{name}_walk", x, signal.lfilter(b, a, x), 0, DUTY_MAX_RESET, 2))

    # full
    target = np.full(count, 32768.0)
    noise = rng.uniform(-160.0, 160.0, count)
    x, _ = closed_loop(coefs, target, noise)
    runs.append((f"{name}_full", x, signal.lfilter(b, a, x), 0, 0xFFFF, 2))

    # sat, exact clamped model
    sat_count = count // 5
    duty_lo, duty_hi = 0x2000, 0x6000
    lo = duty_lo << HIST_FRAC
    hi = (duty_hi << HIST_FRAC) + 2**HIST_FRAC - 1
    k = np.arange(sat_count)
    target = np.where((k // 1500) % 2 == 0, 40000.0, -8000.0)
    noise = rng.normal(0.0, 4.0, sat_count)
    x, y = closed_loop(coefs, target, noise, clamp=(lo, hi))
    duty = np.minimum(np.floor((y + 2 ** (HIST_FRAC - 1)) / 2**HIST_FRAC), duty_hi)
    runs.append((f"{name}_sat", x, duty, duty_lo, duty_hi, 0))

    # windup, with the model's own duty checked against the anti-windup rule
    if sum(coefs[0:3]) == -(2**A_FRAC):
        x, duty = windup_stimulus(coefs)
        faults = windup_faults(x, duty, *WINDUP_DUTY)
        if faults:
            sys.exit(f"{name}_windup: model breaks the anti-windup rule, first at sample {faults[0][0]}: {faults[0][1]}")
        print(f"{name}_windup: {len(x)} samples, duty {duty.min():.0f} to {duty.max():.0f}")
        runs.append((f"{name}_windup", x, duty, *WINDUP_DUTY, 0))
    return runs


def check_range(run):
    name, x, y_ref, duty_lo, duty_hi, tol = run
    if tol == 0:
        return
    if y_ref.min() < duty_lo + tol or y_ref.max() > duty_hi - tol:
        sys.exit(f"{name}: reference leaves the duty limits, range {y_ref.min():.1f} to {y_ref.max():.1f}")
    print(f"{name}: x {x.min()} to {x.max()}, duty {y_ref.min():.1f} to {y_ref.max():.1f}")


def main():
    parser = argparse.ArgumentParser(description="Compensator reference vectors")
    parser.add_argument("--out", type=pathlib.Path, help="vector folder")
    parser.add_argument("--cases", type=pathlib.Path, default=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--samples", type=int, default=100000)
    parser.add_argument("--write-cases", action="store_true", help="quantize DESIGNS into the case folder")
    args = parser.parse_args()

    if args.write_cases:
        write_cases(args.cases)
        return
    if args.out is None:
        parser.error("--out is required")

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    case_files = sorted(args.cases.glob("comp_coef_*.txt"))
    if len(case_files) < 2:
        sys.exit("need at least two coefficient sets")

    manifest = []
    for path in case_files:
        name = path.stem.removeprefix("comp_coef_")
        coefs = read_case(path)
        for run in make_runs(name, coefs, args.samples, rng):
            check_range(run)
            run_name, x, y_ref, duty_lo, duty_hi, tol = run
            with open(args.out / f"{run_name}.vec", "w") as vec:
                for xn, yn in zip(x, y_ref):
                    vec.write(f"{xn} {yn:.6f}\n")
            fields = [run_name, len(x), duty_lo, duty_hi, tol] + coefs
            manifest.append(" ".join(str(f) for f in fields) + "\n")

    (args.out / "manifest.txt").write_text("".join(manifest))
    print(f"wrote {len(manifest)} runs to {args.out}")


if __name__ == "__main__":
    main()
