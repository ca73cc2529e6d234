"""Banded LDLT solver"""

from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path

import numpy as np
from scipy.linalg import solveh_banded

from . import fpformat as fp
from . import hexfile

# Offsets of the four upper neighbours of a vertex, by position in a grid row
GRID_OFFSETS = ("one", "h_minus_one", "h", "h_plus_one")


@dataclass
class BandedSystem:
    """Symmetric band matrix with p subdiagonals and a right-hand side, as words.

    band[j][d] holds A[j + d][j] for d = 0..p, and rhs[j] holds b[j].
    """

    p: int
    band: list
    rhs: list
    h: int = None

    @property
    def n(self):
        return len(self.rhs)

    def entry(self, i, j):
        """Word of A[i][j] for i >= j."""
        offset = i - j
        if offset > self.p or i >= self.n:
            return fp.ZERO
        return self.band[j][offset]


@dataclass
class Factorization:
    n: int
    p: int
    d: list
    r: list
    z: list
    y: list
    l: list
    failed: bool = False
    fail_column: int = None
    overflow: bool = False
    pivot_fail: bool = False

    def lower(self, i, k):
        """Word of L[i][k] for i > k."""
        offset = i - k - 1
        if offset >= self.p or i >= self.n:
            return fp.ZERO
        return self.l[k][offset]


@dataclass
class Comparison:
    tolerance: float
    share: float
    max_error: float
    misses: list = field(default_factory=list)

    def report(self, limit=20):
        lines = [f"{self.share * 100:.3f}% within {self.tolerance} "
                 f"(largest error {self.max_error:.6g}, {len(self.misses)} misses)"]
        for miss in self.misses[:limit]:
            lines.append("  vertex {index} column {column} row {row}: model {model:.6f} "
                         "reference {reference:.6f} error {error:.6f}".format(**miss))
        return "\n".join(lines)


def from_grid(rows, h):
    """Build the system of an h-row grid from the per-vertex words of the assembly.

    Each row is (A_jj, A_j+1_j, A_j+h-1_j, A_j+h_j, A_j+h+1_j, b_j) for vertex
    j = c h + r. Entries that reach past the last vertex are ignored.
    """
    if h < 2:
        raise ValueError("grid needs at least two rows")
    p = h + 1
    rows = list(rows)
    band = []
    rhs = []
    for j, row in enumerate(rows):
        diagonal, *neighbours, b = row
        column = [fp.ZERO] * (p + 1)
        column[0] = diagonal
        for offset, word in zip((1, h - 1, h, h + 1), neighbours):
            if fp.is_zero(word) or j + offset >= len(rows):
                continue

            # offsets 1 and h - 1 meet when h = 2, and then only one of them applies
            if not fp.is_zero(column[offset]):
                raise ValueError(f"vertex {j}: two entries at offset {offset}")
            column[offset] = word
        band.append(column)
        rhs.append(b)
    return BandedSystem(p=p, band=band, rhs=rhs, h=h)


def pack_grid(values, h):
    """Pack per-vertex exact or float values (six a vertex, as in from_grid) into a system."""
    rows = []
    for row in values:
        words = []
        for value in row:
            word, overflow = fp.pack(Fraction(value))
            if overflow:
                raise ValueError(f"value {value} out of range")
            words.append(word)
        rows.append(tuple(words))
    return from_grid(rows, h)


def _not_positive(word):
    return fp.is_zero(word) or bool(word >> fp.SIGN_BIT)


def factor(system):
    """LDLT with forward substitution in column order."""
    n, p = system.n, system.p
    fac = Factorization(n=n, p=p, d=[fp.ZERO] * n, r=[fp.ZERO] * n, z=[fp.ZERO] * n,
                        y=[fp.ZERO] * n, l=[[fp.ZERO] * p for _ in range(n)])

    def note(column, overflow):
        fac.overflow |= overflow
        if overflow and not fac.failed:
            fac.failed = True
            fac.fail_column = column

    for j in range(n):
        first = max(0, j - p)

        # latch the row operands
        row = {k: fac.lower(j, k) for k in range(first, j)}
        weighted = {}
        for k in range(first, j):
            weighted[k], overflow = fp.mul(row[k], fac.d[k])
            note(j, overflow)

        # pivot and its reciprocal
        terms = [(row[k], weighted[k], True) for k in range(first, j)]
        fac.d[j], overflow = fp.dot(terms, system.entry(j, j))
        note(j, overflow)
        if _not_positive(fac.d[j]):
            fac.pivot_fail = True
            if not fac.failed:
                fac.failed = True
                fac.fail_column = j
        fac.r[j], overflow = fp.recip(fac.d[j])
        note(j, overflow)

        # forward substitution
        terms = [(row[k], fac.z[k], True) for k in range(first, j)]
        fac.z[j], overflow = fp.dot(terms, system.rhs[j])
        note(j, overflow)
        fac.y[j], overflow = fp.mul(fac.z[j], fac.r[j])
        note(j, overflow)

        # column of L
        for i in range(j + 1, min(n, j + p + 1)):
            terms = [(fac.lower(i, k), weighted[k], True) for k in range(max(first, i - p), j)]
            total, overflow = fp.dot(terms, system.entry(i, j))
            note(j, overflow)
            fac.l[j][i - j - 1], overflow = fp.mul(total, fac.r[j])
            note(j, overflow)

    return fac


