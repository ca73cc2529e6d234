#!/usr/bin/env python3
"""Full-size contribution stream of the three-view render unit, from the render model."""

import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import render  # noqa: E402

PANEL_W = 3840
PANEL_H = 2160
VIEW_W = 1920
SIGMA2_DISP = 351
LATTICE = render.Lattice(a=1, b=3, c=2, n=9)
FIRST_ROW = 500
ROW_PAIRS = 2
LEFT_VIEWS = (0, 4)
RIGHT_VIEWS = (8,)


def rounded(value):
    return int(np.floor(value + 0.5))


def splat(rng, u, row, view, source):
    """One splat at twice the source scale, shifted by the view's disparity."""
    disparity = 1.5 * (view - 4) / 4 + 0.4 * np.sin(u / 97.0)
    x = 2.0 * u + 0.5 + disparity
    y = 2.0 * row + 0.5 + 0.3 * np.sin(u / 331.0)
    warp = np.eye(2) + rng.normal(0.0, 0.03, (2, 2))
    jac = 2.0 * warp
    return render.SplatJob(x=rounded(x * 64), y=rounded(y * 64),
                           j00=rounded(jac[0, 0] * 4096), j01=rounded(jac[0, 1] * 4096),
                           j10=rounded(jac[1, 0] * 4096), j11=rounded(jac[1, 1] * 4096),
                           rgb=tuple(int(c) for c in rng.integers(0, 1024, 3)),
                           view=view, source=source)


def unit_jobs(rng):
    """Jobs of render unit 0 in the order of the warp interpolation."""
    jobs = []
    for row in range(FIRST_ROW, FIRST_ROW + ROW_PAIRS):
        for views, source in ((LEFT_VIEWS, 0), (RIGHT_VIEWS, 1)):
            for u in range(VIEW_W):
                for view in views:
                    jobs.append(splat(rng, u, row, view, source))
        last = row == FIRST_ROW + ROW_PAIRS - 1
        token_row = render.TOKEN_END_ROW if last else 2 * (row + 1)
        jobs.append(render.SplatJob(y=token_row << 6, eor=True))
    return jobs


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(5)
    ctx = render.RenderContext(panel_w=PANEL_W, panel_h=PANEL_H, lattice=LATTICE,
                               sigma2_disp=SIGMA2_DISP)
    jobs = unit_jobs(rng)
    groups = []
    for job in jobs:
        groups += render.ewa_groups(job, ctx)
    splats = sum(1 for job in jobs if not job.eor)
    contributions = sum(bin(mask).count("1") for mask, lanes in groups)
    (out / "full_groups.hex").write_text(
        "".join(f"{render.group_word(mask, lanes):0420x}\n" for mask, lanes in groups))
    (out / "full_meta.txt").write_text(f"{len(groups)} {splats} {contributions}\n")
    print(f"l1_cache: full-size stream, {splats} splats of views {LEFT_VIEWS + RIGHT_VIEWS} "
          f"in {ROW_PAIRS} row pairs, {len(groups)} groups, "
          f"{contributions / splats:.1f} contributions a splat")


if __name__ == "__main__":
    main()
