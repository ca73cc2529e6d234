#!/usr/bin/env python3
"""Splat jobs and expected output groups of the EWA unit, from the render model."""

import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import render  # noqa: E402

LANES = render.LANES
PANEL_STEP = 2.0
BASELINE_SCALE = 2.0


def rounded(value):
    return int(np.floor(value + 0.5))


def extrapolated_job(rng, ctx):
    """A splat of a view at twice the baseline: J = S (I + 2 (W - I))."""
    warp = np.eye(2) + rng.normal(0.0, 0.25, (2, 2))
    jac = PANEL_STEP * (np.eye(2) + BASELINE_SCALE * (warp - np.eye(2)))
    jac = np.clip(jac, -7.99, 7.99)
    return render.SplatJob(
        x=int(rng.integers(-2 * 64, (ctx.panel_w + 2) * 64)),
        y=int(rng.integers(-2 * 64, (ctx.panel_h + 2) * 64)),
        j00=rounded(jac[0, 0] * 4096), j01=rounded(jac[0, 1] * 4096),
        j10=rounded(jac[1, 0] * 4096), j11=rounded(jac[1, 1] * 4096),
        rgb=tuple(int(c) for c in rng.integers(0, 1024, 3)),
        view=int(rng.integers(0, ctx.lattice.n)))


def wide_job(ctx, x, y, scale, view):
    """A splat whose footprint needs several passes of 24 lanes."""
    side = rounded(scale * 4096)
    return render.SplatJob(x=x * 64 + 17, y=y * 64 - 9, j00=side, j01=side // 5,
                           j10=-side // 7, j11=side, rgb=(1023, 512, 1),
                           view=view % ctx.lattice.n)


def token_job(row):
    return render.SplatJob(y=row << 6, eor=True)


def phase_jobs(rng, ctx, count):
    jobs = render.random_jobs(rng, count, ctx)
    for index in range(count // 4):
        jobs.insert(int(rng.integers(0, len(jobs))), extrapolated_job(rng, ctx))
    for scale in (3.0, 4.5, 7.5):
        jobs.insert(int(rng.integers(0, len(jobs))),
                    wide_job(ctx, ctx.panel_w // 2, ctx.panel_h // 2, scale,
                             int(rng.integers(0, 9))))
    jobs.append(token_job(render.TOKEN_END_ROW))
    return jobs


def write_phase(out, name, jobs, ctx):
    groups = []
    passes = 0
    for job in jobs:
        groups += render.ewa_groups(job, ctx)
        if not job.eor:
            passes = max(passes, len(render.ewa_passes(job, ctx)))
    emitted = sum(lane.weight for mask, lanes in groups
                  for lane in lanes if lane is not None and not lane.eor)
    lattice = ctx.lattice
    lattice_word = lattice.a | lattice.b << 4 | lattice.c << 8 | lattice.n << 12
    (out / f"{name}_jobs.hex").write_text("".join(f"{job.encode():035x}\n" for job in jobs))
    (out / f"{name}_groups.hex").write_text(
        "".join(f"{render.group_word(mask, lanes):0420x}\n" for mask, lanes in groups))
    (out / f"{name}_meta.txt").write_text(
        f"{ctx.panel_w} {ctx.panel_h} {lattice_word} {ctx.sigma2_disp} "
        f"{len(jobs)} {len(groups)} {emitted}\n")
    tokens = sum(1 for job in jobs if job.eor)
    print(f"ewa_unit: {name}: {len(jobs)} jobs ({tokens} tokens), {len(groups)} groups, "
          f"at most {passes} passes a job, emitted weight {emitted}")
    return passes


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(11)
    contexts = {
        "frame_a": render.RenderContext(panel_w=64, panel_h=36,
                                        lattice=render.Lattice(a=1, b=1, c=0, n=9),
                                        sigma2_disp=351),
        "frame_b": render.RenderContext(panel_w=40, panel_h=24,
                                        lattice=render.Lattice(a=2, b=3, c=4, n=5),
                                        sigma2_disp=0),
        "frame_c": render.RenderContext(panel_w=48, panel_h=30,
                                        lattice=render.Lattice(a=1, b=0, c=1, n=2),
                                        sigma2_disp=200),
    }
    counts = {"frame_a": 1500, "frame_b": 800, "frame_c": 900}
    most = 0
    for name, ctx in contexts.items():
        most = max(most, write_phase(out, name, phase_jobs(rng, ctx, counts[name]), ctx))
    if most <= 1:
        sys.exit("ewa_unit: no job needs more than one pass")


if __name__ == "__main__":
    main()
