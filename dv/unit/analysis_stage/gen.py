#!/usr/bin/env python3
"""Clip frames, register set, expected bins and map writes for the analysis stage test"""

import argparse
import os
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import analysis, clips, hexfile, saliency  # noqa: E402
from amv_model import input as scaler  # noqa: E402

SOURCE = "testsrc2"
FRAME_ADDRESS = 0x10_0000
FRAME_SPACING = 0x10_0000
SCRATCH = 0x400_0000
# No previous frame, any changed sample, and never a cut (the last frame also follows a reset)
SCENE_THRESHOLDS = (0x0400, 0, 0xFF00)
RECIP = 6554
GRID_STEP = 2560

# Small clips at 256x144 analysis, or one 1080p frame at 512x288 on the full grid
SETUPS = {
    "small": {"frames": 3, "width": clips.VIEW_WIDTH, "height": clips.VIEW_HEIGHT,
              "source_size": clips.SOURCE_SIZE, "small": True, "step": 5120,
              "grid_cols": 33, "grid_rows": 19},
    "full": {"frames": 1, "width": 1920, "height": 1080, "source_size": "1920x1080",
             "small": False, "step": 15360, "grid_cols": 192, "grid_rows": 108},
}

# Shadow word index of each register the stage reads
# Inline sequence: source clip frame, pixel of the early start of frame (None for a whole frame),
# bin set and scene-cut threshold. A frame cut short is aborted and not padded, and the frame
# after it takes its sets again and compares against the thumbnail rows that arrived.
NO_CUT = 0xFFFFFFFF
EITHER = 2
INLINE_FRAMES = ((0, None, 0, 0x0400), (1, 213, 1, 0), (2, None, 1, 0x0400),
                 (1, 97 * 2 * 320 + 213, 0, 0), (0, None, 0, 0x0400))

# Coverage form: two clip frames, the first with the binner writes held and the second reset
# part-way and run again. Inline, the early start of frame in the first line, the whole frame
# after it in the same sets, a cut in line 40 and the whole frame that cuts it.
COVER_FRAMES = 2
COVER_SCENE_THRESHOLDS = (0x0400, 0xFF00)
COVER_INLINE_FRAMES = ((1, 213, 1, 0), (0, None, 1, 0x0400), (1, 40 * 2 * 320 + 213, 0, 0),
                       (0, None, 0, 0x0400))

WORDS = {"IN_SIZE": 0, "IN_FORMAT": 1, "ANA_STEP": 2, "GRID_SIZE": 3, "GRID_STEP": 4,
         "GRID_RECIP": 5, "FEAT_CFG": 6, "MATCH_CFG": 7, "MATCH_RANGE": 8, "SCENE_CUT": 14}


def write_plain(path, words, digits):
    with open(path, "w") as handle:
        for word in words:
            handle.write("%0*x\n" % (digits, int(word)))


def scene_cut(previous, current, threshold):
    """Mean absolute thumbnail difference above the threshold, without a divide"""
    if previous is None or len(previous) != len(current):
        return 0
    total = sum(256 * abs((a & 255) - (b & 255)) for a, b in zip(current, previous))
    return int(total > threshold * len(current))


def thumb_row(word):
    return (word >> 16) & 0x7F


def mixed(arrived, stored, rows):
    """Thumbnail store after an abort: rows below the given count from the ended frame"""
    return [new if thumb_row(new) < rows else old for new, old in zip(arrived, stored)]


