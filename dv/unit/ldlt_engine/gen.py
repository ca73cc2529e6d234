#!/usr/bin/env python3
"""Banded systems and expected L/y records for the LDLT engine test.

Usage: gen.py BUILD_DIR [--full]. With --full only the 192x108 grid
(n = 20736, p = 109) is written, for the long run.
"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import fpformat as fp  # noqa: E402
from amv_model import ldlt  # noqa: E402

SEED = 1
RECORD_WORDS = 112

# (name, grid rows h, vertices n, mode); mode is rate (no gaps), stress
# (random gaps and backpressure), reset (stress, reset part-way) or fail
PROBLEMS = [
    ("p3", 2, 120, "rate"),
    ("p19", 18, 576, "rate"),
    ("p40", 39, 468, "rate"),
    ("p109", 108, 540, "rate"),
    ("p19_stress", 18, 576, "stress"),
    ("p40_reset", 39, 468, "reset"),
    ("p3_stress", 2, 90, "stress"),
    ("p19_fail", 18, 200, "fail"),
]
FULL = [("p109_full", 108, 20736, "rate")]


def grid_values(rng, h, n, fail=False):
    """Diagonally dominant grid system, with a negative pivot planted when fail is set."""
    offsets = (1, h - 1, h, h + 1)
    coupling = [[0.0] * 4 for _ in range(n)]
    for j in range(n):
        row = j % h
        for slot, offset in enumerate(offsets):
            if j + offset >= n:
                continue
            if h == 2 and slot == 1 and row == 0:
                continue
            if h == 2 and slot == 0 and row == 1:
                continue
            if rng.random() < 0.9:
                coupling[j][slot] = rng.uniform(-8.0, 8.0)
    weight = [0.0] * n
    for j in range(n):
        for slot, offset in enumerate(offsets):
            if j + offset < n:
                weight[j] += abs(coupling[j][slot])
                weight[j + offset] += abs(coupling[j][slot])
    values = []
    for j in range(n):
        diagonal = weight[j] * rng.uniform(1.05, 1.5) + rng.uniform(0.01, 2.0)
        if fail and j == n // 2:
            diagonal = -diagonal
        rhs = rng.uniform(-500.0, 500.0)
        values.append((diagonal, *coupling[j], rhs))
    return values


def write_problem(folder, index, name, h, n, mode, rng):
    values = grid_values(rng, h, n, fail=(mode == "fail"))
    system = ldlt.pack_grid(values, h)
    fac = ldlt.factor(system)
    p = system.p

    # assembled words in the AMV_ASM_COL order: diag, off1, offhm1, offh, offh1, rhs
    rows = []
    for row in values:
        words = [fp.pack(value)[0] if value != 0.0 else fp.ZERO for value in row]
        rows.append(words)
    with open(os.path.join(folder, f"vertices_{index}.txt"), "w") as handle:
        for words in rows:
            handle.write(" ".join(f"{w:08x}" for w in words) + "\n")

    # records: y_j, L(j+1..j+p, j), zero words past the band
    with open(os.path.join(folder, f"records_{index}.txt"), "w") as handle:
        for j in range(n):
            words = [fac.y[j]] + list(fac.l[j]) + [0] * (RECORD_WORDS - 1 - p)
            handle.write(" ".join(f"{w:08x}" for w in words) + "\n")
    print(f"ldlt_engine: {name}: n {n} p {p} mode {mode} failed {fac.failed} "
          f"pivot {fac.pivot_fail} overflow {fac.overflow} column {fac.fail_column}")
    return (f"{n} {p} {mode} {int(fac.pivot_fail)} {int(fac.overflow)} "
            f"{fac.fail_column if fac.failed else 0} {name}\n")


def main():
    folder = sys.argv[1]
    full = "--full" in sys.argv[2:]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)
    lines = []
    for index, (name, h, n, mode) in enumerate(FULL if full else PROBLEMS):
        lines.append(write_problem(folder, index, name, h, n, mode, rng))
    with open(os.path.join(folder, "problems.txt"), "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    main()
