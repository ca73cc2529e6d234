#!/usr/bin/env python3
"""Stimulus and expected results for the fixed-point conversion test."""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import fpformat as fp  # noqa: E402

SEED = 1
RANDOM_COUNT = 20000
WIDTH = 32
FRAC = 12


def word(sign, exp, man):
    return (sign << 31) | (exp << 24) | man


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)
    low, high = -(1 << (WIDTH - 1)), (1 << (WIDTH - 1)) - 1

    # from fixed: zero, extremes, powers of two and their neighbours, random lengths
    values = [0, 1, -1, low, high, low + 1]
    for bit in range(WIDTH - 1):
        for delta in (-1, 0, 1):
            values += [(1 << bit) + delta, -(1 << bit) + delta]
    for _ in range(RANDOM_COUNT):
        length = rng.randrange(1, WIDTH)
        values.append(rng.randrange(-(1 << length), 1 << length))
    values = [v for v in values if low <= v <= high]
    with open(os.path.join(folder, "from_fixed.txt"), "w") as handle:
        for value in values:
            result, overflow = fp.from_fixed(value, FRAC)
            handle.write(f"{value & 0xFFFF_FFFF:08x} {result:08x} {int(overflow)}\n")

    # to fixed: every exponent with edge mantissas, both signs, and random words
    words = [fp.ZERO, fp.ZERO | (1 << 31), fp.ONE, fp.MAX, fp.MAX | (1 << 31)]
    for exp in range(64):
        for man in ((1 << 23), (1 << 23) + 1, (1 << 24) - 1, (1 << 23) | rng.getrandbits(23)):
            words += [word(0, exp, man), word(1, exp, man)]
    for _ in range(RANDOM_COUNT):
        words.append(word(rng.getrandbits(1), rng.randrange(64), (1 << 23) | rng.getrandbits(23)))
    with open(os.path.join(folder, "to_fixed.txt"), "w") as handle:
        for a in words:
            result, overflow = fp.to_fixed(a, FRAC, WIDTH)
            handle.write(f"{a:08x} {result:08x} {int(overflow)}\n")
    print(f"fp_fixed: wrote {len(values)} and {len(words)} vectors")


if __name__ == "__main__":
    main()
