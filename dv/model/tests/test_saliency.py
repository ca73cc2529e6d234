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
    smap = saliency.saliency_map(image, normalized=True)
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

    first = centroid(saliency.saliency_map(image, normalized=True))
    second = centroid(saliency.saliency_map(moved, normalized=True))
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
    edges = saliency.edge_map(luma, normalized=True)
    assert np.allclose(saliency.edge_map(luma)[:, 9:11], 400.0 / 1024)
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
    assert 0.0 <= salient.min() and 0.0 <= edges.min()
    words = saliency.map_words(np.array([0.0, 0.5, 1.0, 1.2, -0.1]))
    assert words.tolist() == [0, 32768, 65535, 65535, 0]


# Bit-accurate path

def full_config():
    return saliency.SaliencyConfig(small=False, step_x=15360, step_y=15360,
                                   grid_cols=192, grid_rows=108)


def test_tables():
    assert saliency.TWIDDLE_COS[0] == 65536 and saliency.TWIDDLE_SIN[0] == 0
    assert saliency.TWIDDLE_COS[128] == 0 and saliency.TWIDDLE_SIN[128] == 65536
    assert saliency.TWIDDLE_COS[64] == saliency.TWIDDLE_SIN[64] == 46341
    table = saliency.SEED_TABLE[64:]
    assert table[0] == 65281 and table[-1] == 32800
    assert np.all(np.diff(table) < 0)
    for index, value in enumerate(table.tolist(), start=64):
        assert abs(value - 524288 / np.sqrt(index + 0.5)) <= 0.5


@pytest.mark.parametrize("length", [512, 256, 32, 16])
def test_fft_core_against_numpy(length):
    print(f"{length}-point transforms against NumPy")
    rng = np.random.default_rng(length)
    real = rng.integers(-3000, 3000, (4, length))
    imag = rng.integers(-3000, 3000, (4, length))
    out_r, out_i = saliency.fft_run(real, imag)
    reference = np.fft.fft(real + 1j * imag)
    assert np.max(np.abs(out_r + 1j * out_i - reference)) < 0.02 * 3000 * 3

    big_r, big_i = real << 8, imag << 8
    out_r, out_i = saliency.fft_run(big_r, big_i, inverse=True, halve=True)
    reference = np.fft.ifft(big_r + 1j * big_i)
    assert np.max(np.abs(out_r + 1j * out_i - reference)) <= 4


def test_fft_core_output_order_and_exact_cases():
    impulse_r = np.zeros(32, dtype=np.int64)
    impulse_r[0] = 1000
    out_r, out_i = saliency.fft_core(impulse_r, np.zeros(32, dtype=np.int64))
    assert out_r.tolist() == [1000] * 32 and not out_i.any()

    # A tone at bin 3 lands at position rev5(3) = 24 of the output
    n = np.arange(32)
    tone = np.exp(2j * np.pi * 3 * n / 32) * 4096
    out_r, out_i = saliency.fft_core(np.rint(tone.real), np.rint(tone.imag),
                                     halve=True)
    assert abs(out_r[24] - 4096) <= 3 and abs(out_i[24]) <= 3
    others = np.delete(np.abs(out_r) + np.abs(out_i), 24)
    assert others.max() <= 6

    with pytest.raises(OverflowError):
        saliency.fft_core(np.full(512, 1 << 20), np.zeros(512))


def test_phase_normalize():
    parts = saliency.phase_stimulus(3, 20000)
    out = saliency.phase_normalize(*parts)
    energy = sum(part.astype(float) ** 2 for part in parts)
    magnitude = np.sqrt(sum(part.astype(float) ** 2 for part in out))
    live = energy > 0
    assert not any(part[~live].any() for part in out)
    assert np.max(np.abs(magnitude[live] / 2 ** 20 - 1)) < 2e-4
    for part, result in zip(parts, out):
        assert np.all(np.sign(result[live]) * np.sign(part[live]) >= 0)
        assert np.max(np.abs(result)) < 1 << 21


