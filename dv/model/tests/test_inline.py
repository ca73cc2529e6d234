"""Inline frame schedule and output pacing"""

from fractions import Fraction

import numpy as np

from amv_model import config, inline, render, warp_interp as wi
from amv_model import input as scaler

SIZE = (320, 180)
STEP = 0x2000


def frames(count, **changes):
    out = [inline.InputFrame(size=SIZE) for _ in range(count)]
    for index, fields in changes.items():
        for name, value in fields.items():
            setattr(out[int(index[1:])], name, value)
    return out


def test_geometry_lags_two_frames():
    plans = inline.schedule(frames(5))
    assert inline.warp_lag(plans) == [None, None, 2, 2, 2]
    assert [plan.solves for plan in plans] == [None, 0, 1, 2, 3]
    assert all(plan.rendered and not plan.truncated for plan in plans)


def test_solve_slots_avoid_newest_and_rendered():
    plans = inline.schedule(frames(6))

    # No warp yet: slot 0, then 1 beside newest 0, then 2 beside newest 1 and rendered 0 ...
    assert [plan.solve_slot for plan in plans] == [None, 0, 1, 0, 1, 0]
    assert [plan.warp_slot for plan in plans] == [None, None, 0, 1, 0, 1]
    for plan in plans[2:]:
        assert plan.solve_slot != plan.warp_slot


def test_truncated_frame_is_rendered_but_never_solved():
    plans = inline.schedule(frames(4, f1={"cut": 90}))
    assert plans[1].truncated and plans[1].rendered
    assert plans[2].solves is None
    assert plans[3].solves == 2

    # Frame 3 still renders with the warp of frame 0
    assert plans[3].warp_from == 0


def test_flagged_complete_frame_is_rendered_in_full_but_never_solved():
    plans = inline.schedule(frames(4, f1={"truncated": True}))
    assert plans[1].truncated and plans[1].rendered
    assert plans[2].solves is None
    assert [plan.warp_from for plan in plans] == [None, None, 0, 0]


def test_failed_solve_keeps_last_good_warp():
    plans = inline.schedule(frames(5, f1={"solve_fails": True}))
    assert [plan.warp_from for plan in plans] == [None, None, 0, 0, 2]


def test_size_change_gives_identity_warp():
    plans = inline.schedule(frames(5, f2={"size": (160, 90)}, f3={"size": (160, 90)},
                                   f4={"size": (160, 90)}))
    assert plans[2].warp_from is None
    assert plans[3].warp_from is None
    assert plans[4].warp_from == 2


def test_config_error_frame_takes_its_slot_only():
    plans = inline.schedule(frames(4, f1={"config_error": 5}))
    assert not plans[1].rendered
    assert plans[1].solves == 0
    assert plans[2].solves is None
    assert plans[3].warp_from == 0


def test_delay_range():
    assert inline.delay_error(10, STEP, 15) == 0
    assert inline.delay_error(16, STEP, 15) == 0
    assert inline.delay_error(9, STEP, 15) == inline.CODE_DELAY
    assert inline.delay_error(17, STEP, 15) == inline.CODE_DELAY
    assert inline.delay_error(12, STEP, 33) == inline.CODE_DELAY

    # At a step of 1.0 the same rows need 20 to 32 lines
    assert inline.delay_error(20, 0x1000, 15) == 0
    assert inline.delay_error(16, 0x1000, 15) == inline.CODE_DELAY


def test_grant_rule():
    # Rows 0 and 1 with D lines received, two more a line, every row once the frame is in
    assert inline.grant_line(0, 10, STEP, 180) == 10
    assert inline.grant_line(1, 10, STEP, 180) == 10
    assert inline.grant_line(2, 10, STEP, 180) == 11
    assert inline.grant_line(359, 10, STEP, 180) == 180
    for row in range(360):
        line = inline.grant_line(row, 12, STEP, 180)
        assert line >= 12 or line == 180
        if line < 180:
            assert row * 4096 < (line - 12 + 1) * STEP
            assert not row * 4096 < (line - 12) * STEP


def test_render_slack_of_the_supported_range():
    # A margin of 15 rows leaves one line of render lag at the smallest delay with a panel-rate
    # sink, and a sixteenth row leaves one line
    assert inline.render_slack(10, 15, STEP, 1080, 2160, paced=True) == 1.5
    assert inline.render_slack(10, 16, STEP, 1080, 2160, paced=True) == 1.0
    assert inline.render_slack(16, 15, STEP, 1080, 2160, paced=True) == 7.5

    # An always-ready sink is granted the last rows with the last input line
    assert inline.render_slack(10, 15, STEP, 1080, 2160) == 0

    # and the throttle holds nothing back at the largest delay up to a margin of 19 rows
    assert inline.throttle_slack(16, 19, STEP, 1080, 2160) == 0
    assert inline.throttle_slack(16, 20, STEP, 1080, 2160) < 0


