"""Fixed-point render path checks."""

import numpy as np
import pytest

from amv_model import render

CONTEXT = render.RenderContext(panel_w=64, panel_h=36,
                               lattice=render.Lattice(a=1, b=1, c=0, n=9),
                               sigma2_disp=351)


def float_weight(job, ctx, column, row):
    """Unit weight 2^10 |J| / sqrt(det Sigma) exp(-q/2) and q, in float."""
    jac = np.array([[job.j00, job.j01], [job.j10, job.j11]]) / 4096.0
    cov = render.covariance(jac[None], ctx.sigma2_disp / 256.0,
                            np.sqrt(623 / 4096))[0]
    d = np.array([(column - 1) / 3 - job.x / 64.0, row - job.y / 64.0])
    q = d @ np.linalg.inv(cov) @ d
    scale = abs(np.linalg.det(jac)) / np.sqrt(np.linalg.det(cov))
    return 1024.0 * scale * np.exp(-q / 2), q


def test_tables():
    assert render.RECIP_TABLE[0] == 65536 and render.RECIP_TABLE[64] == 32768
    assert render.RSQE_TABLE[64] == 46341 and render.RSQO_TABLE[0] == 46341
    assert render.RSQO_TABLE[64] == 32768
    assert len(render.EXP_TABLE) == 324
    for table in (render.RECIP_TABLE, render.RSQE_TABLE, render.RSQO_TABLE,
                  render.EXP_TABLE):
        assert all(a >= b for a, b in zip(table, table[1:]))


@pytest.mark.parametrize("value", [1, 2, 3, 100, 4095, 65536, 123456789,
                                   (1 << 40) + 12345])
def test_reciprocal_interpolation(value):
    e = render.msb(value)
    approx = render.interp(render.RECIP_TABLE, value) * 2.0 ** (-16 - e)
    assert abs(approx * value - 1.0) < 2e-4


def test_splat_record_round_trip():
    job = render.SplatJob(x=-1234, y=5678, j00=-4096, j01=17, j10=-3,
                          j11=32767, rgb=(1, 512, 1023), view=8, eor=True,
                          source=1)
    assert render.SplatJob.decode(job.encode()) == job
    assert job.encode() >> 140 == 0


def test_weights_follow_the_gaussian():
    rng = np.random.default_rng(11)
    jobs = render.random_jobs(rng, 300, CONTEXT, token_share=0.0)
    checked = 0
    for job in jobs:
        for lanes in render.ewa_passes(job, CONTEXT):
            for lane in lanes:
                if lane is None:
                    continue
                expected, q = float_weight(job, CONTEXT, lane.column,
                                           lane.row)
                assert q < 9.05
                assert abs(lane.weight - expected) <= 0.02 * expected + 3
                assert lane.value == lane.weight * job.rgb[lane.column % 3]
                assert CONTEXT.lattice.view(lane.column, lane.row) == job.view
                checked += 1
    print(f"{checked} contributions within 2% of the float weight")
    assert checked > 1000


def test_footprint_covers_the_float_ellipse():
    rng = np.random.default_rng(12)
    ctx = CONTEXT
    checked = 0
    for job in render.random_jobs(rng, 100, ctx, token_share=0.0):
        emitted = {(lane.column, lane.row)
                   for lanes in render.ewa_passes(job, ctx)
                   for lane in lanes if lane is not None}
        if job.view >= ctx.lattice.n:
            assert not emitted
            continue

        # every subpixel of the view well inside q < 9 and inside the clip
        # box is emitted
        centre_row = job.y / 64.0
        for row in range(int(centre_row) - 8, int(centre_row) + 9):
            for column in range(int(3 * job.x / 64) - 26,
                                int(3 * job.x / 64) + 27):
                if not (0 <= row < ctx.panel_h
                        and 0 <= column < 3 * ctx.panel_w):
                    continue
                if ctx.lattice.view(column, row) != job.view:
                    continue
                weight, q = float_weight(job, ctx, column, row)
                setup = render.ewa_setup(job, ctx)
                in_box = (abs(row - setup.lc) <= setup.ry
                          and abs(column - setup.kc) <= setup.rx)
                if q < 8.8 and in_box and weight > 2:
                    assert (column, row) in emitted
                    checked += 1
    assert checked > 500


