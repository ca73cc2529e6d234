"""Banded LDLT solver against float64"""

import numpy as np
import pytest

from amv_model import fpformat as fp
from amv_model import hexfile
from amv_model import ldlt


def dense_factors(fac):
    lower = np.eye(fac.n)
    for k in range(fac.n):
        for i in range(k + 1, min(fac.n, k + fac.p + 1)):
            lower[i, k] = fp.to_float(fac.lower(i, k))
    pivots = np.array([fp.to_float(word) for word in fac.d])
    return lower, pivots


@pytest.mark.parametrize("h,w", [(2, 8), (18, 4), (108, 3)])
def test_random_spd_grid(h, w):
    p = h + 1
    rng = np.random.default_rng(1000 + p)
    for trial in range(2):
        system = ldlt.pack_grid(ldlt.random_grid(rng, h, w), h)
        assert system.p == p
        print(f"p = {p}, n = {system.n}, trial {trial}")

        x, fac, failed = ldlt.solve(system)
        assert not failed
        reference = ldlt.reference_solve(system)
        result = ldlt.compare(x, reference, h=h, tolerance=1e-3)
        print(result.report())
        assert result.share == 1.0

        # check the factors themselves against the matrix
        lower, pivots = dense_factors(fac)
        dense = ldlt.to_dense(system)
        rebuilt = lower @ np.diag(pivots) @ lower.T
        assert np.max(np.abs(rebuilt - dense)) <= 1e-5 * np.max(np.abs(dense))

        # forward substitution gives L D y = b
        y = np.array([fp.to_float(word) for word in fac.y])
        rhs = np.array([fp.to_float(word) for word in system.rhs])
        assert np.allclose(lower @ (pivots * y), rhs, rtol=0, atol=1e-4 * np.max(np.abs(rhs)))


def test_general_band():
    rng = np.random.default_rng(7)
    n, p = 40, 5
    band_values = np.zeros((p + 1, n))
    band_values[1:] = rng.uniform(-1.0, 1.0, (p, n))
    band_values[0] = 2.0 * p + rng.uniform(0.0, 1.0, n)
    band = [[fp.from_float(band_values[d, j] if j + d < n else 0.0)[0] for d in range(p + 1)]
            for j in range(n)]
    rhs = [fp.from_float(value)[0] for value in rng.uniform(-10.0, 10.0, n)]
    system = ldlt.BandedSystem(p=p, band=band, rhs=rhs)

    x, _, failed = ldlt.solve(system)
    assert not failed
    result = ldlt.compare(x, ldlt.reference_solve(system), tolerance=1e-5)
    print(result.report())
    assert result.share == 1.0


def test_grid_ignores_entries_past_the_end():
    h, w = 3, 2
    values = ldlt.random_grid(np.random.default_rng(3), h, w)
    system = ldlt.pack_grid(values, h)
    rows = [tuple(fp.from_float(v)[0] for v in row) for row in values]
    last = list(rows[-1])
    last[3] = fp.ONE
    rows[-1] = tuple(last)
    assert ldlt.from_grid(rows, h).band == system.band


def test_non_positive_pivot_fails():
    rng = np.random.default_rng(11)
    h, w = 4, 3
    values = ldlt.random_grid(rng, h, w)
    values[5, 0] = -values[5, 0]
    _, fac, failed = ldlt.solve(ldlt.pack_grid(values, h))
    print(f"failed at column {fac.fail_column}")
    assert failed and fac.pivot_fail
    assert fac.fail_column <= 5


def test_zero_pivot_fails():
    values = np.zeros((6, 6))
    values[:, 0] = 1.0
    values[3, 0] = 0.0
    values[:, 5] = 1.0
    _, fac, failed = ldlt.solve(ldlt.pack_grid(values, 2))
    assert failed and fac.pivot_fail and fac.fail_column == 3
    assert fac.overflow


