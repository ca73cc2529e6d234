#!/usr/bin/env python3
"""Stimulus and expected frames for the inline render stage test."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "render_stage"))

from amv_model import render, warp_interp  # noqa: E402
import gen as m2m  # noqa: E402

SEED = 23
WORD_OUT_DELAY = 29
WORD_PANEL_STEP = 26
STEP_Y = 2 << 12
MARGIN = 16

# Input line period in core cycles and panel line period in panel cycles at 320x180 views. The
# coverage form scales both with the view width and then shortens them by COVER_PACE, because
# the small views leave most of a scaled line idle.
LINE_CYCLES = 8889
PANEL_LINE_CYCLES = 4400
LINE_VIEW_W = 320
LINE_VIEW_H = 180
COVER_PACE = 3
PACE = 1

# Frames whose image reaches below the panel, on small views at the coverage pace in both forms:
# the image spans 80 panel rows and the panel shows 48
BELOW_PANEL_H = 48


def line_cycles():
    return round(LINE_CYCLES * m2m.VIEW_W / LINE_VIEW_W / PACE)


def panel_line_cycles():
    return round(PANEL_LINE_CYCLES * m2m.VIEW_W / LINE_VIEW_W / PACE)


def same_lines(cycles):
    """Cycles into the frame at the same number of input lines as at the full line period."""
    return round(cycles * line_cycles() / LINE_CYCLES)


def write_case(out, index, case, rng):
    cfg = case["cfg"]
    valid = case["valid"]
    panel_h = case.get("panel_h", m2m.PANEL_H)
    displacement = m2m.random_warp(rng, *case["spread"])
    words = warp_interp.warp_words(displacement)
    left, right, packed = m2m.view_pair(case["source"])

    # Bit-accurate path of the whole frame
    jobs = warp_interp.interpolate(cfg, words if valid else None, left, right, valid=valid)
    ctx = render.RenderContext(m2m.PANEL_W, panel_h, m2m.LATTICE, m2m.SIGMA2_DISP,
                               m2m.ZERO_CODE)
    flat = [job for unit in jobs for job in unit]
    weight, value, emitted = render.render_fixed(flat, ctx)
    codes = render.normalize_fixed(weight, value, m2m.ZERO_CODE)

    regs = m2m.register_set(cfg, m2m.PANEL_W, panel_h)
    regs[WORD_OUT_DELAY] = (regs[WORD_OUT_DELAY] & ~0x3F) | case["delay"]
    if (regs[WORD_PANEL_STEP] >> 16) != STEP_Y:
        raise SystemExit("gen: the inline cases need a vertical step of 2")

    prefix = out / f"case{index}"
    context = [cfg.slot, int(valid), m2m.SCRATCH >> 32, m2m.SCRATCH & 0xFFFF_FFFF,
               emitted >> 32, emitted & 0xFFFF_FFFF, case["delay"], case["abort_line"],
               case["abort_pixel"], case["reset_after"], m2m.PANEL_W, panel_h, m2m.VIEW_W,
               m2m.VIEW_H, line_cycles(), panel_line_cycles()]
    m2m.write_hex(Path(f"{prefix}_ctx.hex"), context,
                  "warp slot, valid, scratch hi lo, emitted weight hi lo, delay lines, "
                  "early end line and latest pixel (0 for a full frame), reset after cycles, "
                  "panel width, height, view width, height, line cycles, panel line cycles")
    m2m.write_hex(Path(f"{prefix}_set.hex"), regs, "shadow word 0 to 30")
    m2m.write_hex(Path(f"{prefix}_input.hex"), packed.ravel(), "side-by-side frame, row by row")
    for problem in range(4):
        column_words = np.zeros((m2m.GRID_W, warp_interp.ROW_WORDS), dtype=np.int64)
        column_words[:, :m2m.GRID_H] = words[problem]
        m2m.write_hex(Path(f"{prefix}_warp{problem}.hex"), column_words.ravel(),
                      f"problem {problem}, 112 words a column")
    m2m.write_hex(Path(f"{prefix}_expected.hex"), m2m.pixel_words(codes, m2m.PANEL_W, panel_h),
                  "bit-accurate panel frame")
    print(f"gen: case {index} {case['name']}: {case['source']}, {m2m.PANEL_W}x{panel_h} panel, warp "
          f"{'valid' if valid else 'absent'}, delay {case['delay']} lines, "
          f"{[len(unit) for unit in jobs]} jobs per unit, emitted weight {emitted}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Write the inline render stage test cases.")
    parser.add_argument("out")
    parser.add_argument("--cover", action="store_true",
                        help="the same cases on small views and panel, for the coverage run")
    args = parser.parse_args()
    global PACE
    if args.cover:
        m2m.use_cover_size()
        PACE = COVER_PACE
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    abort_line = round(98 * m2m.VIEW_H / LINE_VIEW_H)
    rng = np.random.default_rng(SEED)
    nine = [i / 8 for i in range(9)]
    sources = [0, 0, 0, 0, 0, 1, 1, 1, 1]
    cases = [
        dict(name="smallest delay", source="testsrc2", valid=True, spread=(6.0, 3.0), delay=10,
             abort_line=0, abort_pixel=0, reset_after=0, cfg=m2m.config(nine, sources, 1.0, 1, MARGIN)),
        dict(name="early end", source="mandelbrot", valid=True, spread=(6.0, 3.0), delay=10,
             abort_line=abort_line, abort_pixel=2 * m2m.VIEW_W - 1, reset_after=0, cfg=m2m.config(nine, sources, 1.0, 2, MARGIN)),
        dict(name="after early end", source="smptehdbars", valid=True, spread=(6.0, 1.5),
             delay=10, abort_line=0, abort_pixel=0, reset_after=0,
             cfg=m2m.config(nine, sources, 1.0, 0, MARGIN)),
        dict(name="largest delay, reset", source="testsrc2", valid=False, spread=(6.0, 3.0),
             delay=16, abort_line=0, abort_pixel=0, reset_after=same_lines(300000),
             cfg=m2m.config(nine, sources, 1.0, 1, MARGIN)),
    ]
    for index, case in enumerate(cases):
        write_case(out, index, case, rng)

    # Switch to the small views for the frames below the panel, whatever the form
    m2m.use_cover_size()
    below = [
        dict(name="cut after its output", source="testsrc2", valid=True, spread=(6.0, 3.0),
             delay=10, abort_line=0, abort_pixel=0, reset_after=0, panel_h=BELOW_PANEL_H,
             cfg=m2m.config(nine, sources, 1.0, 1, MARGIN)),
        dict(name="after the cut", source="mandelbrot", valid=True, spread=(6.0, 3.0),
             delay=10, abort_line=0, abort_pixel=0, reset_after=0, panel_h=BELOW_PANEL_H,
             cfg=m2m.config(nine, sources, 1.0, 2, MARGIN)),
    ]
    PACE = COVER_PACE
    for case in below:
        write_case(out, len(cases), case, rng)
        cases.append(case)
    (out / "cases.txt").write_text(f"{len(cases)}\n")
    print(f"gen: {len(cases)} cases written to {out}")


if __name__ == "__main__":
    main()
