#!/usr/bin/env python3
"""Stimulus and expected frames for the render stage test."""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from amv_model import clips, render, warp_interp  # noqa: E402
from amv_model.warp_interp import WarpConfig  # noqa: E402

SEED = 11
VIEW_W = 320
VIEW_H = 180
GRID_W = 32
GRID_H = 18
PANEL_W = 640
PANEL_H = 360
MARGIN = 20
SIGMA2_DISP = 351
ZERO_CODE = 0x155
LATTICE = render.Lattice(a=1, b=3, c=2, n=9)

SCRATCH = 0x1_0000_0000
IN_ADDR = 0x0_2000_0000
IN_STRIDE = 2 * VIEW_W * 4 + 128
OUT_ADDR = 0x0_4000_0000
OUT_STRIDE = PANEL_W * 4 + 256

WORD_IN_FORMAT = 1
WORD_ZERO_CODE = 30

# Full-size band: 1080p side-by-side views into a 3840-wide panel at twice the view scale. The
# panel is cut to the rows that the band reaches, so the retire of empty rows does not dominate.
FULL_VIEW_W = 1920
FULL_VIEW_H = 24
FULL_SOURCE_H = 1080
FULL_GRID_W = 192
FULL_GRID_H = 108
FULL_PANEL_W = 3840
FULL_PANEL_H = 2 * FULL_VIEW_H + 16
FULL_MARGIN = 16
FULL_KEYSTONE = 5.5
FULL_DISPARITY = 24.0

# Coverage form: the same cases on small views and panel, for a short simulation in the
# coverage run
COVER_VIEW_W = 64
COVER_VIEW_H = 40
COVER_RESET_AFTER = 8000

# The image reaches this many rows below the panel of the late-drop frame, whose last source rows
# still send contributions to the last panel rows after those have retired
BELOW_ROWS = 4
BELOW_MARGIN = 1

# Warp spreads scale with the view width, so that the small views see the same geometry. The
# vertical shift of the drops case does not, because it must carry rows past the window.
WARP_SCALE = 1.0


def use_cover_size():
    global VIEW_W, VIEW_H, PANEL_W, PANEL_H, WARP_SCALE
    WARP_SCALE = COVER_VIEW_W / VIEW_W
    VIEW_W = COVER_VIEW_W
    VIEW_H = COVER_VIEW_H
    PANEL_W = 2 * COVER_VIEW_W
    PANEL_H = 2 * COVER_VIEW_H


def fixed(value, frac):
    return int(round(value * (1 << frac)))


def config(positions, sources, baseline, slot, margin=MARGIN, full=False):
    if full:
        return WarpConfig(
            width=FULL_VIEW_W, height=FULL_VIEW_H, grid_cols=FULL_GRID_W,
            grid_rows=FULL_GRID_H,
            recip_x=fixed((FULL_GRID_W - 1) / FULL_VIEW_W, 16),
            recip_y=fixed((FULL_GRID_H - 1) / FULL_SOURCE_H, 16),
            views=len(positions), baseline=fixed(baseline, 12),
            positions=[fixed(p, 12) for p in positions], sources=list(sources),
            step_x=fixed(FULL_PANEL_W / FULL_VIEW_W, 12),
            step_y=fixed(2160 / FULL_SOURCE_H, 12),
            margin=margin, scratch=SCRATCH, slot=slot)
    return WarpConfig(
        width=VIEW_W, height=VIEW_H, grid_cols=GRID_W, grid_rows=GRID_H,
        recip_x=min(fixed((GRID_W - 1) / VIEW_W, 16), 0xFFFF),
        recip_y=min(fixed((GRID_H - 1) / VIEW_H, 16), 0xFFFF),
        views=len(positions), baseline=fixed(baseline, 12),
        positions=[fixed(p, 12) for p in positions], sources=list(sources),
        step_x=fixed(PANEL_W / VIEW_W, 12), step_y=fixed(PANEL_H / VIEW_H, 12),
        margin=margin, scratch=SCRATCH, slot=slot)


def register_set(cfg, panel_w, panel_h):
    lattice = LATTICE.a | LATTICE.b << 4 | LATTICE.c << 8 | LATTICE.n << 12
    words = cfg.register_set({
        "PANEL_SIZE": panel_w | panel_h << 16,
        "LATTICE": lattice,
        "SIGMA2_DISP": SIGMA2_DISP,
    })
    words[WORD_IN_FORMAT] = 0
    words[WORD_ZERO_CODE] = ZERO_CODE
    return words