def expect_frame(out, prefix, index, words, in_cfg, setup, bin_set, threshold, previous_thumbs):
    """Expected bins, map writes, match count and scene cut of one frame stream"""
    width = in_cfg.view_w
    step = setup["step"]
    grid_cols, grid_rows = setup["grid_cols"], setup["grid_rows"]

    # Analysis image and thumbnail of the unpacked views
    views = clips.unpack_frame(words)
    left10, right10 = views[:, :width], views[:, width:]
    images = scaler.analysis_image(left10, right10, in_cfg)
    (_, left_luma), (_, right_luma) = images
    thumbs = [record.encode() for record in scaler.thumbnail(left_luma, in_cfg)]
    cut = scene_cut(previous_thumbs, thumbs, threshold)

    # Features, matches and bins
    ana_cfg = analysis.AnalysisConfig(small=setup["small"], threshold=20, cap=6,
                                      match_threshold=64, tolerance=3, conf_shift=2,
                                      disp_min=-8, disp_max=32, step_x=step, step_y=step,
                                      grid_cols=grid_cols, grid_rows=grid_rows,
                                      recip_x=RECIP, recip_y=RECIP, scratch=SCRATCH,
                                      bin_set=bin_set)
    _, streams, bins = analysis.analyse_frame(left_luma, right_luma, ana_cfg)
    matches = sum(1 for record in streams[0] if not record.mark)
    for view in (0, 1):
        write_plain(os.path.join(out, "%sbins%d_%d.hex" % (prefix, index, view)), bins[view].words,
                    64)

    # Saliency and edge samples of both views, in the order each sampler writes them
    sal_cfg = saliency.SaliencyConfig(small=setup["small"], step_x=step, step_y=step,
                                      grid_cols=grid_cols, grid_rows=grid_rows,
                                      grid_step_x=GRID_STEP, grid_step_y=GRID_STEP)
    peaks = []
    for view, (rgb8, luma8) in enumerate(images):
        result = saliency.view_fixed(rgb8, luma8, sal_cfg)
        hexfile.write_words(os.path.join(out, "%smaps%d_%d.hex" % (prefix, index, view)),
                            [vertex << saliency.MAP_VERTEX_LSB | word
                             for vertex, word in result.writes()],
                            "vertex[14:0] edge[15:0] saliency[15:0]", saliency.MAP_WRITE_W)
        peaks.append(int(result.map_saliency.max()))

    regs = dict(in_cfg.registers())
    regs.update(ana_cfg.registers())
    regs.update(sal_cfg.registers())
    regs["IN_FORMAT"] = int(setup["small"]) << 2
    regs["SCENE_CUT"] = threshold
    set_words = [0] * 31
    for name, word in WORDS.items():
        set_words[word] = regs[name]
    stored = sum(1 for word in bins[0].words if word)
    print("%sframe %d: %d matches, %d dropped, %d left bins in use, %d thumbnail samples, "
          "scene cut %d, saliency peaks %d and %d" % (prefix, index, matches,
                                                     bins[0].dropped + bins[1].dropped, stored,
                                                     len(thumbs), cut, peaks[0], peaks[1]),
          flush=True)
    return set_words + [matches, cut, len(bins[0].words)], thumbs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--full", action="store_true",
                        help="one 1080p frame at 512x288 analysis on a 192x108 grid")
    parser.add_argument("--cover", action="store_true",
                        help="two clip frames and four inline frames, for the coverage run")
    args = parser.parse_args()
    out = args.folder
    os.makedirs(out, exist_ok=True)
    if args.full and args.cover:
        raise SystemExit("--full and --cover exclude each other")
    setup = SETUPS["full" if args.full else "small"]
    frames = COVER_FRAMES if args.cover else setup["frames"]
    thresholds = COVER_SCENE_THRESHOLDS if args.cover else SCENE_THRESHOLDS
    inline_frames = COVER_INLINE_FRAMES if args.cover else INLINE_FRAMES
    width, height = setup["width"], setup["height"]
    step = setup["step"]
    started = time.time()

    in_cfg = scaler.InputConfig(view_w=width, view_h=height, small=setup["small"], step_x=step,
                                step_y=step, grid_cols=setup["grid_cols"],
                                grid_rows=setup["grid_rows"],
                                recip_x=RECIP, recip_y=RECIP, stride=8 * width)
    lefts = clips.source_frames(SOURCE, frames, width, height, setup["source_size"])
    # Keep the disparity and keystone the same share of the view at every size
    scale = height / clips.VIEW_HEIGHT
    default = clips.Shift()
    shift = clips.Shift(near=default.near * scale, far=default.far * scale,
                        keystone=default.keystone * scale)
    table = []
    previous_thumbs = None
    packed = []
    for index, left in enumerate(lefts):
        right = clips.right_view(left, shift)
        words = clips.pack_frame(left, right)
        packed.append(words)
        write_plain(os.path.join(out, "frame%d.hex" % index), words.ravel(), 8)
        row, previous_thumbs = expect_frame(out, "", index, words, in_cfg, setup, index % 2,
                                            thresholds[index], previous_thumbs)
        table += row[:31] + [FRAME_ADDRESS + index * FRAME_SPACING, 8 * width, index % 2] + row[31:]
    write_plain(os.path.join(out, "table.hex"), [frames, SCRATCH, analysis.BIN_BLOCK] + table, 8)

    # Inline build: the same clips through the stream input, two of them cut short by an early
    # start of frame. Which thumbnail rows of a frame cut in mid-frame reach the store depends on
    # the scaler's latency, so the next frame's scene cut is expected only where every count of
    # rows up to the cut line gives the same answer. A cut in the first line leaves no row.
    if not args.full:
        inline_table = []
        stores = None
        for index, (source, cut_at, bin_set, threshold) in enumerate(inline_frames):
            words = packed[source].ravel().copy()
            if cut_at is not None:
                words[cut_at:] = 0
            write_plain(os.path.join(out, "inline_frame%d.hex" % index), packed[source].ravel(), 8)
            row, thumbs = expect_frame(out, "inline_", index, words.reshape(packed[source].shape),
                                       in_cfg, setup, bin_set, threshold, None)
            if cut_at is None:
                answers = {scene_cut(store, thumbs, threshold) for store in (stores or [None])}
                row[32] = answers.pop() if len(answers) == 1 else EITHER
                stores = [thumbs]
            else:
                cut_line = cut_at // (2 * width)
                rows = -(-cut_line * setup["grid_rows"] // height)
                if stores is None and rows:
                    raise SystemExit("a cut after the first line needs a whole frame before it")
                if stores is not None:
                    stores = [mixed(thumbs, store, count) for store in stores
                              for count in range(rows + 1)]
                row[31] = 0
                row[32] = 0
            print("inline_frame %d: %s, scene cut %s" % (
                index, "whole" if cut_at is None else "cut at pixel %d" % cut_at,
                {0: "no", 1: "yes", EITHER: "either"}[row[32]]), flush=True)
            inline_table += row[:31] + [NO_CUT if cut_at is None else cut_at, 0, bin_set] + row[31:]
        write_plain(os.path.join(out, "inline_table.hex"),
                    [len(inline_frames), SCRATCH, analysis.BIN_BLOCK] + inline_table, 8)

    print("%d frames of %dx%d per view written in %.1f s" % (frames, width, height,
                                                              time.time() - started))


if __name__ == "__main__":
    main()
