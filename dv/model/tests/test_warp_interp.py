"""Warp interpolation checks"""

import numpy as np
import pytest

from amv_model import hexfile, regs, render, warp_interp as wi

CFG = wi.WarpConfig()

# Grid of 3-line cells, so that cell row 7 needs a second beat
TALL = wi.WarpConfig(grid_rows=12, recip_y=21845)

# Nine views spread over twice the baseline, k_v from -2 to 2
EXTRAPOLATED = wi.WarpConfig(
    baseline=8192,
    positions=[-2048 + 1024 * v for v in range(9)],
    sources=[int(v >= 5) for v in range(9)])


def signed_words(words):
    words = np.asarray(words, dtype=np.int64)
    return np.where(words >= 1 << 31, words - (1 << 32), words)


def frame(cfg, seed, amplitude=6.0):
    displacement = wi.smooth_warp(seed, cfg, amplitude=amplitude)
    words = wi.warp_words(displacement)
    left = wi.random_texture(seed + 1, cfg)
    right = wi.random_texture(seed + 2, cfg)
    return words, left, right


def fixed_against_float(cfg, seed, amplitude=6.0):
    words, left, right = frame(cfg, seed, amplitude)
    jobs = wi.interpolate(cfg, words, left, right)
    reference = wi.float_splats(cfg, signed_words(words) / 4096.0, left, right)
    fixed = wi.jobs_by_view(jobs)
    assert len(fixed) == len(reference)
    x = np.array([job.x for job in fixed]) / 64.0
    y = np.array([job.y for job in fixed]) / 64.0
    jac = np.array([[[job.j00, job.j01], [job.j10, job.j11]]
                    for job in fixed]) / 4096.0
    assert [job.view for job in fixed] == reference.view.tolist()
    rgb = np.array([job.rgb for job in fixed])
    assert (rgb == reference.rgb).all()
    return (np.abs(x - reference.x).max(), np.abs(y - reference.y).max(),
            np.abs(jac - reference.jacobian).max())


def test_view_factor():
    assert wi.view_factor(2048, 0, 4096) == 4096
    assert wi.view_factor(4096, 0, 4096) == 8192
    assert wi.view_factor(0, 1, 4096) == 8192
    assert wi.view_factor(2048, 1, 4096) == 4096
    assert wi.view_factor(-2048, 0, 8192) == -8192
    assert wi.view_factor(-2048, 1, 8192) == 24576
    assert wi.view_factor(32767, 0, 65535) == 32767
    assert wi.view_factor(-32768, 0, 65535) == -32768


def test_register_set_positions():
    cfg = wi.WarpConfig(margin=17, scratch=0x5_0000_0000, slot=2)
    words = cfg.register_set()
    assert len(words) == regs.AMV_SHADOW_WORDS
    assert words[regs.AMV_WORD_VIEW_CFG] == 9 | 4096 << 16
    assert words[regs.AMV_WORD_PANEL_STEP] == 8192 | 4096 << 16
    assert words[regs.AMV_WORD_OUT_DELAY] == 17 << 16
    assert words[regs.AMV_WORD_IN_SIZE] == 64 | 36 << 16
    for name, offset in wi.REG_OFFSETS.items():
        if name.startswith("VIEW_K"):
            assert offset == regs.AMV_REG_VIEW_K0 + 4 * int(name[6:])
        else:
            assert offset == getattr(regs, f"AMV_REG_{name}")
    back = wi.WarpConfig.from_registers(cfg.registers(), cfg.scratch, 2)
    assert back == cfg
    assert wi.WarpConfig.from_registers(
        EXTRAPOLATED.registers()) == EXTRAPOLATED


def test_hand_worked_pixel():
    print("pixel (3, 1) of a 2x2 grid, worked by hand")
    cfg = wi.WarpConfig(width=8, height=4, grid_cols=2, grid_rows=2,
                        recip_x=8192, recip_y=16384, views=1,
                        positions=[2048] + [0] * 8, sources=[0] * 9)
    words = np.zeros((4, 2, 2), dtype=np.int64)
    words[0] = [[4096, 0], [8192, -4096]]
    words &= 0xFFFF_FFFF
    texture = np.full((4, 8), 0x2345_6789)
    jobs = wi.interpolate(cfg, words, texture, texture)
    bands = wi.warp_bands(cfg, wi.warp_memory(cfg, words))
    terms = wi.pixel_terms(cfg, bands, 0, 3, 1)
    assert (terms.dx, terms.gxu, terms.gxv) == (7680, 8192, -57344)
    assert (terms.dy, terms.gyu, terms.gyv) == (0, 0, 0)

    # Position 7.875 and Jacobian ((2.125, -0.875), (0, 1)) in panel pixels
    job = jobs[0][9 + 3]
    assert (job.x, job.y) == (504, 64)
    assert (job.j00, job.j01, job.j10, job.j11) == (8704, -3584, 0, 4096)
    assert job.rgb == (0x234, 0x159, 0x389)
    assert (job.view, job.source, job.eor) == (0, 0, False)