def test_rules_progress_of_the_margin():
    # Up to a margin of 23 rows at two rows a line the token rule and the throttle let a frame
    # finish, and from 24 rows the units stop before the first row can retire
    assert inline.rules_progress(16, STEP, 1080, 2160) == (1080, 2160)
    assert inline.rules_progress(23, STEP, 1080, 2160) == (1080, 2160)
    assert inline.rules_progress(24, STEP, 1080, 2160) == (12, 0)
    assert inline.rules_progress(30, STEP, 1080, 2160) == (9, 0)
    assert inline.MARGIN_MAX == 23


def test_rules_progress_of_every_accepted_margin():
    # Every accepted margin finishes a frame at any vertical step, and the first refused one stops
    for view_h in (180, 1080):
        for step_y in (0x0800, 0x1000, 0x1800, 0x2000, 0x3000):
            panel_h = view_h * step_y // 4096
            stops = {}
            for margin in range(inline.MARGIN_MAX + 2):
                stops[margin] = inline.rules_progress(margin, step_y, view_h, panel_h)
            print(f"{view_h} lines at step {step_y / 4096}: margin 24 stops at {stops[24]}")
            for margin in range(inline.MARGIN_MAX + 1):
                assert stops[margin] == (view_h, panel_h), (view_h, step_y, margin)
            assert stops[inline.MARGIN_MAX + 1] != (view_h, panel_h)
            assert stops[inline.MARGIN_MAX + 1][1] < panel_h


# Vertical steps of the inline sweep in u4.12, from 0.5 to 2
SWEEP_STEPS = (0x0800, 2731, 0x0C00, 0x1000, 0x1400, 0x1800, 0x2000)


def words_of(delay, margin, step_y, view_w, view_h, panel_h):
    """Register set that passes every check other than those of the margin and the delay."""
    return {
        "IN_SIZE": view_w | view_h << 16,
        "IN_FORMAT": 1 << 2,
        "GRID_SIZE": 32 | 18 << 16,
        "LATTICE": 1 | 3 << 4 | 2 << 8 | 9 << 12,
        "PANEL_SIZE": 3840 | panel_h << 16,
        "PANEL_STEP": 0x2000 | step_y << 16,
        "VIEW_CFG": 9 | 0x1000 << 16,
        "SIGMA2_DISP": 351,
        "OUT_DELAY": delay | margin << 16,
    }


def inline_finishes(delay, margin, step_y, view_w, view_h, panel_h):
    progress = inline.inline_progress(delay, margin, step_y, view_w, view_h, panel_h)
    return progress == (view_h, view_h, panel_h)