def back_substitute(fac):
    """Solve L^T x = y in reverse column order. Returns (x words, overflow)."""
    n, p = fac.n, fac.p
    x = [fp.ZERO] * n
    overflow = False
    for j in range(n - 1, -1, -1):
        terms = [(fac.lower(i, j), x[i], True) for i in range(j + 1, min(n, j + p + 1))]
        x[j], flag = fp.dot(terms, fac.y[j])
        overflow |= flag
    return x, overflow


def solve(system):
    """Factor and back-substitute. Returns (x words, factorization, failed)."""
    fac = factor(system)
    x, overflow = back_substitute(fac)
    return x, fac, fac.failed or overflow


def to_band_array(system):
    """Lower band storage of the matrix in float64, as solveh_banded takes it."""
    band = np.zeros((system.p + 1, system.n))
    for j in range(system.n):
        for offset in range(system.p + 1):
            if j + offset < system.n:
                band[offset, j] = fp.to_float(system.band[j][offset])
    return band


def to_dense(system):
    band = to_band_array(system)
    dense = np.zeros((system.n, system.n))
    for offset in range(system.p + 1):
        index = np.arange(system.n - offset)
        dense[index + offset, index] = band[offset, :system.n - offset]
        dense[index, index + offset] = band[offset, :system.n - offset]
    return dense


def reference_solve(system):
    """Float64 solution of the same system, from its words."""
    rhs = np.array([fp.to_float(word) for word in system.rhs])
    return solveh_banded(to_band_array(system), rhs, lower=True)


def compare(x_words, reference, h=None, tolerance=0.5):
    """Share of vertices within tolerance of the reference, and the misses."""
    model = np.array([fp.to_float(word) for word in x_words])
    error = np.abs(model - reference)
    misses = []
    for index in np.flatnonzero(error > tolerance):
        column, row = divmod(int(index), h) if h else (None, None)
        misses.append({"index": int(index), "column": column, "row": row,
                       "model": model[index], "reference": reference[index],
                       "error": error[index]})
    share = 1.0 - len(misses) / len(model) if len(model) else 1.0
    return Comparison(tolerance=tolerance, share=share,
                      max_error=float(error.max()) if len(model) else 0.0, misses=misses)


def random_grid(rng, h, w, rhs_range=100.0):
    """Float values of a random SPD grid system: weighted grid Laplacian plus an anchor."""
    n = h * w
    values = np.zeros((n, 6))
    values[:, 0] = rng.uniform(0.01, 1.0, n)
    for j in range(n):
        column, row = divmod(j, h)
        neighbours = (
            (1, 1, row < h - 1),
            (2, h - 1, row > 0 and column < w - 1),
            (3, h, column < w - 1),
            (4, h + 1, row < h - 1 and column < w - 1),
        )
        for slot, offset, present in neighbours:
            if present:
                weight = 10.0 ** rng.uniform(-3, 1)
                values[j, slot] = -weight
                values[j, 0] += weight
                values[j + offset, 0] += weight
    values[:, 5] = rng.uniform(-rhs_range, rhs_range, n)
    return values


def write_solver_files(out_dir, rows, h, name="solve"):
    """Solve the words of an assembled grid problem and write its expected files.

    Returns (x words, factorization, failed).
    """
    out_dir = Path(out_dir)
    rows = [tuple(row) for row in rows]
    n = len(rows)
    system = from_grid(rows, h)
    x, fac, failed = solve(system)
    shape = f"h {h}, columns {n // h}, band {system.p}"

    # assembly stream, six words a vertex
    hexfile.write_words(out_dir / f"{name}_asm.hex", [word for row in rows for word in row],
                        f"{name}: A_jj, A_j+1, A_j+h-1, A_j+h, A_j+h+1, b_j per vertex, {shape}")

    # L/y records without spare words
    records = []
    for j in range(n):
        records.append(fac.y[j])
        records.extend(fac.l[j])
    hexfile.write_words(out_dir / f"{name}_ly.hex", records,
                        f"{name}: y_j then L(j+1..j+p, j) per column, {system.p + 1} words, {shape}")

    hexfile.write_words(out_dir / f"{name}_pivot.hex", fac.d, f"{name}: D_j per column, {shape}")
    hexfile.write_words(out_dir / f"{name}_x.hex", x, f"{name}: x_j per vertex, {shape}")

    warp = [fp.to_fixed(word, 12, 32)[0] for word in x]
    hexfile.write_words(out_dir / f"{name}_warp.hex", warp,
                        f"{name}: warp word per vertex in vertex order, s19.12, {shape}")

    status = [int(failed), fac.fail_column if fac.fail_column is not None else 0xFFFF_FFFF]
    hexfile.write_words(out_dir / f"{name}_status.hex", status,
                        f"{name}: failed, first failing column or ffffffff")
    return x, fac, failed