def test_identity_warp():
    print("identity warp: no reads, positions u SX and diagonal Jacobian")
    cfg = wi.WarpConfig(step_x=6000, step_y=5000)
    left = wi.random_texture(1, cfg)
    right = wi.random_texture(2, cfg)
    jobs = wi.interpolate(cfg, None, left, right, valid=False)
    for unit in jobs:
        row = 0
        for index, job in enumerate(unit):
            if job.eor:
                row += 1
                continue
            assert (job.j00, job.j01, job.j10, job.j11) == (6000, 0, 0, 5000)
            assert job.y == (4096 * row * 5000 + (1 << 17)) >> 18
    row = [job for job in jobs[0] if not job.eor][:cfg.width]
    assert [job.x for job in row] == [
        (4096 * u * 6000 + (1 << 17)) >> 18 for u in range(cfg.width)]
    assert [job.rgb for job in row] == [
        (p >> 20 & 1023, p >> 10 & 1023, p & 1023) for p in left[0]]


def test_order_and_tokens():
    words, left, right = frame(CFG, 3)
    jobs = wi.interpolate(CFG, words, left, right)
    for unit in range(wi.UNITS):
        expected = []
        for y in range(CFG.height):
            for source in (0, 1):
                views = CFG.unit_views(unit, source)
                expected += [(source, v) for _ in range(CFG.width)
                             for v in views]
            expected.append("token")
        got = ["token" if job.eor else (job.source, job.view)
               for job in jobs[unit]]
        assert got == expected
        tokens = [job.y >> 6 for job in jobs[unit] if job.eor]
        assert tokens == [min((4096 * (y + 1)) >> 12, 4094)
                          for y in range(CFG.height - 1)] + [4095]


def test_units_without_views_get_tokens():
    cfg = wi.WarpConfig(views=1)
    words, left, right = frame(cfg, 4)
    jobs = wi.interpolate(cfg, words, left, right)
    assert len(jobs[0]) == cfg.height * (cfg.width + 1)
    for unit in (1, 2, 3):
        assert len(jobs[unit]) == cfg.height
        assert all(job.eor for job in jobs[unit])