def random_warp(rng, spread_x, spread_y, shift_y=0.0, grid=(GRID_W, GRID_H)):
    """Displacements [problem, column, row] in view pixels: a tilt plus noise."""
    spread_x *= WARP_SCALE
    spread_y *= WARP_SCALE
    warp = np.zeros((4, *grid))
    cols = np.linspace(-1.0, 1.0, grid[0])[:, None]
    rows = np.linspace(-1.0, 1.0, grid[1])[None, :]
    for problem in range(4):
        spread = spread_x if problem % 2 == 0 else spread_y
        tilt = rng.uniform(-spread, spread, size=2)
        warp[problem] = tilt[0] * cols + tilt[1] * rows
        warp[problem] += rng.uniform(-spread / 4, spread / 4, size=(GRID_W, GRID_H))
        if problem % 2 == 1:
            warp[problem] += shift_y
    return warp


def keystone_warp(rng):
    """Full-size displacements [problem, column, row] in view pixels.

    Horizontal: a smooth disparity field. Vertical: a keystone that reaches
    FULL_KEYSTONE at the corners, opposite in the two views, plus noise.
    """
    warp = np.zeros((4, FULL_GRID_W, FULL_GRID_H))
    across = np.linspace(-1.0, 1.0, FULL_GRID_W)[:, None]
    down = np.linspace(-1.0, 1.0, FULL_GRID_H)[None, :]
    for source in range(2):
        sign = 1.0 if source == 0 else -1.0
        phase = rng.uniform(0.0, 2.0 * np.pi, 2)
        wave = np.sin(3.0 * across + phase[0]) * np.cos(2.0 * down + phase[1])
        warp[2 * source] = sign * FULL_DISPARITY * (0.5 + 0.5 * wave)
        keystone = sign * FULL_KEYSTONE * across * down
        noise = rng.normal(0.0, 0.1, keystone.shape)
        warp[2 * source + 1] = np.clip(keystone + noise, -FULL_KEYSTONE, FULL_KEYSTONE)
    return warp


def view_pair(source, full=False):
    if full:
        left = clips.source_frames(source, 1, FULL_VIEW_W, FULL_SOURCE_H, "1920x1080")[0]
        left = left[:FULL_VIEW_H]
        right = np.roll(left, -8, axis=1)
        packed = clips.pack_frame(left, right).astype(np.int64)
        return packed[:, :FULL_VIEW_W], packed[:, FULL_VIEW_W:], packed
    left = clips.source_frames(source, 1, VIEW_W, VIEW_H)[0]
    right = clips.right_view(left, clips.Shift())
    packed = clips.pack_frame(left, right).astype(np.int64)
    return packed[:, :VIEW_W], packed[:, VIEW_W:], packed


def write_hex(path, words, header, width=32):
    digits = (width + 3) // 4
    lines = [f"// {header}"] + [f"{int(word):0{digits}x}" for word in words]
    path.write_text("\n".join(lines) + "\n")


def pixel_words(codes, panel_w, panel_h):
    """{2'b0, R, G, B} words of a (rows, 3 x width) code array."""
    codes = np.asarray(codes, dtype=np.int64).reshape(panel_h, panel_w, 3)
    return (codes[..., 0] << 20 | codes[..., 1] << 10 | codes[..., 2]).ravel()


