#!/usr/bin/env python3

import argparse
import pathlib
import sys

import numpy as np
from scipy import signal

A_FRAC = 20
B_FRAC = 16
A_W = 24
B_W = 32
HIST_FRAC = 8
ACC_FRAC = A_FRAC + HIST_FRAC
SUM_FRAC = B_FRAC
X_FRAC = 4
X_SCALE = 2**X_FRAC
X_Q_MAX = 4095
DUTY_MAX_RESET = 0xE000
COEF_NAMES = ("a1", "a2", "a3", "b0", "b1", "b2", "b3")
INJ_MIN, INJ_MAX = -2048, 2047
SIN_FRAC = 14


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
TUNED_COPIES = 40
TUNED_DUTY = (0x0C00, 0x9000)


def check_coefs(coefs):
    for i, value in enumerate(coefs):
        width = A_W if i < 3 else B_W
        if not -(2 ** (width - 1)) <= value < 2 ** (width - 1):
            raise ValueError("coefficient out of range")
    return coefs


def quantize(gain, zeros, poles):
    b = gain * np.poly(zeros)
    a = np.poly(poles)
    b_int = [int(round(v * 2**B_FRAC)) for v in b]
    a_int = [int(round(v * 2**A_FRAC)) for v in a[1:]]
    if 1.0 in poles:
        # keep the pole at exactly 1 after rounding
        a_int[2] = -(2**A_FRAC + a_int[0] + a_int[1])
    return check_coefs(a_int + b_int)


def sat32(value):
    return min(max(value, -(2 ** (B_W - 1))), 2 ** (B_W - 1) - 1)


def tuned_copy(bank0, bank1, gain, mix):
    """Tuned set of Knobs and the tuned set: denominator of bank 0, mixed and scaled numerator."""
    numer = []
    for i in range(3, 7):
        m = (256 - mix) * bank0[i] + mix * bank1[i]
        numer.append(sat32((gain * m + 2**19) >> 20))
    return check_coefs(list(bank0[0:3]) + numer)



def real_coefs(coefs):
    a = np.array([1.0] + [v / 2**A_FRAC for v in coefs[0:3]])
    b = np.array([v / 2**B_FRAC for v in coefs[3:7]])
    return b, a