def test_box_and_sobel_match_the_float_model():
    rng = np.random.default_rng(4)
    values = rng.integers(0, 1 << 20, (40, 60))
    assert np.array_equal(saliency.box_fixed(values),
                          np.rint(81 * saliency.box_filter(values)))
    luma = rng.integers(0, 256, (40, 60))
    estimate = saliency.edge_map(luma, (15 / 16, 15 / 32)) * 4096
    edge = saliency.sobel_fixed(luma)
    assert np.all((estimate - edge >= 0) & (estimate - edge < 1))
    assert saliency.sobel_fixed(np.tile([0, 255], (5, 5))).max() <= 5737


@pytest.mark.parametrize("make", [saliency.SaliencyConfig, full_config],
                         ids=["256x144", "512x288"])
def test_stripes_follow_the_float_transform(make):
    cfg = make()
    print(f"stripe saliency at {cfg.size[0]}x{cfg.size[1]}")
    image = saliency.test_image(6, cfg)
    fixed = saliency.saliency_fixed(image, cfg)
    raw = saliency.saliency_raw(image.astype(float))
    scaled = raw * saliency.saliency_scale(*raw.shape)
    live = scaled < saliency.SALIENCY_MAX
    error = np.abs(fixed - scaled)[live]
    assert np.max(error) <= 2 + 0.01 * np.max(scaled[live])
    assert np.median(error / np.maximum(scaled[live], 1)) < 0.005


@pytest.mark.parametrize("make", [saliency.SaliencyConfig, full_config],
                         ids=["256x144", "512x288"])
def test_grid_samples_follow_the_float_model(make):
    cfg = make()
    image = saliency.test_image(7, cfg)
    luma = (77 * image[..., 0] + 150 * image[..., 1] + 29 * image[..., 2]
            + 128) >> 8
    result = saliency.view_fixed(image, luma, cfg)
    steps = (cfg.step_x / 4096, cfg.step_y / 4096)
    grid = (cfg.grid_step_x / 256, cfg.grid_step_y / 256)
    salient, edges = saliency.grid_maps(image.astype(float), luma, cfg.grid_cols,
                                        cfg.grid_rows, grid, steps,
                                        (15 / 16, 15 / 32))
    got = result.map_saliency.reshape(-1)
    want = saliency.map_words(salient)
    print(f"saliency samples: largest difference {np.max(np.abs(got - want))}")
    assert np.all(np.abs(got - want) <= 64 + 0.02 * want)
    got = result.map_edge.reshape(-1)
    want = saliency.map_words(edges)
    assert np.mean(np.abs(got - want)) < 64


def test_grid_positions():
    x0, fx = saliency.grid_positions(32, 2560, 5120, 256)
    assert (x0[0], fx[0]) == (0, 0)
    ideal = np.maximum(np.arange(32) * 8 - 0.1, 0)
    assert np.all(np.abs(x0 + fx / 256 - ideal) < 0.01)
    y0, fy = saliency.grid_positions(4, 256 * 200, 4096, 144)
    assert y0.tolist() == [0, 142, 142, 142] and fy[1:].tolist() == [256] * 3


def test_map_writes_order():
    cfg = saliency.SaliencyConfig(grid_cols=5, grid_rows=3)
    image = saliency.test_image(8, cfg)
    result = saliency.view_fixed(image, image[..., 1], cfg)
    writes = result.writes()
    assert [vertex for vertex, _ in writes] == [0, 3, 6, 9, 12, 1, 4, 7, 10,
                                                13, 2, 5, 8, 11, 14]
    words = result.words()
    assert all(words[vertex] == word for vertex, word in writes)


def test_saliency_writers(build_dir):
    from amv_model import hexfile
    saliency.write_saliency_files(build_dir, 2)
    _, apix = hexfile.read_words(build_dir / "apix.hex")
    _, writes = hexfile.read_words(build_dir / "writes_right.hex")
    assert len(apix) == 2 * 256 * 144 and len(writes) == 32 * 18
    views = saliency.apix_views(apix, saliency.SaliencyConfig())
    assert views[1][0].shape == (144, 256, 3)
    saliency.write_fft_files(build_dir, 1)
    _, expected = hexfile.read_words(build_dir / "fft_expected.hex")
    assert len(expected) == sum(length * count for length, _, _, count
                                in saliency.FFT_CASES)
    saliency.write_phase_files(build_dir, 1, 256)
    _, out = hexfile.read_words(build_dir / "phase_out.hex")
    assert len(out) == 256
