"""Float64 assembly checks."""

import numpy as np
import pytest

from amv_model import assembly, ldlt


def random_frame(seed, grid_w, grid_h, fill=0.5, step=(10.0, 8.0),
                 previous=True, scene_cut=False):
    rng = np.random.default_rng(seed)
    n = grid_w * grid_h
    bins = [0] * n
    for column in range(grid_w - 1):
        for row in range(grid_h - 1):
            count = rng.integers(0, 5) if rng.random() < fill else 0
            matches = []
            for _ in range(count):
                sx = int((column + rng.random()) * step[0] * 4)
                sy = int((row + rng.random()) * step[1] * 4)
                tx = min(max(sx + int(rng.integers(-60, 60)), 0), 0x3FFF)
                ty = min(max(sy + int(rng.integers(-8, 8)), 0), 0x3FFF)
                matches.append((sx, sy, tx, ty, int(rng.integers(1, 256))))
            bins[column * grid_h + row] = assembly.encode_bin(matches)
    words = None
    if previous:
        words = rng.integers(-8000, 8000, n) & 0xFFFF_FFFF
    return assembly.AssemblyInput(
        grid_w=grid_w, grid_h=grid_h,
        grid_recip=assembly.grid_recip_word(*step), bins=bins,
        saliency=rng.integers(0, 1 << 16, n),
        edge=rng.integers(0, 1 << 14, n),
        previous_words=words, scene_cut=scene_cut)


def energy_rows(frame, weights, problem):
    """Every energy term as (weight, {vertex: coefficient}, target)."""
    w, h = frame.grid_w, frame.grid_h
    n = w * h
    axis = assembly.problem_axis(problem)
    saliency = frame.saliency / 65536.0
    edge = frame.edge / 65536.0
    previous = frame.previous()
    rows = []

    # anchor and temporal terms
    for k in range(n):
        rows.append((weights.anchor, {k: 1.0}, 0.0))
        if not frame.scene_cut:
            rows.append((weights.temporal, {k: 1.0}, previous[k]))

    # saliency and edge differences
    for c in range(w):
        for r in range(h):
            k = c * h + r
            sal = weights.saliency * saliency[k] ** 2
            edge_weight = weights.edge * edge[k] ** 2
            if r + 1 < h:
                rows.append((sal, {k + 1: 1.0, k: -1.0}, 0.0))
                if axis == 0:
                    rows.append((edge_weight, {k + 1: 1.0, k: -1.0}, 0.0))
            if c + 1 < w:
                rows.append((sal, {k + h: 1.0, k: -1.0}, 0.0))
                if axis == 1:
                    rows.append((edge_weight, {k + h: 1.0, k: -1.0}, 0.0))

    # point constraints toward the midpoint of each match
    count = frame.match_count()
    point = weights.point * n / count if count else 0.0
    for k, word in enumerate(frame.bins):
        c, r = divmod(k, h)
        if r + 1 >= h or c + 1 >= w:
            continue
        for match in assembly.decode_bin(word):
            fx, fy = assembly.cell_fractions(match, c, r, frame)
            bilinear = {k: (1 - fx) * (1 - fy), k + 1: (1 - fx) * fy,
                        k + h: fx * (1 - fy), k + h + 1: fx * fy}
            scale = (saliency[k] * match.confidence / 256.0) ** 2
            source = (match.source_x, match.source_y)[axis]
            target = (match.target_x, match.target_y)[axis]
            rows.append((point * scale, bilinear, 0.5 * (target - source)))
    return rows


def dense_normal_equations(frame, weights, problem):
    n = frame.vertices
    matrix = np.zeros((n, n))
    rhs = np.zeros(n)
    for weight, coefficients, target in energy_rows(frame, weights, problem):
        for i, a in coefficients.items():
            rhs[i] += weight * a * target
            for j, b in coefficients.items():
                matrix[i, j] += weight * a * b
    return matrix, rhs


def band_of(matrix, h):
    n = matrix.shape[0]
    out = np.zeros((n, len(assembly.COLUMNS)))
    out[:, assembly.DIAG] = np.diag(matrix)
    for column, offset in ((assembly.OFF_1, 1), (assembly.OFF_HM1, h - 1),
                           (assembly.OFF_H, h), (assembly.OFF_H1, h + 1)):
        for k in range(n - offset):
            out[k, column] = matrix[k + offset, k]
    return out


