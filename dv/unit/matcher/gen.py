#!/usr/bin/env python3
"""Feature stream and expected match streams for the matcher unit test"""

import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from amv_model import analysis  # noqa: E402

TILE_ROWS = 9
WIDTH = 256
STEP = 5120


def convert(value, step):
    return min(max((((2 * value + 1) * step) >> 11) - 2, 0), 16383)


def feature_word(x, y, desc, view, mark=0, last=0, score=1):
    return x | (y << 9) | (score << 18) | (desc << 34) | (view << 290) | (mark << 291) | (last << 292)


def make_frame(rng, density):
    """Left and right features per tile row, each (x, y, descriptor)"""
    rows = []
    for row in range(TILE_ROWS):
        left, right = [], []
        for _ in range(int(rng.integers(0, density + 1))):
            x, y = int(rng.integers(8, WIDTH - 8)), int(rng.integers(16 * row, 16 * row + 16))
            desc = int.from_bytes(rng.bytes(32), "little")
            left.append((x, y, desc))
            if rng.random() < 0.7:
                flips = 0
                for bit in rng.integers(0, 256, int(rng.integers(0, 40))):
                    flips |= 1 << int(bit)
                rx = min(max(x - int(rng.integers(-6, 25)), 0), WIDTH - 1)
                ry = min(max(y + int(rng.integers(-4, 5)), 0), 16 * TILE_ROWS - 1)
                right.append((rx, ry, desc ^ flips))
        for _ in range(int(rng.integers(0, density // 2 + 1))):
            right.append((int(rng.integers(0, WIDTH)), int(rng.integers(16 * row, 16 * row + 16)),
                          int.from_bytes(rng.bytes(32), "little")))
        rows.append((left, right))
    # keep every right feature in the tile row of its line
    regrouped = [([], []) for _ in range(TILE_ROWS)]
    for row, (left, right) in enumerate(rows):
        regrouped[row][0].extend(left)
        for feature in right:
            regrouped[feature[1] // 16][1].append(feature)
    return regrouped


def match_frame(rows, cfg):
    threshold, tolerance, shift, dmin, dmax = cfg
    tolerance = min(tolerance, 16)
    left_out, right_out = [], []
    matches = 0
    for row, (left, _) in enumerate(rows):
        candidates = []
        for other in (row - 1, row, row + 1):
            if 0 <= other < TILE_ROWS:
                candidates.extend(rows[other][1])
        for xl, yl, dl in left:
            best = None
            second = 256
            for xr, yr, dr in candidates:
                if abs(yr - yl) > tolerance or not dmin <= xl - xr <= dmax:
                    continue
                distance = bin(dl ^ dr).count("1")
                if best is None:
                    best = (distance, xr, yr)
                elif distance < best[0]:
                    second = best[0]
                    best = (distance, xr, yr)
                elif distance < second:
                    second = distance
            if best is None or best[0] > threshold:
                continue
            confidence = min(255, ((second - best[0]) << shift) + 1)
            lx, ly = convert(xl, STEP), convert(yl, STEP)
            rx, ry = convert(best[1], STEP), convert(best[2], STEP)
            left_out.append(lx | (ly << 14) | (rx << 28) | (ry << 42) | (confidence << 56))
            right_out.append(rx | (ry << 14) | (lx << 28) | (ly << 42) | (confidence << 56))
            matches += 1
        last = int(row == TILE_ROWS - 1)
        bound = 16 * (row + 1)
        left_out.append((convert(bound, STEP) << 14) | (1 << 64) | (last << 65))
        right_out.append((convert(max(0, bound - tolerance), STEP) << 14) | (1 << 64) | (last << 65))
    return left_out, right_out, matches


def stream_frame(rows):
    words = []
    for row, (left, right) in enumerate(rows):
        for view, features in enumerate((left, right)):
            for x, y, desc in features:
                words.append(feature_word(x, y, desc, view))
            words.append(feature_word(0, 16 * row, 0, view, 1, int(view == 1 and row == TILE_ROWS - 1), 0))
    return words


def cross_check(number, words, cfg, left_out, right_out):
    """Stop unless the reference model gives the same match streams."""
    threshold, tolerance, shift, dmin, dmax = cfg
    model_cfg = analysis.AnalysisConfig(small=True, match_threshold=threshold, tolerance=tolerance,
                                        conf_shift=shift, disp_min=dmin, disp_max=dmax,
                                        step_x=STEP, step_y=STEP)
    records = [analysis.Feature.decode(word) for word in words]
    for name, model, ours in zip(("left", "right"), analysis.match_streams(records, model_cfg),
                                 (left_out, right_out)):
        model = [record.encode() for record in model]
        if model != ours:
            first = next((index for index, (a, b) in enumerate(zip(model, ours)) if a != b),
                         min(len(model), len(ours)))
            sys.exit("frame %d: model gives %d %s records, this generator %d, first difference at %d" %
                     (number, len(model), name, len(ours), first))
    print("frame %d: model agrees on both streams" % number)


def write_hex(path, header, words, digits):
    with open(path, "w") as handle:
        handle.write("// %s\n" % header)
        for word in words:
            handle.write("%0*x\n" % (digits, word))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(7)
    cfg = (60, 3, 2, -4, 20)
    densities = [40, 0, 12, 40]
    stream, left_all, right_all, table = [], [], [], []
    total = 0
    for number, density in enumerate(densities):
        rows = make_frame(rng, density)
        left_out, right_out, matches = match_frame(rows, cfg)
        words = stream_frame(rows)
        cross_check(number, words, cfg, left_out, right_out)
        print("frame %d: %d records in, %d matches" % (number, len(words), matches))
        table += [len(stream), len(words), len(left_all), len(left_out)]
        stream += words
        left_all += left_out
        right_all += right_out
        total += matches
    table = [len(densities)] + table + [len(stream), len(left_all), total] + list(cfg)
    write_hex(os.path.join(out, "features.hex"), "feature records", stream, 74)
    write_hex(os.path.join(out, "left.hex"), "left match records", left_all, 17)
    write_hex(os.path.join(out, "right.hex"), "right match records", right_all, 17)
    write_hex(os.path.join(out, "frames.hex"),
              "frame count, per frame: first record, records, first match, matches; totals; config",
              [value & 0xFFFFFFFF for value in table], 8)


if __name__ == "__main__":
    main()