def write_case(out, index, case, rng):
    cfg = case["cfg"]
    valid = case["valid"]
    drops = case.get("drops", False)
    late_only = case.get("late_only", False)
    full = case.get("full", False)
    panel_w, panel_h = (FULL_PANEL_W, FULL_PANEL_H) if full else (PANEL_W, case.get("panel_h", PANEL_H))
    if full:
        displacement = keystone_warp(rng)
    else:
        displacement = random_warp(rng, *case["spread"], case.get("shift_y", 0.0))
    words = warp_interp.warp_words(displacement)
    left, right, packed = view_pair(case["source"], full)

    # Bit-accurate path
    begin = time.time()
    jobs = warp_interp.interpolate(cfg, words if valid else None, left, right, valid=valid)
    ctx = render.RenderContext(panel_w, panel_h, LATTICE, SIGMA2_DISP, ZERO_CODE)
    flat = [job for unit in jobs for job in unit]
    weight, value, emitted = render.render_fixed(flat, ctx)
    codes = render.normalize_fixed(weight, value, ZERO_CODE)
    print(f"gen: case {index} bit-accurate model took {time.time() - begin:.0f} s", flush=True)

    # Float64 EWA of the same warp words, left out at full size for its run time
    if drops or full:
        float_disp = None
    elif valid:
        clamped = np.vectorize(warp_interp.clamp_word)(words)
        float_disp = clamped.astype(float) / 4096.0
    else:
        float_disp = np.zeros_like(displacement)
    if float_disp is not None:
        splats = warp_interp.float_splats(cfg, float_disp, left, right)
        float_weight, float_value = render.render_float(
            splats, panel_w, panel_h, LATTICE, SIGMA2_DISP / 256.0)
        float_codes = render.normalize_float(float_weight, float_value, ZERO_CODE)
        share = f"{100.0 * render.compare_frames(codes, float_codes).share:.3f}%"
    else:
        float_codes = codes
        share = "not compared"

    prefix = out / f"case{index}"
    context = [IN_ADDR >> 32, IN_ADDR & 0xFFFF_FFFF, 2 * cfg.width * 4 + 128,
               OUT_ADDR >> 32, OUT_ADDR & 0xFFFF_FFFF, panel_w * 4 + 256,
               cfg.slot, int(valid), SCRATCH >> 32, SCRATCH & 0xFFFF_FFFF,
               emitted >> 32, emitted & 0xFFFF_FFFF, case["reset_after"],
               2 if late_only else int(drops),
               panel_w, panel_h, cfg.width, cfg.height, int(float_disp is not None),
               sum(1 for job in jobs[0] if not job.eor)]
    write_hex(Path(f"{prefix}_ctx.hex"), context,
              "input address hi lo, stride, output address hi lo, stride, warp slot, "
              "valid, scratch hi lo, emitted weight hi lo, reset after cycles, drops expected "
              "(2 for late drops only), "
              "panel width, height, view width, height, float64 compared, unit 0 splats")
    write_hex(Path(f"{prefix}_set.hex"), register_set(cfg, panel_w, panel_h),
              "shadow word 0 to 30")
    write_hex(Path(f"{prefix}_input.hex"), packed.ravel(), "side-by-side frame, row by row")
    for problem in range(4):
        column_words = np.zeros((cfg.grid_cols, warp_interp.ROW_WORDS), dtype=np.int64)
        column_words[:, :cfg.grid_rows] = words[problem]
        write_hex(Path(f"{prefix}_warp{problem}.hex"), column_words.ravel(),
                  f"problem {problem}, 112 words a column")
    write_hex(Path(f"{prefix}_expected.hex"), pixel_words(codes, panel_w, panel_h),
              "bit-accurate panel frame")
    write_hex(Path(f"{prefix}_float.hex"), pixel_words(float_codes, panel_w, panel_h),
              "float64 EWA panel frame")
    print(f"gen: case {index} {case['name']}: {case['source']}, {cfg.width}x{cfg.height} views, "
          f"warp {'valid' if valid else 'absent'}, {[len(unit) for unit in jobs]} jobs per unit, "
          f"emitted weight {emitted}, model within 2 codes of float64 {share}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Write the render stage test cases.")
    parser.add_argument("out")
    parser.add_argument("--full", action="store_true",
                        help="one full-size band for the rate measurement")
    parser.add_argument("--cover", action="store_true",
                        help="the same cases on small views and panel, for the coverage run")
    args = parser.parse_args()
    if args.cover:
        use_cover_size()
    reset_after = COVER_RESET_AFTER if args.cover else 150000
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    nine = [i / 8 for i in range(9)]
    sources = [0, 0, 0, 0, 0, 1, 1, 1, 1]
    extrapolated = [-0.5, 0.0, 0.25, 0.5, 1.0, 0.5, 0.75, 1.0, 1.5]
    if args.full:
        cases = [
            dict(name="full", source="testsrc2", valid=True, reset_after=0, full=True,
                 cfg=config(nine, sources, 1.0, 1, margin=FULL_MARGIN, full=True)),
        ]
    else:
        cases = [
            dict(name="warp", source="testsrc2", valid=True, spread=(6.0, 3.0), reset_after=0,
                 cfg=config(nine, sources, 1.0, 1)),
            dict(name="absent", source="mandelbrot", valid=False, spread=(6.0, 3.0),
                 reset_after=0, cfg=config(nine, sources, 1.0, 0)),
            dict(name="twice_baseline", source="smptehdbars", valid=True, spread=(6.0, 1.5),
                 reset_after=reset_after, cfg=config(extrapolated, sources, 2.0, 2)),
            dict(name="drops", source="testsrc2", valid=True, spread=(6.0, 2.0), shift_y=8.0,
                 drops=True, reset_after=0, cfg=config(extrapolated, sources, 2.0, 0, margin=0)),
            dict(name="below_panel", source="mandelbrot", valid=True, spread=(6.0, 3.0),
                 drops=True, late_only=True, reset_after=0, panel_h=PANEL_H - BELOW_ROWS,
                 cfg=config(nine, sources, 1.0, 1, margin=BELOW_MARGIN)),
        ]
    for index, case in enumerate(cases):
        write_case(out, index, case, rng)
    (out / "cases.txt").write_text(f"{len(cases)}\n")
    print(f"gen: {len(cases)} cases written to {out}")


if __name__ == "__main__":
    main()