def test_indefinite_matrix_fails():
    # Positive diagonal, but the Schur complement goes negative at column 1.
    values = np.zeros((4, 6))
    values[:, 0] = 1.0
    values[0, 1] = 2.0
    values[:, 5] = 1.0
    _, fac, failed = ldlt.solve(ldlt.pack_grid(values, 2))
    assert failed and fac.pivot_fail and fac.fail_column == 1


def test_overflow_fails():
    values = np.zeros((4, 6))
    values[:, 0] = 2.0 ** -20
    values[:, 5] = 2.0 ** 39
    _, fac, failed = ldlt.solve(ldlt.pack_grid(values, 2))
    assert failed and fac.overflow and not fac.pivot_fail
    assert fac.fail_column == 0


def test_positive_definite_solve_passes():
    values = np.zeros((4, 6))
    values[:, 0] = 1.0
    values[:, 5] = [1.0, -2.0, 3.0, -4.0]
    x, fac, failed = ldlt.solve(ldlt.pack_grid(values, 2))
    assert not failed and fac.fail_column is None
    assert [fp.to_float(word) for word in x] == [1.0, -2.0, 3.0, -4.0]


def test_solver_files(build_dir):
    h, w = 3, 4
    rows = [tuple(fp.from_float(value)[0] for value in row)
            for row in ldlt.random_grid(np.random.default_rng(21), h, w)]
    x, fac, failed = ldlt.write_solver_files(build_dir, rows, h)
    assert not failed

    _, words = hexfile.read_words(build_dir / "solve_asm.hex")
    assert words == [word for row in rows for word in row]
    _, words = hexfile.read_words(build_dir / "solve_ly.hex")
    assert len(words) == h * w * (h + 2)
    assert words[:h + 2] == [fac.y[0]] + fac.l[0]
    _, words = hexfile.read_words(build_dir / "solve_warp.hex")
    assert [fp.signed(word, 32) for word in words] == [
        int(fp.unpack(word) * 4096) for word in x]
    _, words = hexfile.read_words(build_dir / "solve_status.hex")
    assert words == [0, 0xFFFF_FFFF]


def test_bit_exact_against_dense_recurrence():
    # Recompute the spec's recurrences on dense word matrices with the independent
    # pack and dot of the format tests, and compare every word.
    from test_fpformat import reference_dot, reference_pack

    h, w = 3, 5
    rows = [tuple(fp.from_float(value)[0] for value in row)
            for row in ldlt.random_grid(np.random.default_rng(33), h, w)]
    system = ldlt.from_grid(rows, h)
    n, p = system.n, system.p

    def rmul(a, b):
        return reference_pack(fp.unpack(a) * fp.unpack(b))[0]

    lower = [[fp.ZERO] * n for _ in range(n)]
    pivot, z, y = [fp.ZERO] * n, [fp.ZERO] * n, [fp.ZERO] * n
    for j in range(n):
        ks = range(max(0, j - p), j)
        weighted = {k: rmul(lower[j][k], pivot[k]) for k in ks}
        pivot[j] = reference_dot([(lower[j][k], weighted[k], True) for k in ks], system.entry(j, j))[0]
        inverse = reference_pack(1 / fp.unpack(pivot[j]))[0]
        z[j] = reference_dot([(lower[j][k], z[k], True) for k in ks], system.rhs[j])[0]
        y[j] = rmul(z[j], inverse)
        for i in range(j + 1, min(n, j + p + 1)):
            terms = [(lower[i][k], weighted[k], True) for k in ks if k >= i - p]
            lower[i][j] = rmul(reference_dot(terms, system.entry(i, j))[0], inverse)
    x = [fp.ZERO] * n
    for j in reversed(range(n)):
        terms = [(lower[i][j], x[i], True) for i in range(j + 1, min(n, j + p + 1))]
        x[j] = reference_dot(terms, y[j])[0]

    model_x, fac, failed = ldlt.solve(system)
    assert not failed
    assert fac.d == pivot
    assert fac.y == y
    for j in range(n):
        for i in range(j + 1, min(n, j + p + 1)):
            assert fac.lower(i, j) == lower[i][j]
    assert model_x == x
