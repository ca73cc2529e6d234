"""Float64 EWA renderer checks."""

import numpy as np

from amv_model import render

LATTICE = render.Lattice(a=1, b=1, c=0, n=8)


def identity_splats(view_w, view_h, views, rgb, step=2.0):
    xs, ys, jacobians, colours, view_ids = [], [], [], [], []
    for view in range(views):
        x, y, jacobian = render.pixel_warp(
            np.zeros(4 * 3), np.zeros(4 * 3), 3, view_w / 3, view_h / 2,
            view_w, view_h, 0.0, step, step)
        xs.append(x.ravel())
        ys.append(y.ravel())
        jacobians.append(jacobian.reshape(-1, 2, 2))
        colours.append(rgb.reshape(-1, 3))
        view_ids.append(np.full(x.size, view))
    return render.Splats(np.concatenate(xs), np.concatenate(ys),
                         np.concatenate(jacobians), np.concatenate(colours),
                         np.concatenate(view_ids))


def test_lattice_views():
    lattice = render.Lattice.from_word(0x8103)
    assert (lattice.a, lattice.b, lattice.c, lattice.n) == (3, 0, 1, 8)
    assert lattice.view(5, 2) == (3 * 5 + 1) % 8


def test_flat_image_renders_flat():
    rgb = np.empty((12, 16, 3), dtype=np.int64)
    rgb[...] = (100, 512, 1023)
    splats = identity_splats(16, 12, 8, rgb)
    weight, value = render.render_float(splats, 32, 24, LATTICE, 1.22)
    codes = render.normalize_float(weight, value)
    inner = codes[4:-4, 12:-12]
    assert np.all(weight[4:-4, 12:-12] > 0)
    assert np.all(inner[:, 0::3] == 100)
    assert np.all(inner[:, 1::3] == 512)
    assert np.all(inner[:, 2::3] == 1023)


def test_single_splat_weights_match_gaussian():
    jacobian = np.array([[[1.8, 0.3], [-0.2, 2.1]]])
    splats = render.Splats(np.array([10.3]), np.array([7.6]), jacobian,
                           np.array([[1000, 1000, 1000]]), np.array([3]))
    sigma2_disp = 1.37
    weight, value = render.render_float(splats, 24, 16, LATTICE, sigma2_disp)

    # direct evaluation of every subpixel of view 3
    cov = render.SIGMA_I ** 2 * jacobian[0] @ jacobian[0].T
    cov[0, 0] = max(cov[0, 0], sigma2_disp)
    cov[1, 1] = max(cov[1, 1], sigma2_disp)
    inverse = np.linalg.inv(cov)
    norm = abs(np.linalg.det(jacobian[0])) / (
        2 * np.pi * np.sqrt(np.linalg.det(cov)))
    expected = np.zeros_like(weight)
    for row in range(16):
        for k in range(72):
            if LATTICE.view(k, row) != 3:
                continue
            d = np.array([(k - 1) / 3 - 10.3, row - 7.6])
            if d @ inverse @ d >= 9.0:
                continue
            expected[row, k] = norm * np.exp(-0.5 * d @ inverse @ d)
    np.testing.assert_allclose(weight, expected, rtol=1e-12, atol=0)
    np.testing.assert_allclose(value, 1000 * expected, rtol=1e-12, atol=0)
    assert np.count_nonzero(weight) > 4


def test_empty_subpixels_take_zero_code():
    weight = np.array([[0.0, 2.0]])
    value = np.array([[0.0, 1001.0]])
    assert list(render.normalize_float(weight, value, 77)[0]) == [77, 500]


def test_compare_counts_misses():
    reference = np.zeros((4, 6), dtype=np.int64)
    rendered = reference.copy()
    rendered[1, 2] = 3
    rendered[3, 5] = -2
    result = render.compare_frames(rendered, reference)
    assert result.miss_count == 1
    assert result.misses == [(1, 2, 3, 0)]
    assert abs(result.share - 23 / 24) < 1e-12
    print(result.report())


def test_pixel_warp_jacobian_matches_differences():
    rng = np.random.default_rng(2)
    grid_w, grid_h = 5, 4
    ux = rng.normal(0, 3, grid_w * grid_h)
    uy = rng.normal(0, 1, grid_w * grid_h)
    x, y, jacobian = render.pixel_warp(ux, uy, grid_h, 8.0, 6.0, 32, 18,
                                       1.5, 2.0, 2.0)

    # a bilinear patch is linear along each axis, so a forward step that
    # stays inside the cell gives the Jacobian exactly
    checked = 0
    for py, px in ((1, 1), (7, 9), (13, 26), (2, 17)):
        ddx = np.array([x[py, px + 1] - x[py, px], y[py, px + 1] - y[py, px]])
        ddy = np.array([x[py + 1, px] - x[py, px], y[py + 1, px] - y[py, px]])
        fx = (px / 8.0) % 1
        fy = (py / 6.0) % 1
        if fx + 1 / 8 < 1 and fy + 1 / 6 < 1:
            np.testing.assert_allclose(jacobian[py, px, :, 0], ddx,
                                       atol=1e-9)
            np.testing.assert_allclose(jacobian[py, px, :, 1], ddy,
                                       atol=1e-9)
            checked += 1
    assert checked >= 2


def test_view_factor():
    assert render.view_factor(0.5, 0, 1.0) == 1.0
    assert render.view_factor(0.5, 1, 1.0) == 1.0
    assert render.view_factor(0.0, 0, 1.0) == 0.0
    assert render.view_factor(1.0, 1, 2.0) == 0.0
    assert render.view_factor(-0.5, 0, 1.0) == -1.0