@pytest.mark.parametrize("problem", range(4))
@pytest.mark.parametrize("size", [(5, 4), (7, 3), (4, 6)])
def test_assembly_matches_dense_energy(problem, size):
    frame = random_frame(10 + problem, *size)
    weights = assembly.Weights.recommended(anchor=0.01)
    assembled = assembly.assemble(frame, weights, problem)
    matrix, rhs = dense_normal_equations(frame, weights, problem)
    h = frame.grid_h

    # every entry outside the five diagonals must be zero
    mask = np.zeros_like(matrix, dtype=bool)
    for offset in (0, 1, h - 1, h, h + 1):
        mask |= np.eye(matrix.shape[0], k=offset, dtype=bool)
        mask |= np.eye(matrix.shape[0], k=-offset, dtype=bool)
    assert np.all(matrix[~mask] == 0.0)

    expected = band_of(matrix, h)
    np.testing.assert_allclose(assembled[:, :5], expected[:, :5],
                               rtol=1e-12, atol=1e-12)
    np.testing.assert_allclose(assembled[:, assembly.RHS], rhs,
                               rtol=1e-12, atol=1e-12)


def test_band_solution_matches_dense_solve():
    frame = random_frame(3, 6, 5)
    weights = assembly.Weights.recommended(anchor=0.01)
    assembled = assembly.assemble(frame, weights, 0)
    matrix, rhs = dense_normal_equations(frame, weights, 0)
    np.testing.assert_allclose(assembly.solve(assembled, 5),
                               np.linalg.solve(matrix, rhs), rtol=1e-9)


def test_height_two_shares_offset_one():
    frame = random_frame(4, 6, 2, fill=1.0)
    weights = assembly.Weights.recommended(anchor=0.01)
    assembled = assembly.assemble(frame, weights, 1)
    matrix, rhs = dense_normal_equations(frame, weights, 1)
    np.testing.assert_allclose(assembly.solve(assembled, 2),
                               np.linalg.solve(matrix, rhs), rtol=1e-9)


@pytest.mark.parametrize("problem", range(4))
def test_scene_cut_without_matches_keeps_regular_grid(problem):
    frame = random_frame(5, 8, 6, fill=0.0, scene_cut=True)
    assembled = assembly.assemble(frame, assembly.Weights.recommended(),
                                  problem)
    displacement = assembly.solve(assembled, frame.grid_h)
    assert np.all(np.abs(displacement) < 1e-9)


def test_uniform_disparity_is_recovered():
    w, h, step = 9, 7, 8.0
    shift = 12
    bins = [0] * (w * h)
    rng = np.random.default_rng(7)
    for column in range(w - 1):
        for row in range(h - 1):
            matches = []
            for _ in range(4):
                sx = int((column + rng.random()) * step * 4)
                sy = int((row + rng.random()) * step * 4)
                matches.append((sx, sy, sx + 4 * shift, sy, 255))
            bins[column * h + row] = assembly.encode_bin(matches)
    frame = assembly.AssemblyInput(
        w, h, assembly.grid_recip_word(step, step), bins,
        saliency=np.full(w * h, 1 << 15), edge=np.full(w * h, 6554),
        scene_cut=True)
    weights = assembly.Weights.recommended(anchor=1e-6)
    x = assembly.solve(assembly.assemble(frame, weights, 0), h)
    y = assembly.solve(assembly.assemble(frame, weights, 1), h)
    np.testing.assert_allclose(x, 0.5 * shift, atol=0.01)
    np.testing.assert_allclose(y, 0.0, atol=0.01)


def test_matches_outside_cells_are_skipped():
    frame = random_frame(9, 4, 3, fill=0.0, scene_cut=True)
    frame.bins[2] = assembly.encode_bin([(8, 60, 40, 60, 200)])
    frame.bins[9] = assembly.encode_bin([(100, 8, 40, 8, 200)])
    assert frame.match_count() == 0
    assembled = assembly.assemble(frame, assembly.Weights.recommended(), 0)
    assert np.all(assembled[:, assembly.RHS] == 0.0)


def test_bin_word_round_trip():
    matches = [(1, 2, 3, 4, 5), (0x3FFF, 0, 0x2000, 0x1234, 255)]
    decoded = assembly.decode_bin(assembly.encode_bin(matches))
    assert [(m.source_x, m.source_y, m.target_x, m.target_y, m.confidence)
            for m in decoded] == [(0.25, 0.5, 0.75, 1.0, 5),
                                  (0x3FFF / 4, 0.0, 0x800, 0x1234 / 4, 255)]


def test_warp_words_are_signed_q12():
    words = [0, 0x1000, 0xFFFF_F000, 0x8000_0000]
    np.testing.assert_array_equal(assembly.warp_to_float(words),
                                  [0.0, 1.0, -1.0, -(1 << 19)])


def test_packed_system_solves_within_half_pixel():
    frame = random_frame(21, 32, 18, fill=0.7)
    weights = assembly.Weights.recommended()
    assembled = assembly.assemble(frame, weights, 0)
    system = ldlt.pack_grid(assembled, frame.grid_h)
    x, _, failed = ldlt.solve(system)
    assert not failed
    result = ldlt.compare(x, assembly.solve(assembled, frame.grid_h),
                          h=frame.grid_h)
    print(result.report(5))
    assert result.share == 1.0
