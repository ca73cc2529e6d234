#!/usr/bin/env python3
"""Stimulus and expected records for the unpack and scaler unit test"""

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import input as model  # noqa: E402

# Table words per case, in the order the testbench reads them
CASE_FIELDS = ("view_w", "view_h", "small", "step_x", "step_y", "grid_cols", "grid_rows",
               "recip_x", "recip_y", "first_pixel", "pixels", "first_record", "records",
               "first_thumb", "thumbs", "reset_at", "valid_percent", "ready_percent",
               "thumb_percent", "frames", "tail_stall")


def frame_records(left, right, cfg):
    """Expected analysis pixels and thumbnail records of one frame"""
    model_cfg = model.InputConfig(view_w=cfg["view_w"], view_h=cfg["view_h"],
                                  small=bool(cfg["small"]), step_x=cfg["step_x"],
                                  step_y=cfg["step_y"], grid_cols=cfg["grid_cols"],
                                  grid_rows=cfg["grid_rows"], recip_x=cfg["recip_x"],
                                  recip_y=cfg["recip_y"])
    records = [int(word) for word in model.analysis_stream(left, right, model_cfg)]
    left_luma = model.analysis_image(left, right, model_cfg)[0][1]
    thumbs = [record.encode() for record in model.thumbnail(left_luma, model_cfg)]
    return records, thumbs


def frame_stream(left, right):
    """Frame stream words {eol, sof, 2'b0, R, G, B}, left row then right row"""
    stream = model.frame_stream(model.pixel_words(left), model.pixel_words(right))
    return [pixel.encode() for pixel in stream]


