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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--full", action="store_true",
                        help="one 1080p frame at 512x288 analysis on a 192x108 grid")
    args = parser.parse_args()
    out = args.folder
    os.makedirs(out, exist_ok=True)
    setup = SETUPS["full" if args.full else "small"]
    frames = setup["frames"]
    width, height = setup["width"], setup["height"]
    step = setup["step"]
    grid_cols, grid_rows = setup["grid_cols"], setup["grid_rows"]
    started = time.time()

    in_cfg = scaler.InputConfig(view_w=width, view_h=height, small=setup["small"], step_x=step,
                                step_y=step, grid_cols=grid_cols, grid_rows=grid_rows,
                                recip_x=RECIP, recip_y=RECIP, stride=8 * width)
    lefts = clips.source_frames(SOURCE, frames, width, height, setup["source_size"])
    # Keep the disparity and keystone the same share of the view at every size
    scale = height / clips.VIEW_HEIGHT
    default = clips.Shift()
    shift = clips.Shift(near=default.near * scale, far=default.far * scale,
                        keystone=default.keystone * scale)
    table = []
    previous_thumbs = None
    for index, left in enumerate(lefts):
        right = clips.right_view(left, shift)
        words = clips.pack_frame(left, right)
        write_plain(os.path.join(out, "frame%d.hex" % index), words.ravel(), 8)

        # Analysis image and thumbnail of the unpacked views
        views = clips.unpack_frame(words)
        left10, right10 = views[:, :width], views[:, width:]
        images = scaler.analysis_image(left10, right10, in_cfg)
        (_, left_luma), (_, right_luma) = images
        thumbs = [record.encode() for record in scaler.thumbnail(left_luma, in_cfg)]
        cut = scene_cut(previous_thumbs, thumbs, SCENE_THRESHOLDS[index])
        previous_thumbs = thumbs

        # Features, matches and bins
        ana_cfg = analysis.AnalysisConfig(small=setup["small"], threshold=20, cap=6,
                                          match_threshold=64, tolerance=3, conf_shift=2,
                                          disp_min=-8, disp_max=32, step_x=step, step_y=step,
                                          grid_cols=grid_cols, grid_rows=grid_rows,
                                          recip_x=RECIP, recip_y=RECIP, scratch=SCRATCH,
                                          bin_set=index % 2)
        _, streams, bins = analysis.analyse_frame(left_luma, right_luma, ana_cfg)
        matches = sum(1 for record in streams[0] if not record.mark)
        for view in (0, 1):
            write_plain(os.path.join(out, "bins%d_%d.hex" % (index, view)), bins[view].words, 64)

        # Saliency and edge samples of both views, in the order each sampler writes them
        sal_cfg = saliency.SaliencyConfig(small=setup["small"], step_x=step, step_y=step,
                                          grid_cols=grid_cols, grid_rows=grid_rows,
                                          grid_step_x=GRID_STEP, grid_step_y=GRID_STEP)
        peaks = []
        for view, (rgb8, luma8) in enumerate(images):
            result = saliency.view_fixed(rgb8, luma8, sal_cfg)
            hexfile.write_words(os.path.join(out, "maps%d_%d.hex" % (index, view)),
                                [vertex << saliency.MAP_VERTEX_LSB | word
                                 for vertex, word in result.writes()],
                                "vertex[14:0] edge[15:0] saliency[15:0]", saliency.MAP_WRITE_W)
            peaks.append(int(result.map_saliency.max()))

        regs = dict(in_cfg.registers())
        regs.update(ana_cfg.registers())
        regs.update(sal_cfg.registers())
        regs["IN_FORMAT"] = int(setup["small"]) << 2
        regs["SCENE_CUT"] = SCENE_THRESHOLDS[index]
        set_words = [0] * 31
        for name, word in WORDS.items():
            set_words[word] = regs[name]
        stored = sum(1 for word in bins[0].words if word)
        print("frame %d: %d matches, %d dropped, %d left bins in use, %d thumbnail samples, "
              "scene cut %d, saliency peaks %d and %d" % (index, matches,
                                                         bins[0].dropped + bins[1].dropped, stored,
                                                         len(thumbs), cut, peaks[0], peaks[1]),
              flush=True)
        table += set_words + [FRAME_ADDRESS + index * FRAME_SPACING, 8 * width, index % 2,
                              matches, cut, len(bins[0].words)]
    write_plain(os.path.join(out, "table.hex"), [frames, SCRATCH, analysis.BIN_BLOCK] + table, 8)
    print("%d frames of %dx%d per view written in %.1f s" % (frames, width, height,
                                                              time.time() - started))


if __name__ == "__main__":
    main()
