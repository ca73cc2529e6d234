#!/usr/bin/env python3
"""L/y records and expected warp words for the backward substitution test.

Usage: gen.py BUILD_DIR
"""

import os
import random
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import fpformat as fp  # noqa: E402
from amv_model import hexfile  # noqa: E402
from amv_model import ldlt  # noqa: E402

SEED = 1
WARP_FRAC = 12
WARP_W = 32

# Grid problems (name, grid rows h, grid columns, mode). Mode rate runs without
# gaps or backpressure, stress adds both, reset and abort stop the problem
# part-way and then run it again from the start.
GRIDS = [
    ("p3", 2, 40, "rate"),
    ("p19", 18, 8, "rate"),
    ("p109", 108, 3, "rate"),
    ("p3_min", 2, 1, "stress"),
    ("p19_stress", 18, 6, "stress"),
    ("p109_stress", 108, 2, "stress"),
    ("p3_reset", 2, 30, "reset"),
    ("p19_abort", 18, 5, "abort"),
]

# Records made up directly, (name, n, p, mode, L exponent range, y exponent range).
# Their rows past the last vertex hold nonzero words, and the testbench fills
# the words past the band with random ones; the unit must ignore both.
RECORDS = [
    ("wide", 150, 23, "stress", (-24, -4), (-24, 14)),
    ("grow", 120, 7, "rate", (-2, 1), (-4, 4)),
]


def random_word(rng, low, high):
    """Valid nonzero solver word with a random sign and exponent in [low, high] (value scale)."""
    exponent = rng.randint(low, high)
    significand = rng.randint(1 << 23, (1 << 24) - 1)
    word, overflow = fp.pack(Fraction(significand, 1 << 23) * Fraction(2) ** exponent)
    assert not overflow
    return word | (rng.randint(0, 1) << fp.SIGN_BIT)


def grid_rows(np_rng, h, columns):
    rows = []
    for values in ldlt.random_grid(np_rng, h, columns):
        words = []
        for value in values:
            word, overflow = fp.pack(Fraction(float(value)))
            assert not overflow
            words.append(word)
        rows.append(tuple(words))
    return rows


def made_up_factorization(rng, n, p, l_range, y_range):
    """Random y and L words. Rows past the last vertex get nonzero words that must be ignored."""
    y = [random_word(rng, *y_range) for _ in range(n)]
    lower = []
    for j in range(n):
        column = []
        for _ in range(p):
            word = random_word(rng, *l_range)
            if rng.random() < 0.05:
                word = fp.ZERO
            column.append(word)
        lower.append(column)
    zeros = [fp.ZERO] * n
    return ldlt.Factorization(n=n, p=p, d=zeros, r=zeros, z=zeros, y=y, l=lower)


def write_records(folder, name, fac):
    words = []
    for j in range(fac.n):
        words.append(fac.y[j])
        words.extend(fac.l[j])
    hexfile.write_words(os.path.join(folder, f"{name}_ly.hex"), words,
                        f"{name}: y_j then L(j+1..j+p, j) per column, {fac.p + 1} words")


def expected_warp(fac):
    x, overflow = ldlt.back_substitute(fac)
    warp = []
    saturated = False
    for word in x:
        pattern, clipped = fp.to_fixed(word, WARP_FRAC, WARP_W)
        warp.append(pattern)
        saturated |= clipped
    return x, warp, overflow, saturated


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)
    np_rng = np.random.default_rng(SEED)
    lines = []

    for name, h, columns, mode in GRIDS:
        rows = grid_rows(np_rng, h, columns)
        x, fac, failed = ldlt.write_solver_files(folder, rows, h, name=name)
        _, warp, overflow, saturated = expected_warp(fac)
        assert not failed
        largest = max(abs(fp.to_float(word)) for word in x)
        print(f"back_sub: {name}: n {fac.n} p {fac.p} mode {mode}, largest |x| {largest:.3f}, "
              f"overflow {overflow} saturated {saturated}")
        lines.append(f"{name} {fac.n} {fac.p} {mode} {int(overflow)} {int(saturated)} 0\n")

    for name, n, p, mode, l_range, y_range in RECORDS:
        fac = made_up_factorization(rng, n, p, l_range, y_range)
        write_records(folder, name, fac)
        x, warp, overflow, saturated = expected_warp(fac)
        hexfile.write_words(os.path.join(folder, f"{name}_x.hex"), x, f"{name}: x_j per vertex")
        hexfile.write_words(os.path.join(folder, f"{name}_warp.hex"), warp,
                            f"{name}: warp word per vertex in vertex order, s19.12")
        print(f"back_sub: {name}: n {n} p {p} mode {mode}, overflow {overflow} saturated {saturated}")
        lines.append(f"{name} {n} {p} {mode} {int(overflow)} {int(saturated)} 1\n")

    with open(os.path.join(folder, "problems.txt"), "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    main()
