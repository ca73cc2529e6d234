"""Saliency and edge map checks"""

import numpy as np
import pytest

from amv_model import saliency

FULL = (288, 512)
SMALL = (144, 256)


def background(shape, seed=1, level=110.0, noise=2.0):
    rng = np.random.default_rng(seed)
    image = np.full(shape + (3,), level) + rng.normal(0.0, noise, shape + (3,))
    return np.clip(image, 0, 255)


def test_stripe_layout():
    assert saliency.stripe_layout(288) == (18, 3, 32)
    assert saliency.stripe_layout(144) == (9, 2, 16)
    with pytest.raises(ValueError):
        saliency.stripe_layout(100)
    rows = saliency.mirror_rows(np.arange(-3, 3), 288)
    assert rows.tolist() == [2, 1, 0, 0, 1, 2]
    assert saliency.mirror_rows([288, 290], 288).tolist() == [287, 285]


def test_phase_only_keeps_an_impulse_and_flattens_a_constant():
    first = np.zeros((32, 64), dtype=complex)
    second = np.zeros((32, 64), dtype=complex)
    second[5, 7] = 40.0 - 9.0j
    expected = np.zeros((32, 64))
    expected[5, 7] = 1.0
    assert np.allclose(saliency.phase_saliency(first, second), expected)
    constant = np.full((32, 64), 3.0 + 5.0j)
    values = saliency.phase_saliency(first, constant)
    assert np.allclose(values, 1.0 / (32 * 64) ** 2)


def test_four_runs_equal_the_2d_transform():
    rng = np.random.default_rng(2)
    first = rng.normal(size=(32, 64)) + 1j * rng.normal(size=(32, 64))
    second = rng.normal(size=(32, 64)) + 1j * rng.normal(size=(32, 64))
    f1 = np.fft.fft2(first)
    f2 = np.fft.fft2(second)
    norm = np.sqrt(np.abs(f1) ** 2 + np.abs(f2) ** 2)
    expected = (np.abs(np.fft.ifft2(f1 / norm)) ** 2
                + np.abs(np.fft.ifft2(f2 / norm)) ** 2)
    assert np.allclose(saliency.phase_saliency(first, second), expected)


def test_quaternion_channels_of_grey():
    grey = np.full((4, 4, 3), 90.0)
    first, second = saliency.quaternion_channels(grey)
    assert np.allclose(first, 0.0)
    assert np.allclose(second, 90.0j)
    red = np.zeros((1, 1, 3))
    red[..., 0] = 200.0
    first, second = saliency.quaternion_channels(red)
    assert np.isclose(first[0, 0], 300.0j)


@pytest.mark.parametrize("shape", [FULL, SMALL], ids=["512x288", "256x144"])
def test_odd_patch_is_salient(shape):
    print(f"coloured patch on a grey background at {shape[1]}x{shape[0]}")
    image = background(shape)
    top, left = shape[0] // 3, shape[1] // 2
    image[top:top + 12, left:left + 12] = (230.0, 40.0, 30.0)
    smap = saliency.saliency_map(image)
    assert smap.shape == shape
    assert smap.min() >= 0.0 and np.isclose(smap.max(), 1.0)
    peak = np.unravel_index(np.argmax(smap), shape)
    assert top - 8 <= peak[0] <= top + 20 and left - 8 <= peak[1] <= left + 20
    inside = smap[top - 4:top + 16, left - 4:left + 16].mean()
    assert inside > 3.0 * np.median(smap)


def test_saliency_follows_the_patch_across_a_stripe_seam():
    image = background(FULL, seed=3)
    image[12:24, 100:112] = (20.0, 200.0, 240.0)
    moved = background(FULL, seed=3)
    moved[12:24, 300:312] = (20.0, 200.0, 240.0)

    # Compare the centroids of the salient area around each patch
    def centroid(smap):
        mask = smap > 0.5
        rows, columns = np.nonzero(mask)
        return rows.mean(), columns.mean()

    first = centroid(saliency.saliency_map(image))
    second = centroid(saliency.saliency_map(moved))
    assert abs(second[1] - first[1] - 200.0) <= 2.0
    assert abs(second[0] - first[0]) <= 2.0
    assert 12 <= first[0] <= 24


def test_box_filter():
    impulse = np.zeros((40, 40))
    impulse[20, 20] = 81.0
    smooth = saliency.box_filter(impulse)
    assert np.allclose(smooth[16:25, 16:25], 1.0)
    assert np.isclose(smooth.sum(), 81.0)
    flat = np.full((20, 30), 7.0)
    assert np.allclose(saliency.box_filter(flat), 7.0)


def test_sobel_on_a_step():
    luma = np.zeros((20, 20))
    luma[:, 10:] = 100.0
    gx, gy = saliency.sobel(luma)
    assert np.allclose(gy, 0.0)
    assert np.allclose(gx[:, 9:11], 400.0)
    assert np.allclose(gx[:, :9], 0.0) and np.allclose(gx[:, 11:], 0.0)
    edges = saliency.edge_map(luma)
    assert np.allclose(edges[:, 9:11], 1.0) and np.allclose(edges[:, :9], 0)


@pytest.mark.parametrize("alpha, beta, bound", [
    (1.0, 0.5, 0.119), (15 / 16, 15 / 32, 0.0625)])
def test_magnitude_estimate_error(alpha, beta, bound):
    angles = np.linspace(0.0, 2 * np.pi, 3601)
    gx, gy = 1000 * np.cos(angles), 1000 * np.sin(angles)
    estimate = saliency.alpha_max_beta_min(gx, gy, alpha, beta)
    assert np.max(np.abs(estimate / 1000.0 - 1.0)) <= bound


def test_grid_sampling_reproduces_a_ramp():
    rows, columns = np.mgrid[0:144, 0:256]
    ramp = 0.001 * columns + 0.002 * rows
    samples = saliency.sample_grid(ramp, 32, 18, (10.0, 10.0), (1.25, 1.25))
    c, r = np.divmod(np.arange(32 * 18), 18)
    ax = np.clip((10.0 * c + 0.5) / 1.25 - 0.5, 0, 255)
    ay = np.clip((10.0 * r + 0.5) / 1.25 - 0.5, 0, 143)
    assert np.allclose(samples, 0.001 * ax + 0.002 * ay)


def test_grid_maps_and_words():
    print("grid maps of a textured frame")
    image = background(SMALL, seed=4, noise=20.0)
    image[40:60, 100:130] = (250.0, 250.0, 20.0)
    luma = image.mean(axis=2)
    salient, edges = saliency.grid_maps(image, luma, 32, 18, (10.0, 10.0),
                                        (1.25, 1.25))
    assert salient.shape == edges.shape == (32 * 18,)
    assert 0.0 <= salient.min() and salient.max() <= 1.0
    words = saliency.map_words(np.array([0.0, 0.5, 1.0, 1.2, -0.1]))
    assert words.tolist() == [0, 32768, 65535, 65535, 0]
