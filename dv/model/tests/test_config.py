"""Configuration check and the inline limits"""

import numpy as np
import pytest

from amv_model import config, inline, regs, render

# Largest SIGMA2_DISP by N and row step s, as doc/interface.rst gives it (Supported range of the
# inline build)
SPEC_LIMITS = {
    (1, 0): 38,
    (2, 0): 64, (2, 1): 64,
    (3, 0): 95, (3, 1): 133, (3, 2): 133,
    (4, 0): 177, (4, 1): 177, (4, 2): 177, (4, 3): 177,
    (5, 0): 177, (5, 1): 177, (5, 4): 177, (5, 2): 228, (5, 3): 228,
    (6, 0): 228, (6, 3): 228, (6, 1): 285, (6, 2): 285, (6, 4): 285, (6, 5): 285,
}
SPEC_LIMITS.update({(7, s): 348 for s in range(7)})
SPEC_LIMITS.update({(8, s): 348 for s in range(8)})
SPEC_LIMITS.update({(9, 0): 348})
SPEC_LIMITS.update({(9, s): 417 for s in range(1, 9)})

# Jacobian of half a panel pixel a source pixel, whose covariance lies below the floor of the
# smallest limit (C00 = 155, 16 x 38 = 608)
HALF = 2048


def base_words():
    """A set that every check accepts in both builds: 320x180 views, nine views, N = 9."""
    return {
        "IN_SIZE": 320 | 180 << 16,
        "IN_FORMAT": 1 << 2,
        "GRID_SIZE": 32 | 18 << 16,
        "LATTICE": 1 | 3 << 4 | 2 << 8 | 9 << 12,
        "PANEL_SIZE": 640 | 360 << 16,
        "PANEL_STEP": 0x2000 | 0x2000 << 16,
        "VIEW_CFG": 9 | 0x1000 << 16,
        "SIGMA2_DISP": 351,
        "OUT_DELAY": 12 | 20 << 16,
    }


def lattice_for(n, step):
    """Lattice with A = 1 whose row step is step."""
    return render.Lattice(1, (-step) % n, 0, n)