def back_calc(y, partial, b0):
    """Input history entry of a clamped sample, in 1/X_SCALE mV, truncated toward zero.

    partial is the history sum in 2^-16 duty LSB and y the clamped output in 2^-8.
    """
    d = (y << (SUM_FRAC - HIST_FRAC)) - partial
    q = X_Q_MAX if b0 == 0 else min(abs(d) * X_SCALE // abs(b0), X_Q_MAX)
    return -q if (d < 0) != (b0 < 0) else q


def exact_step(coefs, state, x, lo, hi):
    """One output and the state it leaves, see exact_output."""
    y, state, _ = exact_output(coefs, state, x, lo, hi)
    return y, state


def exact_output(coefs, state, x, lo, hi):
    """One output of the specified arithmetic and the filter state it leaves.

    state is (x history in 1/X_SCALE mV, y history, residue), newest first. A clamped
    sample leaves the clamped output in the y history and, in the x history, the input
    that would have produced it from the same history.
    """
    a1, a2, a3, b0, b1, b2, b3 = coefs
    xh, yh, resid = state
    acc = (b0 * x * X_SCALE + b1 * xh[0] + b2 * xh[1] + b3 * xh[2]) * 2 ** (ACC_FRAC - B_FRAC - X_FRAC)
    acc -= a1 * yh[0] + a2 * yh[1] + a3 * yh[2]
    acc += resid
    r = (acc + 2 ** (A_FRAC - 1)) >> A_FRAC
    y = min(max(r, lo), hi)
    if y != r:
        partial = ((acc + 2 ** (A_FRAC - 1)) >> (ACC_FRAC - SUM_FRAC)) - b0 * x
        return y, ([back_calc(y, partial, b0), xh[0], xh[1]], [y, yh[0], yh[1]], 0), True
    return y, ([x * X_SCALE, xh[0], xh[1]], [y, yh[0], yh[1]], acc - (r << A_FRAC)), False


def start_state(lo, hi, preload=0):
    """State after a clear: the start-up duty, clamped, in every output tap."""
    y = min(max(preload << HIST_FRAC, lo), hi)
    return ([0, 0, 0], [y, y, y], 0)


def exact_duty(y, duty_hi):
    return min((y + 2 ** (HIST_FRAC - 1)) >> HIST_FRAC, duty_hi)


def inject(u, p, duty_lo, duty_hi):
    """Duty with the injected term, d = min(max(u + p, DUTY_MIN), DUTY_MAX)."""
    return min(max(u + p, duty_lo), duty_hi)


def sine_table():
    k = np.arange(256)
    return [int(v) for v in np.round(2**SIN_FRAC * np.sin(2 * np.pi * (k + 0.5) / 1024))]


def sine(table, phi):
    k = (phi >> 6) & 1023
    quarter, idx = divmod(k, 256)
    value = table[idx if quarter in (0, 2) else 255 - idx]
    return value if quarter < 2 else -value


def injection(count, rng):
    """Injected terms of Injection for a random frequency and amplitude, with full-scale bursts."""
    table = sine_table()
    freq = int(rng.integers(200, 8000))
    amp = int(rng.integers(100, 600))
    phi = 0
    p = np.zeros(count, dtype=np.int64)
    for n in range(count):
        p[n] = (amp * sine(table, phi) + 2 ** (SIN_FRAC - 1)) >> SIN_FRAC
        phi = (phi + freq) % 2**16
        if n % 5000 >= 4900:
            p[n] = INJ_MIN if (n // 5) % 2 == 0 else INJ_MAX
    return p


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
# inj: the walk samples with an injected term, d checked against the clamped lfilter output plus p
# tuned: closed loop switching between the banks and tuned copies, with injection, checked exactly
def plain_run(name, x, y_ref, duty_lo, duty_hi, tol):
    count = len(x)
    return {
        "name": name,
        "x": x,
        "u": y_ref,
        "d": y_ref,
        "p": np.zeros(count, dtype=np.int64),
        "clamp": None,
        "req": None,
        "lo": duty_lo,
        "hi": duty_hi,
        "tol": tol,
        "copies": [],
    }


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
        runs.append(plain_run(f"{name}_rand", x, y_ref, 0, DUTY_MAX_RESET, 2))

    # walk, with the target kept where the loop needs no more than about 90 mV
    dc_gain = abs(np.sum(b)) / max(abs(np.sum(a)), 1e-12)
    center = min(26000.0, 60.0 * dc_gain)
    ramp_in = np.minimum(1.0, k / 2000.0)
    target = np.maximum(ramp_in * (center + 0.7 * center * np.sin(2 * np.pi * k / 25000.0)), 3000.0)
    noise = rng.normal(0.0, 3.0, count) + np.cumsum(rng.normal(0.0, 0.05, count))
    x, _ = closed_loop(coefs, target, noise)
    y_walk = signal.lfilter(b, a, x)
    runs.append(plain_run(f"{name}_walk", x, y_walk, 0, DUTY_MAX_RESET, 2))

    # inj, the walk samples with an injected term on the duty
    p = injection(count, rng)
    run = plain_run(f"{name}_inj", x, y_walk, 0, DUTY_MAX_RESET, 2)
    run["p"] = p
    run["d"] = np.clip(y_walk + p, 0, DUTY_MAX_RESET)
    runs.append(run)

    # full
    target = np.full(count, 32768.0)
    noise = rng.uniform(-160.0, 160.0, count)
    x, _ = closed_loop(coefs, target, noise)
    runs.append(plain_run(f"{name}_full", x, signal.lfilter(b, a, x), 0, 0xFFFF, 2))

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
    runs.append(plain_run(f"{name}_sat", x, duty, duty_lo, duty_hi, 0))

    # windup, with the model's own duty checked against the anti-windup rule
    if sum(coefs[0:3]) == -(2**A_FRAC):
        x, duty = windup_stimulus(coefs)
        faults = windup_faults(x, duty, *WINDUP_DUTY)
        if faults:
            sys.exit(f"{name}_windup: model breaks the anti-windup rule, first at sample {faults[0][0]}: {faults[0][1]}")
        print(f"{name}_windup: {len(x)} samples, duty {duty.min():.0f} to {duty.max():.0f}")
        runs.append(plain_run(f"{name}_windup", x, duty, *WINDUP_DUTY, 0))

    runs.append(tuned_run(name, coefs, count, rng))
    return runs


def second_bank(name):
    """Bank 1 of a design: the same poles, more gain and zeros moved towards z = 0."""
    gain, zeros, poles = DESIGNS[name]
    return quantize(1.25 * gain, tuple(0.97 * z for z in zeros), poles)


def tuned_run(name, bank0, count, rng):
    """Closed loop whose samples switch between the banks and tuned copies.

    A request is applied before a sample (when 0), in the cycle the sample arrives (1) or
    while it is in progress (2). The set that the rule selects for each sample follows the
    partial sum start before it, so only a request before the sample applies to it.
    """
    bank1 = second_bank(name)
    copies = []
    for _ in range(TUNED_COPIES):
        gain = int(rng.integers(2900, 5800))
        mix = int(rng.integers(0, 257))
        copies.append(tuned_copy(bank0, bank1, gain, mix))
    duty_lo, duty_hi = TUNED_DUTY
    lo = duty_lo << HIST_FRAC
    hi = (duty_hi << HIST_FRAC) + 2**HIST_FRAC - 1

    req = np.full((count, 3), -1, dtype=np.int64)
    k = 0
    while True:
        k += int(rng.integers(20, 300))
        if k >= count:
            break
        kind = int(rng.integers(0, 4))
        copy = int(rng.integers(0, TUNED_COPIES)) if kind >= 2 else -1
        req[k] = (min(kind, 2), copy, int(rng.integers(0, 3)))

    k = np.arange(count)
    c = loop_gain(bank0)
    dc_gain = abs(sum(bank0[3:7]) / 2**B_FRAC) / max(abs(1 + sum(bank0[0:3]) / 2**A_FRAC), 1e-12)
    center = min(20000.0, 60.0 * dc_gain)
    target = np.maximum(np.minimum(1.0, k / 2000.0) * (center + 0.6 * center * np.sin(2 * np.pi * k / 17000.0)), 3000.0)
    noise = rng.normal(0.0, 3.0, count).tolist()
    target = target.tolist()
    p = injection(count, rng)

    state = start_state(lo, hi)
    x = np.zeros(count, dtype=np.int64)
    u = np.zeros(count)
    d = np.zeros(count)
    clamp = np.zeros(count, dtype=np.int64)
    cur = (0, -1)
    d_prev = 0
    for n in range(count):
        request = (int(req[n][0]), int(req[n][1])) if req[n][0] >= 0 else None
        if request is not None and req[n][2] == 0:
            cur = request
        coefs = bank0 if cur[0] == 0 else bank1 if cur[0] == 1 else copies[cur[1]]
        if request is not None and req[n][2] != 0:
            cur = request
        xn = min(max(round(noise[n] + c * (target[n] - d_prev)), -128), 127)
        y, state, saturated = exact_output(coefs, state, xn, lo, hi)
        un = exact_duty(y, duty_hi)
        dn = inject(un, int(p[n]), duty_lo, duty_hi)
        x[n] = xn
        u[n] = un
        d[n] = dn
        clamp[n] = int(saturated or dn != un + p[n])
        d_prev = dn
    print(f"{name}_tuned: {np.count_nonzero(req[:, 0] >= 0)} requests, {int(clamp.sum())} clamped outputs")
    return {
        "name": f"{name}_tuned",
        "x": x,
        "u": u,
        "d": d,
        "p": p,
        "clamp": clamp,
        "req": req,
        "lo": duty_lo,
        "hi": duty_hi,
        "tol": 0,
        "bank1": bank1,
        "copies": copies,
    }


def check_range(run):
    name, x, y_ref, duty_lo, duty_hi, tol = (run[k] for k in ("name", "x", "u", "lo", "hi", "tol"))
    if tol == 0:
        return
    if y_ref.min() < duty_lo + tol or y_ref.max() > duty_hi - tol:
        sys.exit(f"{name}: reference leaves the duty limits, range {y_ref.min():.1f} to {y_ref.max():.1f}")
    print(f"{name}: x {x.min()} to {x.max()}, duty {y_ref.min():.1f} to {y_ref.max():.1f}")


def main():
    parser = argparse.ArgumentParser(description="Compensator reference vectors")
    parser.add_argument("--out", type=pathlib.Path, help="vector folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--samples", type=int, default=100000)
    args = parser.parse_args()

    if args.out is None:
        parser.error("--out is required")

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    # one line per run: name, samples, limits, tolerance, tuned copies, bank 0 and bank 1
    # one line per sample: x, requested set, copy, when, p, u, d, clamp (-1 unchecked)
    manifest = []
    for name in sorted(DESIGNS):
        coefs = quantize(*DESIGNS[name])
        for run in make_runs(name, coefs, args.samples, rng):
            check_range(run)
            count = len(run["x"])
            req = run["req"] if run["req"] is not None else np.full((count, 3), -1, dtype=np.int64)
            clamp = run["clamp"] if run["clamp"] is not None else np.full(count, -1, dtype=np.int64)
            with open(args.out / f"{run['name']}.vec", "w") as vec:
                for n in range(count):
                    vec.write(
                        f"{run['x'][n]} {req[n][0]} {req[n][1]} {req[n][2]} {run['p'][n]} "
                        f"{run['u'][n]:.6f} {run['d'][n]:.6f} {clamp[n]}\n"
                    )
            with open(args.out / f"{run['name']}.copies", "w") as out:
                for copy in run["copies"]:
                    out.write(" ".join(str(v) for v in copy) + "\n")
            bank1 = run.get("bank1", second_bank(name))
            fields = [run["name"], count, run["lo"], run["hi"], run["tol"], len(run["copies"])]
            manifest.append(" ".join(str(f) for f in fields + coefs + bank1) + "\n")

    (args.out / "manifest.txt").write_text("".join(manifest))
    print(f"wrote {len(manifest)} runs to {args.out}")


if __name__ == "__main__":
    main()