def make_view(rng, width, height, kind):
    yy, xx = np.mgrid[0:height, 0:width]
    if kind == "noise":
        view = rng.integers(0, 1024, (height, width, 3))
    elif kind == "ramp":
        view = np.stack([(xx * 1023) // max(width - 1, 1), (yy * 1023) // max(height - 1, 1),
                         ((xx + yy) * 37) % 1024], axis=2)
    else:
        view = rng.integers(0, 1024, (height, width, 3))
        for _ in range(12):
            y, x = rng.integers(0, height), rng.integers(0, width)
            h, w = rng.integers(1, max(2, height // 3)), rng.integers(1, max(2, width // 3))
            view[y:y + h, x:x + w, :] = rng.choice([0, 1023, int(rng.integers(0, 1024))])
    return view.astype(np.int64)


def grid_for(width, height, cell):
    cols = min(192, width // cell + 1)
    rows = min(108, height // cell + 1)
    recip = (65536 + cell // 2) // cell
    return cols, rows, recip, recip


def case(name, view_w, view_h, small, step_x, step_y, grid, frames=1, kinds=("blocks",),
         reset_at=-1, valid=100, ready=100, thumb=100, tail_stall=0):
    cols, rows, recip_x, recip_y = grid
    return dict(name=name, view_w=view_w, view_h=view_h, small=small, step_x=step_x,
                step_y=step_y, grid_cols=cols, grid_rows=rows, recip_x=recip_x, recip_y=recip_y,
                frames=frames, kinds=kinds, reset_at=reset_at, valid_percent=valid,
                ready_percent=ready, thumb_percent=thumb, tail_stall=tail_stall)


def step(view, analysis):
    return (view * 4096 + analysis // 2) // analysis


def cases(rng):
    tiny_w, tiny_h = int(rng.integers(2, 40)), int(rng.integers(2, 30))
    return [
        # 320x180 side-by-side views to the small analysis image
        case("sbs 320x180 small", 320, 180, 1, step(320, 256), step(180, 144),
             grid_for(320, 180, 10), frames=2, kinds=("blocks", "noise"), ready=70, thumb=60),
        # Half-width side-by-side and half-height top/bottom views
        case("sbs half 160x180", 160, 180, 1, step(160, 256), step(180, 144),
             grid_for(320, 180, 10), kinds=("ramp",), valid=80, ready=90),
        case("tb half 320x90", 320, 90, 1, step(320, 256), step(90, 144),
             grid_for(320, 180, 10), kinds=("blocks",), ready=50, thumb=30),
        # Reset in mid-frame, then a frame that starts in the first cycle after it
        case("reset", 320, 180, 1, step(320, 256), step(180, 144), grid_for(320, 180, 10),
             kinds=("noise",), reset_at=40000, ready=60),
        case("after reset", 320, 180, 1, step(320, 256), step(180, 144),
             grid_for(320, 180, 10), kinds=("blocks",), ready=80),
        # Large analysis image from a smaller view
        case("320x180 large", 320, 180, 0, step(320, 512), step(180, 288),
             grid_for(320, 180, 8), kinds=("blocks",), ready=85),
        # 1080p steps on a small frame, the grid larger than the view
        case("hd steps 200x80", 200, 80, 1, 15360, 15360, (192, 108, 6554, 6554),
             kinds=("noise",), ready=75),
        # Odd sizes, steps and grid
        case("odd %dx%d" % (tiny_w, tiny_h), tiny_w, tiny_h, 1, int(rng.integers(100, 30000)),
             int(rng.integers(100, 30000)),
             (int(rng.integers(2, 40)), int(rng.integers(2, 40)), int(rng.integers(1000, 65536)),
              int(rng.integers(1000, 65536))), kinds=("noise",), ready=90),
        # Analysis consumer nearly stopped at the end of each frame, the next frame waiting
        case("tail stall 256x16", 256, 16, 1, 4096, step(16, 144), grid_for(256, 16, 8),
             frames=2, kinds=("noise", "blocks"), tail_stall=1),
        case("2x2 frame", 2, 2, 1, 37, 5000, (2, 2, 40000, 30000), frames=2,
             kinds=("noise", "blocks"), valid=50, ready=50),
    ]


def write_hex(path, header, words, digits):
    with open(path, "w") as handle:
        handle.write("// %s\n" % header)
        for word in words:
            handle.write("%0*x\n" % (digits, word))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(7)
    pixels, records, thumbs, table = [], [], [], []
    all_cases = cases(rng)
    for cfg in all_cases:
        first = (len(pixels), len(records), len(thumbs))
        for frame in range(cfg["frames"]):
            kind = cfg["kinds"][frame % len(cfg["kinds"])]
            left = make_view(rng, cfg["view_w"], cfg["view_h"], kind)
            right = make_view(rng, cfg["view_w"], cfg["view_h"], kind)
            frame_pixels = frame_stream(left, right)
            frame_out, frame_thumbs = frame_records(left, right, cfg)
            pixels += frame_pixels
            records += frame_out
            thumbs += frame_thumbs
        cfg.update(first_pixel=first[0], pixels=len(pixels) - first[0], first_record=first[1],
                   records=len(records) - first[1], first_thumb=first[2],
                   thumbs=len(thumbs) - first[2])
        print("%s: %d frames, %d input pixels, %d analysis pixels, %d thumbnail samples" %
              (cfg["name"], cfg["frames"], cfg["pixels"], cfg["records"], cfg["thumbs"]))
        table += [cfg[field] & 0xFFFFFFFF for field in CASE_FIELDS]
    table = [len(all_cases), len(CASE_FIELDS)] + table
    write_hex(os.path.join(out, "pixels.hex"), "frame stream {eol, sof, data}", pixels, 9)
    write_hex(os.path.join(out, "records.hex"), "analysis pixels", records, 9)
    write_hex(os.path.join(out, "thumbs.hex"), "thumbnail records", thumbs, 6)
    write_hex(os.path.join(out, "cases.hex"), "case count, fields per case, then "
              + ", ".join(CASE_FIELDS), table, 8)
    with open(os.path.join(out, "cases.txt"), "w") as handle:
        for cfg in all_cases:
            handle.write(cfg["name"] + "\n")


if __name__ == "__main__":
    main()