def test_inline_progress_of_every_accepted_configuration():
    # Every set that the check accepts finishes, and at 1920-pixel views every set that only the
    # line buffer rule refuses stops before its first retire
    for step_y in SWEEP_STEPS:
        panel_h = min(step_y * 1080 // 4096, 2160)
        delays = [delay for delay in range(64)
                  if inline.DELAY_ROWS_MIN * 4096 <= delay * step_y <= inline.DELAY_ROWS_MAX * 4096]
        accepted = 0
        for view_w in (1920, 960):
            for delay in delays:
                for margin in range(inline.MARGIN_MAX + 1):
                    words = words_of(delay, margin, step_y, view_w, 1080, panel_h)
                    progress = inline.inline_progress(delay, margin, step_y, view_w, 1080, panel_h)
                    if config.config_error(words, inline_build=True) == 0:
                        accepted += 1
                        assert progress == (1080, 1080, panel_h), (step_y, view_w, delay, margin)
                    elif view_w == 1920 and inline.delay_error(delay, step_y, margin):
                        assert progress[2] == 0, (step_y, view_w, delay, margin)
        print(f"step {step_y / 4096:.3f}: delays {delays[0]} to {delays[-1]}, "
              f"{accepted} accepted sets finish")


def test_line_buffer_stops_the_refused_sets():
    for step_y, delay, margin in ((0x1000, 32, 21), (0x0800, 63, 19)):
        panel_h = min(step_y * 1080 // 4096, 2160)
        words = words_of(delay, margin, step_y, 1920, 1080, panel_h)
        assert config.config_error(words, inline_build=True) == inline.CODE_DELAY
        progress = inline.inline_progress(delay, margin, step_y, 1920, 1080, panel_h)
        print(f"step {step_y / 4096}, delay {delay}, margin {margin}: stops at {progress}")
        assert progress[1] < 1080 and progress[2] == 0

        # One row less of margin finishes
        assert inline_finishes(delay, margin - 1, step_y, 1920, 1080, panel_h)


def test_bottom_rule_of_the_m2m_build():
    # At a step of 1 the last source row 1079 plus a margin of 23 rows needs a panel of 1055 rows
    for panel_h, finishes in ((1054, False), (1055, True)):
        words = words_of(12, 23, 0x1000, 1920, 1080, panel_h)
        assert (config.config_error(words, inline_build=False) == 0) == finishes
        assert (inline.rules_progress(23, 0x1000, 1080, panel_h) == (1080, panel_h)) == finishes

    # At a step of 2.25 the last source row lies at row 2427, below every panel
    for margin in (0, 16, 23):
        words = words_of(12, margin, 0x2400, 1920, 1080, 2160)
        assert config.config_error(words, inline_build=False) == inline.CODE_DELAY
        progress = inline.rules_progress(margin, 0x2400, 1080, 2160)
        print(f"step 2.25, margin {margin}: stops at {progress}")
        assert progress[0] < 1080

    # At every margin the panel height of the edge finishes and one row less stops
    for margin in range(inline.MARGIN_MAX + 1):
        edge = 1079 + margin - 47
        assert inline.rules_progress(margin, 0x1000, 1080, edge) == (1080, edge)
        assert inline.rules_progress(margin, 0x1000, 1080, edge - 1)[0] < 1080


def test_truncated_rows():
    rows = inline.truncated_rows(90, 10, 8, STEP, 180, 360)

    # Granted: rows below 2 (90 - 9); retired: rows 8 below the nominal row 180
    assert rows == min(2 * (90 - 9), 180 - 8)
    assert inline.truncated_rows(5, 10, 8, STEP, 180, 360) == 0


def test_row_reach_of_identity_warp():
    cfg = wi.WarpConfig(width=32, height=12, grid_cols=4, grid_rows=3, recip_x=6553 * 1,
                        recip_y=11915, step_x=STEP, step_y=STEP)
    texture = wi.random_texture(3, cfg)
    jobs = wi.interpolate(cfg, None, texture, texture, valid=False)
    reach = inline.row_reach(jobs, STEP, 351, 24)

    # Splats sit on their nominal row, so the reach is the footprint's row count
    first, last = inline.job_rows([job for job in jobs[0] if not job.eor], 351)
    assert reach.above == reach.below == int((last - first).max()) // 2
    assert 1 <= reach.above <= inline.ROW_REACH

    # and every contribution lies inside it
    ctx = render.RenderContext(16, 24, render.Lattice(1, 3, 2, 9), 351)
    line = 0
    for job in jobs[0]:
        if job.eor:
            line += 1
            continue
        for lanes in render.ewa_passes(job, ctx):
            for lane in lanes:
                if lane is not None:
                    nominal = inline.nominal_row(STEP, line)
                    assert nominal - reach.above <= lane.row <= nominal + reach.below


def test_weight_sums():
    sums = inline.full_frame_sums(1234)
    assert sums.balanced() and sums.retired == 1234
    assert not inline.WeightSums(emitted=10, retired=4, discarded=5).balanced()
    assert np.isclose(inline.WeightSums(10, 4, 1, 0, 5).balanced(), True)


def test_row_reach_bounds_every_contribution_of_a_warp():
    cfg = wi.WarpConfig(width=32, height=12, grid_cols=4, grid_rows=3, recip_x=6553,
                        recip_y=11915, step_x=STEP, step_y=STEP)
    displacement = wi.smooth_warp(5, cfg, amplitude=3.0, keystone=2.0)
    texture = wi.random_texture(4, cfg)
    jobs = wi.interpolate(cfg, wi.warp_words(displacement), texture, texture)
    reach = inline.row_reach(jobs, STEP, 351, 24)

    # The keystone moves rows, so the reach exceeds the footprint on one side at least
    identity = inline.row_reach(wi.interpolate(cfg, None, texture, texture, valid=False),
                                STEP, 351, 24)
    assert reach.margin() > identity.margin()

    ctx = render.RenderContext(16, 24, render.Lattice(1, 3, 2, 9), 351)
    for unit in jobs:
        line = 0
        for job in unit:
            if job.eor:
                line += 1
                continue
            nominal = inline.nominal_row(STEP, line)
            for lanes in render.ewa_passes(job, ctx):
                for lane in lanes:
                    if lane is not None:
                        assert nominal - reach.above <= lane.row <= nominal + reach.below


def test_thumbnail_rows_of_a_frame_ended_early():
    cfg = scaler.InputConfig(recip_x=6349, recip_y=6190)

    # Vertex row 8 lies on analysis line 67, made of view rows 83 and 84; row 9 needs row 96
    assert inline.thumb_rows_arrived(cfg, 90) == list(range(9))
    assert inline.thumb_rows_arrived(cfg, 85) == list(range(9))
    assert inline.thumb_rows_arrived(cfg, 84) == list(range(8))
    assert inline.thumb_rows_arrived(cfg, 0) == []
    assert inline.thumb_rows_arrived(cfg, 180) == list(range(18))


def test_thumbnail_keeps_arrived_rows():
    stored = [1] * 12
    thumbs = [2] * 12
    assert inline.keep_arrived(stored, thumbs, [0, 1], 4) == [2] * 8 + [1] * 4
    assert inline.keep_arrived(None, thumbs, [0], 4) is None
    assert inline.keep_arrived([1] * 8, thumbs, [0], 4) is None


def test_granted_waits_of_the_delay_and_margin():
    # The sets that the check refuses only for a granted row's wait, at a step of 2 and 256x32
    # views, make rows wait at full rate, and the largest margin accepted at 10 lines does not
    for delay, margin, waits in ((10, 23, True), (11, 19, True), (10, 16, False)):
        words = dict(words_of(delay, margin, STEP, 256, 32, 38), PANEL_SIZE=256 | 38 << 16)
        rows = inline.granted_waits(delay, margin, STEP, 32, 38)
        print(f"delay {delay}, margin {margin}: {len(rows)} rows wait, first {sorted(rows.items())[:2]}")
        assert bool(rows) == waits
        assert (config.config_error(words, inline_build=True) == inline.CODE_DELAY) == waits


def test_no_accepted_set_makes_a_granted_row_wait():
    # Every set that the check accepts makes no granted row wait for a render at full rate into a
    # panel-rate sink. At the margin one above the largest accepted one, where only the token or
    # the throttle rule refuses the set, a row waits: at once behind the token rule, and behind
    # the throttle rule once the render takes a little more than a line period, because there
    # the held row's render ends in the line period in which the first row that needs it is
    # granted.
    longer = Fraction(65, 64)
    edges = {"token": 0, "throttle": 0}
    for step_y in SWEEP_STEPS + (0x3000,):
        view_h = 1080
        panel_h = min(step_y * view_h // 4096, 2160)
        delays = [delay for delay in range(64)
                  if inline.DELAY_ROWS_MIN * 4096 <= delay * step_y <= inline.DELAY_ROWS_MAX * 4096]
        for delay in delays:
            accepted = []
            for margin in range(inline.MARGIN_MAX + 1):
                words = words_of(delay, margin, step_y, 1920, view_h, panel_h)
                if config.config_error(words, inline_build=True) == 0:
                    accepted.append(margin)
                    rows = inline.granted_waits(delay, margin, step_y, view_h, panel_h)
                    assert not rows, (step_y, delay, margin, sorted(rows.items())[:4])
            if not accepted or max(accepted) == inline.MARGIN_MAX:
                continue
            edge = max(accepted) + 1
            words = words_of(delay, edge, step_y, 1920, view_h, panel_h)
            if config.failed_checks(words, inline_build=True) != [inline.CODE_DELAY]:
                continue
            if inline.delay_error(delay, step_y, edge) or inline.bottom_error(edge, step_y, view_h, panel_h):
                continue
            if config.token_error(delay, edge, step_y):
                edges["token"] += 1
                assert inline.granted_waits(delay, edge, step_y, view_h, panel_h), (step_y, delay, edge)
            else:
                assert config.throttle_error(delay, edge, step_y)
                edges["throttle"] += 1
                assert inline.granted_waits(delay, edge, step_y, view_h, panel_h, render_lines=longer), \
                    (step_y, delay, edge)
        print(f"step {step_y / 4096:.3f}: delays {delays[0]} to {delays[-1]} checked")
    print(f"refused edges that wait: {edges}")
    assert edges["token"] > 0 and edges["throttle"] > 0