def test_token_record():
    job = wi.token(CFG, CFG.height - 1)
    assert job.eor and job.y == 64 * 4095
    assert job.encode() == (1 << 138) | (64 * 4095) << 20
    big = wi.WarpConfig(height=1080, step_y=2 * 4096)
    assert wi.token_row(big, 1000) == 2002
    assert wi.token_row(big, 2100 // 2) == 2102
    tall = wi.WarpConfig(height=2200, step_y=2 * 4096)
    assert wi.token_row(tall, 2100) == 4094


@pytest.mark.parametrize("cfg", [CFG, TALL, EXTRAPOLATED],
                         ids=["nine_views", "tall_grid", "twice_baseline"])
def test_fixed_point_follows_float(cfg):
    print("fixed-point jobs against the float64 interpolation")
    dx, dy, dj = fixed_against_float(cfg, 5)
    print(f"largest errors: x {dx:.5f}, y {dy:.5f}, Jacobian {dj:.6f}")
    assert dx < 1.5 / 64 and dy < 1.5 / 64
    assert dj < 4.0 / 4096


def test_extrapolated_views_reach_twice_the_baseline():
    factors = [wi.view_factor(p, s, EXTRAPOLATED.baseline)
               for p, s in zip(EXTRAPOLATED.positions, EXTRAPOLATED.sources)]
    assert min(factors) == -8192 and max(factors) == 8192
    words, left, right = frame(EXTRAPOLATED, 6, amplitude=12.0)
    jobs = wi.interpolate(EXTRAPOLATED, words, left, right)
    flat = [job for unit in jobs for job in unit if not job.eor]
    assert len(flat) == 9 * EXTRAPOLATED.width * EXTRAPOLATED.height

    # Check that views at k = -2 and 2 move opposite ways from the source
    outer = {v: [j for j in flat if j.view == v] for v in (0, 4)}
    shift = [j.x - ((4096 * u * 8192 + (1 << 17)) >> 18)
             for v in (0, 4) for u, j in enumerate(outer[v][:64])]
    assert max(shift[:64]) < 0 < max(shift[64:])


def test_fetch_reads():
    reads = wi.fetch_reads(TALL)
    rows = wi.last_cell_row(TALL) + 1
    assert rows == 11
    assert len(reads) == 4 * TALL.grid_cols * (rows + 1)
    seconds = [r for r in reads if r[4] == 1]
    assert {r[1] for r in seconds} == {7}
    for address, row, problem, column, beat in reads:
        assert address == (0x270_0000 + 0x1_5000 * problem + 448 * column
                           + 32 * ((row >> 3) + beat))
        assert address % 32 == 0
    order = [(r[1], r[2], r[3], r[4]) for r in reads]
    assert order == sorted(order)
    slot = wi.WarpConfig(slot=2, scratch=0x3_0000_0000)
    assert wi.fetch_reads(slot)[0][0] == 0x3_0000_0000 + 0x270_0000 + 0xA_8000


def test_band_words_and_errors():
    words, _, _ = frame(TALL, 7)
    words[1][3][8] = 0x7FFF_FFFF
    words[2][0][5] = 0x8000_0000
    memory = wi.warp_memory(TALL, words)
    bands = wi.warp_bands(TALL, memory)
    for row in range(wi.last_cell_row(TALL) + 1):
        for problem in range(4):
            for column in range(TALL.grid_cols):
                for step in (0, 1):
                    expected = wi.clamp_word(int(words[problem][column][row
                                                                      + step]))
                    assert bands[row, problem, column, step] == expected
    assert bands[7, 1, 3, 1] == (1 << 23) - 1
    assert bands[5, 2, 0, 0] == -(1 << 23)

    # Fail the second beat of cell row 7, problem 0, column 2
    reads = wi.fetch_reads(TALL)
    index = next(i for i, r in enumerate(reads) if r[1:] == (7, 0, 2, 1))
    failed = wi.warp_bands(TALL, memory, errors=[index])
    assert failed[7, 0, 2, 1] == 0
    assert failed[8, 0, 2, 0] == bands[8, 0, 2, 0]
    assert (np.delete(failed.reshape(-1), np.ravel_multi_index(
        (7, 0, 2, 1), failed.shape)) == np.delete(bands.reshape(-1),
        np.ravel_multi_index((7, 0, 2, 1), bands.shape))).all()


def test_warp_held_beyond_the_grid():
    cfg = wi.WarpConfig(recip_x=16384, recip_y=16384)
    words, left, right = frame(cfg, 8)
    bands = wi.warp_bands(cfg, wi.warp_memory(cfg, words))
    last = wi.pixel_terms(cfg, bands, 0, 28, 20)
    for u in (29, 40, 63):
        terms = wi.pixel_terms(cfg, bands, 0, u, 20)
        # The position is held, and the Jacobian keeps the last cell's slope
        assert terms.dx == last.dx and terms.gxu == last.gxu
    assert wi.cell(63, 16384, 8) == (6, 65536)


def test_row_throttle():
    cfg = wi.WarpConfig(step_y=2 * 4096, margin=20)
    assert wi.row_allowed(cfg, 0, 0)
    assert not wi.row_allowed(cfg, 14, 0)
    assert wi.row_allowed(cfg, 13, 0)
    assert wi.row_allowed(cfg, 14, 1)


def test_vector_files(build_dir):
    print(f"writing vector files under {build_dir}")
    jobs = wi.write_warp_files(build_dir, 9, TALL, errors=[3, 50])
    for unit in range(4):
        _, words = hexfile.read_words(build_dir / f"unit{unit}.hex")
        assert [render.SplatJob.decode(w) for w in words] == jobs[unit]
    _, reads = hexfile.read_words(build_dir / "reads.hex")
    assert reads == [r[0] for r in wi.fetch_reads(TALL)]
    _, flags = hexfile.read_words(build_dir / "read_errors.hex")
    assert [i for i, f in enumerate(flags) if f] == [3, 50]
    _, texture = hexfile.read_words(build_dir / "texture.hex")
    assert len(texture) == 2 * TALL.width * TALL.height