def floor_passes(lattice, sigma2_disp):
    """EWA passes of a splat at the floor for each first residue, from the render model."""
    ctx = render.RenderContext(64, 36, lattice, sigma2_disp)
    passes = {}
    for offset in range(3 * lattice.n):
        x = 20 * 64 + -(-64 * offset // 3)
        job = render.SplatJob(x=x, y=18 * 64, j00=HALF, j11=HALF, rgb=(512, 512, 512))
        setup = render.ewa_setup(job, ctx)
        assert setup.s00 == setup.s11 == 16 * sigma2_disp
        residue = (setup.kc - setup.rx) % lattice.n
        passes[residue] = max(passes.get(residue, 0), len(render.ewa_passes(job, ctx)))
    assert sorted(passes) == list(range(lattice.n))
    return passes


def test_limits_match_the_specification():
    assert sorted(SPEC_LIMITS) == [(n, s) for n in range(1, 10) for s in range(n)]
    for (n, step), limit in sorted(SPEC_LIMITS.items()):
        model = render.antialias_limit(n, step)
        print(f"N {n} s {step}: model {model}, specification {limit}")
        assert model == limit, (n, step)


def test_row_step_of_the_lattice():
    # A s + B is a multiple of N
    assert render.lattice_step(render.Lattice(1, 3, 2, 9)) == 6
    assert render.lattice_step(render.Lattice(2, 3, 7, 9)) == 3
    assert render.lattice_step(render.Lattice(1, 1, 0, 9)) == 8
    assert render.lattice_step(render.Lattice(0, 0, 0, 1)) == 0


@pytest.mark.parametrize("n", range(1, 10))
def test_limit_takes_one_pass_and_one_more_takes_two(n):
    for step in range(n):
        lattice = lattice_for(n, step)
        assert render.lattice_step(lattice) == step
        limit = render.antialias_limit(n, step)
        at_limit = floor_passes(lattice, limit)
        above = floor_passes(lattice, limit + 1)
        print(f"N {n} s {step}: passes at {limit} {sorted(at_limit.values())}, "
              f"at {limit + 1} {sorted(above.values())}")
        assert set(at_limit.values()) == {1}
        assert max(above.values()) == 2


def test_no_larger_value_packs():
    # Every SIGMA2_DISP above the limit fails somewhere, up to the box of 7 rows and 23 columns
    for n in range(1, 10):
        for step in range(n):
            limit = render.antialias_limit(n, step)
            for sigma2_disp in range(limit + 1, 1601, 7):
                assert max(render.floor_candidates(n, step, sigma2_disp)) > render.LANES


def test_accepted_set():
    assert config.config_error(base_words(), inline_build=True) == 0
    assert config.config_error(base_words(), inline_build=False) == 0


def test_each_code():
    cases = [
        ("IN_SIZE", 1921 | 180 << 16, regs.AMV_CFG_VIEW_SIZE),
        ("IN_SIZE", 320 | 31 << 16, regs.AMV_CFG_VIEW_SIZE),
        ("GRID_SIZE", 193 | 18 << 16, regs.AMV_CFG_GRID_SIZE),
        ("LATTICE", 3 | 9 << 12, regs.AMV_CFG_LATTICE),
        ("LATTICE", 1 | 10 << 12, regs.AMV_CFG_LATTICE),
        ("PANEL_SIZE", 3841 | 360 << 16, regs.AMV_CFG_PANEL_SIZE),
        ("VIEW_CFG", 0, regs.AMV_CFG_VIEW_COUNT),
        ("VIEW_CFG", 10, regs.AMV_CFG_VIEW_COUNT),
    ]
    for name, value, code in cases:
        words = dict(base_words(), **{name: value})
        assert config.config_error(words, inline_build=True) == code, name
        assert config.config_error(words, inline_build=False) == code, name

    # Top/bottom input and the delay are checked in the inline build only
    words = dict(base_words(), IN_FORMAT=1)
    assert config.config_error(words, True) == regs.AMV_CFG_PACKING
    assert config.config_error(words, False) == 0
    words = dict(base_words(), OUT_DELAY=17 | 20 << 16)
    assert config.config_error(words, True) == regs.AMV_CFG_DELAY
    assert config.config_error(words, False) == 0


def test_margin_code_in_both_builds():
    # At a step of 1 a delay of 25 lines takes a margin of 23 rows in the inline build too
    for build in (True, False):
        words = dict(base_words(), PANEL_STEP=0x2000 | 0x1000 << 16, OUT_DELAY=25 | 23 << 16)
        assert config.config_error(words, build) == 0
        words = dict(words, OUT_DELAY=25 | 24 << 16)
        assert config.config_error(words, build) == regs.AMV_CFG_DELAY
    assert inline.delay_error(12, 0x2000, inline.MARGIN_MAX) == 0
    assert inline.delay_error(12, 0x2000, inline.MARGIN_MAX + 1) == inline.CODE_DELAY


def test_bottom_rule_in_both_builds():
    # The last source row of 180 at a step of 2 lies at row 358, plus a margin of 20 rows
    for build in (True, False):
        words = dict(base_words(), PANEL_SIZE=640 | 331 << 16)
        assert config.config_error(words, build) == 0
        words = dict(base_words(), PANEL_SIZE=640 | 330 << 16)
        assert config.config_error(words, build) == regs.AMV_CFG_DELAY
    assert inline.bottom_error(23, 0x1000, 1080, 1055) == 0
    assert inline.bottom_error(23, 0x1000, 1080, 1054) == inline.CODE_DELAY
    for margin in (0, 16, 23):
        assert inline.bottom_error(margin, 0x2400, 1080, 2160) == inline.CODE_DELAY


def test_line_buffer_rule_in_the_inline_build_only():
    cases = [
        (0x1000, 32, 20, 0), (0x1000, 32, 21, regs.AMV_CFG_DELAY),
        (0x2000, 16, 22, 0),
        (0x0800, 63, 18, 0), (0x0800, 63, 19, regs.AMV_CFG_DELAY),
    ]
    for step_y, delay, margin, code in cases:
        words = dict(base_words(), PANEL_STEP=0x2000 | step_y << 16, OUT_DELAY=delay | margin << 16)
        assert config.config_error(words, True) == code, (step_y, delay, margin)
        assert config.config_error(words, False) == 0, (step_y, delay, margin)

    # At a step of 2 the line buffer takes every delay of the range at 23 rows, which the throttle
    # rule refuses
    for delay in range(10, 17):
        assert inline.delay_error(delay, 0x2000, inline.MARGIN_MAX) == 0

    # A delay of at most 5 lines leaves nothing to bridge at any margin
    for delay, step_y in ((5, 0x4000), (4, 0x5000), (3, 27307), (2, 0xA000)):
        for margin in range(inline.MARGIN_MAX + 1):
            assert inline.delay_error(delay, step_y, margin) == 0


def test_antialias_code_in_the_inline_build_only():
    words = base_words()
    limit = config.antialias_limit(words)
    assert limit == SPEC_LIMITS[(9, 6)]
    assert config.config_error(dict(words, SIGMA2_DISP=limit), True) == 0
    assert config.config_error(dict(words, SIGMA2_DISP=limit + 1), True) == regs.AMV_CFG_ANTIALIAS
    assert config.config_error(dict(words, SIGMA2_DISP=0xFFFF), True) == regs.AMV_CFG_ANTIALIAS
    assert config.config_error(dict(words, SIGMA2_DISP=0xFFFF), False) == 0

    # A lattice with B a multiple of 9 has the lower limit
    lattice = 1 | 0 << 4 | 9 << 12
    assert config.config_error(dict(words, LATTICE=lattice, SIGMA2_DISP=349), True) == regs.AMV_CFG_ANTIALIAS
    assert config.config_error(dict(words, LATTICE=lattice, SIGMA2_DISP=348), True) == 0


def test_lowest_code_first():
    high = dict(base_words(), SIGMA2_DISP=0xFFFF)
    assert config.failed_checks(dict(high, OUT_DELAY=12 | 24 << 16), True) == [5, 8]
    assert config.config_error(dict(high, OUT_DELAY=12 | 24 << 16), True) == regs.AMV_CFG_DELAY
    assert config.config_error(dict(high, VIEW_CFG=0), True) == regs.AMV_CFG_VIEW_COUNT
    assert config.config_error(dict(high, IN_FORMAT=1), True) == regs.AMV_CFG_PACKING

    # A lattice that fails its own check reports code 3 and no limit
    assert config.failed_checks(dict(high, LATTICE=3 | 9 << 12), True) == [regs.AMV_CFG_LATTICE]
    everything = dict(high, IN_SIZE=0, GRID_SIZE=0, LATTICE=0, IN_FORMAT=1, OUT_DELAY=63 << 16,
                      PANEL_SIZE=0xFFF | 0xFFF << 16, VIEW_CFG=0)
    assert config.failed_checks(everything, True) == [1, 2, 3, 4, 5, 6, 7]
    assert config.config_error(everything, True) == regs.AMV_CFG_VIEW_SIZE


def identity_render_share(step_x):
    """Share of subpixels within 2 codes of float64 EWA for an identity warp of 64x32 random views
    at a horizontal step into a panel as wide as the image, 2.0 down, N = 3 and SIGMA2_DISP 95."""
    from amv_model import warp_interp

    width = 64 * step_x // 4096
    cfg = warp_interp.WarpConfig(width=64, height=32, grid_cols=8, grid_rows=5, recip_x=7168,
                                 recip_y=8192, views=4, step_x=step_x, step_y=0x2000)
    rng = np.random.default_rng(step_x)
    codes = rng.integers(0, 1024, size=(2, 32, 64, 3), dtype=np.int64)
    left, right = (view[..., 0] << 20 | view[..., 1] << 10 | view[..., 2] for view in codes)
    jobs = warp_interp.interpolate(cfg, None, left, right, valid=False)
    lattice = render.Lattice(1, 1, 0, 3)
    ctx = render.RenderContext(width, 24, lattice, 95)
    weight, value, _ = render.render_fixed([job for unit in jobs for job in unit], ctx)
    fixed = render.normalize_fixed(weight, value)
    splats = warp_interp.float_splats(cfg, np.zeros((4, 8, 5)), left, right)
    float_weight, float_value = render.render_float(splats, width, 24, lattice, 95 / 256.0)
    reference = render.normalize_float(float_weight, float_value)
    return render.compare_frames(fixed, reference, 2)


def test_panel_step_limits():
    # The limits of doc/interface.rst (Panel step limits), each the largest step whose unwarped
    # splat the box holds, in both builds with code 9
    assert config.panel_step_x_limit() == 0x6B1F
    assert config.panel_step_y_limit() == 0x6690
    for build in (True, False):
        for step_x, step_y, code in ((0x6B1F, 0x2000, 0), (0x6B20, 0x2000, config.CODE_PANEL_STEP),
                                     (0xA000, 0x2000, config.CODE_PANEL_STEP),
                                     (0x2000, 0x6690, 0), (0x2000, 0x6691, config.CODE_PANEL_STEP)):
            delay = 12 if step_y == 0x2000 else 4
            words = dict(base_words(), PANEL_STEP=step_x | step_y << 16, PANEL_SIZE=3840 | 2160 << 16,
                         OUT_DELAY=delay)
            assert config.failed_checks(words, build) == ([code] if code else []), (build, step_x, step_y)


def test_horizontal_step_limit_meets_the_target():
    # The largest accepted step renders an identity warp to the target, and the steps of 10 and
    # 15 across, which the check refuses, miss it
    limit = config.panel_step_x_limit()
    shares = {}
    for step_x in (limit, 0xA000, 0xF000):
        result = identity_render_share(step_x)
        shares[step_x] = result.share
        print(f"step {step_x / 4096:.3f} across: {result.share * 100:.3f}% within 2 codes, "
              f"{result.miss_count} misses")
    assert shares[limit] >= 0.99
    assert shares[0xA000] < 0.99 and shares[0xF000] < 0.99
