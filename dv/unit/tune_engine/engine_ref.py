#!/usr/bin/env python3

import argparse
import pathlib
import random

K_MIN = 256
K_MAX = 65535
MIX_ONE = 256
B_W = 32
ROUND_SHIFT = 20
B_MAX = 2 ** (B_W - 1) - 1
B_MIN = -(2 ** (B_W - 1))
NUM_B = 4


def tuned_numerator(k, mix, b_bank0, b_bank1):
    out = []
    for b0, b1 in zip(b_bank0, b_bank1):
        m = (MIX_ONE - mix) * b0 + mix * b1
        r = (k * m + 2 ** (ROUND_SHIFT - 1)) >> ROUND_SHIFT
        out.append(min(max(r, B_MIN), B_MAX))
    return out


def random_b(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return rng.choice((B_MIN, B_MAX, B_MIN + 1, B_MAX - 1, 0, -1, 1))
    if kind == 1:
        return rng.randint(B_MIN, B_MAX)
    if kind == 2:
        # 8 to 40 duty LSB per mV with 16 fraction bits, the range of real designs
        return rng.randint(-(40 << 16), 40 << 16)
    if kind == 3:
        return rng.randint(-(1 << 28), 1 << 28)
    if kind == 4:
        return rng.randint(-(1 << 16), 1 << 16)
    # whole high limb, low limb zero
    return rng.randint(-(2**15), 2**15 - 1) << 16


def random_k(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return rng.choice((K_MIN, K_MAX, 4096, K_MIN + 1, K_MAX - 1))
    if kind == 1:
        return rng.randint(K_MIN, K_MAX)
    if kind == 2:
        return rng.randint(0, K_MAX)
    return rng.randint(2048, 8192)


def random_mix(rng):
    if rng.randrange(3) == 0:
        return rng.choice((0, 1, 128, 255, MIX_ONE))
    return rng.randint(0, MIX_ONE)


def main():
    parser = argparse.ArgumentParser(description="tuned numerator vectors")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sets", type=int, default=4000)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for _ in range(args.sets):
        k = random_k(rng)
        mix = random_mix(rng)
        bank0 = [random_b(rng) for _ in range(NUM_B)]
        if rng.randrange(4) == 0:
            bank1 = list(bank0)
        else:
            bank1 = [random_b(rng) for _ in range(NUM_B)]
        expect = tuned_numerator(k, mix, bank0, bank1)
        # a fifth of the sets is stopped part way and then run again
        stop_at = rng.randint(1, 40) if rng.randrange(5) == 0 else 0
        fields = [k, mix, stop_at] + bank0 + bank1 + expect
        lines.append(" ".join(str(v) for v in fields))

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "sets.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
