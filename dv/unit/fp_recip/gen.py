#!/usr/bin/env python3
"""Stimulus and expected results for the reciprocal test."""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import fpformat as fp  # noqa: E402

SEED = 1
RANDOM_COUNT = 20000
SWEEP_STRIDE = 61


def word(sign, exp, man):
    return (sign << 31) | (exp << 24) | man


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)
    words = [fp.ZERO, fp.ZERO | (1 << 31), fp.ONE, fp.MAX, 0x8000_0000 | fp.MAX]

    # every exponent with the mantissas next to each seed-table boundary
    for exp in range(64):
        for index in range(256):
            base = (1 << 23) | (index << 15)
            for man in (base, base + 1, base + (1 << 14), base + (1 << 15) - 1):
                words.append(word(rng.getrandbits(1), exp, man))

    # a sweep of the mantissa range at a prime stride
    for man in range(1 << 23, 1 << 24, SWEEP_STRIDE):
        words.append(word(rng.getrandbits(1), rng.randrange(64), man))
    words.append(word(0, 24, (1 << 24) - 1))

    for _ in range(RANDOM_COUNT):
        words.append(word(rng.getrandbits(1), rng.randrange(64), (1 << 23) | rng.getrandbits(23)))

    with open(os.path.join(folder, "vectors.txt"), "w") as handle:
        for a in words:
            result, overflow = fp.recip(a)
            handle.write(f"{a:08x} {result:08x} {int(overflow)}\n")
    print(f"fp_recip: wrote {len(words)} vectors")


if __name__ == "__main__":
    main()
