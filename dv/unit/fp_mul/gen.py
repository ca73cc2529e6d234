#!/usr/bin/env python3
"""Stimulus and expected results for the multiplier test."""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import fpformat as fp  # noqa: E402

SEED = 1
RANDOM_COUNT = 20000


def word(sign, exp, man):
    return (sign << 31) | (exp << 24) | man


def random_word(rng):
    if rng.random() < 0.03:
        return fp.ZERO | (rng.getrandbits(1) << 31)
    return word(rng.getrandbits(1), rng.randrange(64), (1 << 23) | rng.getrandbits(23))


def corner_words():
    mans = [1 << 23, (1 << 23) + 1, (1 << 24) - 1, 0xB504F3, 0xC00000]
    out = [fp.ZERO, fp.ONE, fp.MAX, 0x8000_0000 | fp.ONE]
    for exp in (0, 1, 22, 23, 24, 25, 31, 32, 39, 40, 62, 63):
        for man in mans:
            out.append(word(0, exp, man))
            out.append(word(1, exp, man))
    return out


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)
    pairs = []
    corners = corner_words()
    for a in corners:
        for b in corners:
            pairs.append((a, b))

    # every exponent pair, so each saturation and flush boundary is crossed
    for exp_a in range(64):
        for exp_b in range(64):
            man_a = rng.choice([(1 << 23), (1 << 24) - 1, (1 << 23) | rng.getrandbits(23)])
            man_b = rng.choice([(1 << 23), (1 << 24) - 1, (1 << 23) | rng.getrandbits(23)])
            pairs.append((word(rng.getrandbits(1), exp_a, man_a), word(rng.getrandbits(1), exp_b, man_b)))
    for _ in range(RANDOM_COUNT):
        pairs.append((random_word(rng), random_word(rng)))

    with open(os.path.join(folder, "vectors.txt"), "w") as handle:
        for a, b in pairs:
            result, overflow = fp.mul(a, b)
            handle.write(f"{a:08x} {b:08x} {result:08x} {int(overflow)}\n")
    print(f"fp_mul: wrote {len(pairs)} vectors")


if __name__ == "__main__":
    main()