def test_groups_and_tokens():
    rng = np.random.default_rng(13)
    for job in render.random_jobs(rng, 200, CONTEXT, token_share=0.1):
        groups = render.ewa_groups(job, CONTEXT)
        if job.eor:
            assert len(groups) == 1
            mask, lanes = groups[0]
            assert mask == 0 and lanes[0].eor
            assert lanes[0].row == (job.y >> 6) & 0xFFF
            continue
        for mask, lanes in groups:
            assert mask
            subpixels = [(lane.column, lane.row) for lane in lanes if lane]
            assert len(subpixels) == len(set(subpixels))
            assert all((mask >> i & 1) == (lane is not None)
                       for i, lane in enumerate(lanes))


def test_emitted_weight_equals_the_sums():
    rng = np.random.default_rng(14)
    jobs = render.random_jobs(rng, 400, CONTEXT)
    weight, value, emitted = render.render_fixed(jobs, CONTEXT)
    assert emitted == weight.sum() > 0
    groups = [group for job in jobs for group in render.ewa_groups(job, CONTEXT)]
    assert emitted == sum(lane.weight for _, lanes in groups
                          for lane in lanes if lane and not lane.eor)


def test_normalizer_codes():
    rng = np.random.default_rng(15)
    weight = rng.integers(1, 1 << 20, 2000)
    code = rng.integers(0, 1024, 2000)
    value = weight * code + rng.integers(0, weight)
    got = render.normalize_fixed(weight, value)
    assert np.all(np.abs(got - np.minimum(value / weight, 1023)) <= 1)
    assert render.normalize_fixed(np.array([0]), np.array([0]), 321)[0] == 321
    assert render.normalize_fixed(np.array([1]), np.array([5000]))[0] == 1023


def frame_case(seed, views=8):
    rng = np.random.default_rng(seed)
    view_w, view_h = 48, 27
    rows, columns = np.mgrid[0:view_h, 0:view_w]
    image = np.stack([512 + 400 * np.sin(columns / 5.0 + rows / 7.0),
                      512 + 300 * np.cos(columns / 3.0),
                      rng.integers(0, 1024, (view_h, view_w))],
                     axis=-1).astype(np.int64)
    grid_w, grid_h = 7, 4
    shift_x = rng.normal(0, 1.5, grid_w * grid_h)
    shift_y = rng.normal(0, 0.5, grid_w * grid_h)
    parts = []
    for view in range(views):
        source = 0 if view < views // 2 else 1
        factor = render.view_factor(view / (views - 1), source, 1.0)
        x, y, jacobian = render.pixel_warp(shift_x, shift_y, grid_h, 8.0,
                                           9.0, view_w, view_h, factor,
                                           2.0, 2.0)
        parts.append((x.ravel(), y.ravel(), jacobian.reshape(-1, 2, 2),
                      image.reshape(-1, 3), np.full(x.size, view)))
    splats = render.Splats(*(np.concatenate([part[i] for part in parts])
                             for i in range(5)))
    ctx = render.RenderContext(panel_w=96, panel_h=54,
                               lattice=render.Lattice(a=1, b=1, c=0,
                                                      n=views),
                               sigma2_disp=int(1.37 * 256))
    return render.jobs_from_splats(splats), ctx


@pytest.mark.parametrize("seed", [1, 2])
def test_frame_within_two_codes_of_float(seed):
    jobs, ctx = frame_case(seed)
    weight, value, _ = render.render_fixed(jobs, ctx)
    codes = render.normalize_fixed(weight, value)
    float_weight_sum, float_value_sum = render.render_float(
        render.splats_from_jobs(jobs), ctx.panel_w, ctx.panel_h, ctx.lattice,
        ctx.sigma2_disp / 256.0)
    reference = render.normalize_float(float_weight_sum, float_value_sum)
    result = render.compare_frames(codes, reference)
    print(result.report())
    assert result.share >= 0.99


def test_splat_vectors(build_dir):
    jobs, groups = render.gen_splat_vectors(4, 200, build_dir)
    splat_lines = (build_dir / "splats.hex").read_text().splitlines()
    assert splat_lines[0].startswith("//") and len(splat_lines) == 201
    assert render.SplatJob.decode(int(splat_lines[5], 16)) == jobs[4]
    group_lines = (build_dir / "groups.hex").read_text().splitlines()
    assert len(group_lines) == len(groups) + 1
    mask, lanes = groups[0]
    assert int(group_lines[1], 16) == render.group_word(mask, lanes)
    meta = (build_dir / "meta.txt").read_text().split()
    assert int(meta[4]) == 200 and int(meta[5]) == len(groups)
