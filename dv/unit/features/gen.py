#!/usr/bin/env python3
"""Stimulus and expected feature records for the features unit test"""

import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from amv_model import analysis  # noqa: E402

WIDTH = 256
HEIGHT = 144
TILE = 16
BORDER = 8
HADAMARD = np.array([[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]], dtype=np.int64)


def corner_scores(luma):
    """Harris score of every pixel, zero outside the interior"""
    image = luma.astype(np.int64)
    height, width = image.shape
    gx = np.zeros_like(image)
    gy = np.zeros_like(image)
    gx[:, 1:-1] = image[:, 2:] - image[:, :-2]
    gy[1:-1, :] = image[2:, :] - image[:-2, :]
    sums = []
    for product in (gx * gx, gy * gy, gx * gy):
        total = np.zeros_like(image)
        for dy in (-1, 0, 1):
            for dx in (-1, 0, 1):
                total[1:-1, 1:-1] += product[1 + dy:height - 1 + dy, 1 + dx:width - 1 + dx]
        sums.append(total)
    a, b, c = (value >> 4 for value in sums)
    response = a * b - c * c - (((a + b) * (a + b)) >> 4)
    score = np.where(response <= 0, 0, np.minimum(response >> 10, 65535))
    inside = np.zeros_like(score, dtype=bool)
    inside[BORDER:height - BORDER, BORDER:width - BORDER] = True
    return np.where(inside, score, 0)


def candidates(score, threshold):
    height, width = score.shape
    padded = np.zeros((height + 2, width + 2), dtype=np.int64)
    padded[1:-1, 1:-1] = score

    def neighbour(dy, dx):
        return padded[1 + dy:height + 1 + dy, 1 + dx:width + 1 + dx]

    keep = score > threshold
    for dy, dx in ((-1, -1), (-1, 0), (-1, 1), (0, -1)):
        keep &= score > neighbour(dy, dx)
    for dy, dx in ((0, 1), (1, -1), (1, 0), (1, 1)):
        keep &= score >= neighbour(dy, dx)
    ys, xs = np.nonzero(keep)
    return [(int(score[y, x]), int(y), int(x)) for y, x in zip(ys, xs)]


def descriptor(luma, x, y):
    image = luma.astype(np.int64)
    bits = 0
    for j in range(4):
        for i in range(4):
            cell = image[y - 8 + 4 * j:y - 4 + 4 * j, x - 8 + 4 * i:x - 4 + 4 * i]
            response = HADAMARD @ cell @ HADAMARD.T
            for u in range(4):
                for v in range(4):
                    if response[u, v] > 0:
                        bits |= 1 << (16 * (4 * j + i) + 4 * u + v)
    return bits


def record(x, y, score, desc, view, mark, last):
    return x | (y << 9) | (score << 18) | (desc << 34) | (view << 290) | (mark << 291) | (last << 292)


def frame_records(views, threshold, cap):
    """Records of one frame in stream order"""
    keep = min(cap, 8)
    tiles_across = WIDTH // TILE
    tile_rows = HEIGHT // TILE
    per_view = []
    for luma in views:
        tiles = {}
        for score, y, x in candidates(corner_scores(luma), threshold):
            tiles.setdefault((y // TILE, x // TILE), []).append((-score, y, x))
        per_view.append(tiles)
    records = []
    for row in range(tile_rows):
        for view, luma in enumerate(views):
            for column in range(tiles_across):
                ranked = sorted(per_view[view].get((row, column), []))[:keep]
                for negative, y, x in ranked:
                    records.append(record(x, y, -negative, descriptor(luma, x, y), view, 0, 0))
            last = int(view == 1 and row == tile_rows - 1)
            records.append(record(0, TILE * row, 0, 0, view, 1, last))
    return records


def cross_check(number, views, threshold, cap, records):
    """Stop unless the reference model gives the same records."""
    cfg = analysis.AnalysisConfig(small=True, threshold=threshold, cap=cap)
    model = [record.encode() for record in analysis.feature_stream(views[0], views[1], cfg)]
    if model != records:
        first = next((index for index, (a, b) in enumerate(zip(model, records)) if a != b),
                     min(len(model), len(records)))
        sys.exit("frame %d: model gives %d records, this generator %d, first difference at %d" %
                 (number, len(model), len(records), first))
    print("frame %d: model agrees on %d records" % (number, len(records)))


def make_views(kind, rng):
    if kind == "noise":
        left = rng.integers(0, 256, (HEIGHT, WIDTH))
    elif kind == "blocks":
        left = np.full((HEIGHT, WIDTH), 40)
        for _ in range(40):
            y, x = rng.integers(0, HEIGHT - 8), rng.integers(0, WIDTH - 8)
            h, w = rng.integers(4, 30), rng.integers(4, 30)
            left[y:y + h, x:x + w] = rng.integers(0, 256)
    elif kind == "flat":
        left = np.full((HEIGHT, WIDTH), 128)
    else:
        yy, xx = np.mgrid[0:HEIGHT, 0:WIDTH]
        left = (xx + 2 * yy) % 256
        for _ in range(25):
            y, x = rng.integers(10, HEIGHT - 10), rng.integers(10, WIDTH - 10)
            left[y - 2:y + 3, x - 2:x + 3] = 255 - left[y, x]
    left = left.astype(np.int64)
    right = np.roll(left, -5, axis=1)
    right[:, -5:] = rng.integers(0, 256, (HEIGHT, 5))
    return [left, right]


def pixel_words(views):
    words = []
    for y in range(HEIGHT):
        for view, luma in enumerate(views):
            for x in range(WIDTH):
                sof = int(x == 0 and y == 0)
                eol = int(x == WIDTH - 1)
                value = int(luma[y, x])
                rgb = value | (value << 8) | (value << 16)
                words.append(rgb | (value << 24) | (sof << 32) | (eol << 33) | (view << 34))
    return words


def write_hex(path, header, words, digits):
    with open(path, "w") as handle:
        handle.write("// %s\n" % header)
        for word in words:
            handle.write("%0*x\n" % (digits, word))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(1)
    # kind, threshold, cap, pixel index of a reset or -1
    frames = [
        ("noise", 400, 5, -1),
        ("blocks", 0, 8, -1),
        ("flat", 0, 8, -1),
        ("noise", 100, 3, 30000),
        ("pattern", 20, 15, -1),
        ("noise", 2000, 0, -1),
    ]
    pixels = []
    expected = []
    table = []
    for number, (kind, threshold, cap, reset_at) in enumerate(frames):
        views = make_views(kind, rng)
        records = frame_records(views, threshold, cap)
        cross_check(number, views, threshold, cap, records)
        if reset_at >= 0:
            records = []
        features = sum(1 for word in records if not (word >> 291) & 1)
        print("frame %d: %s, threshold %d, cap %d, %d features, %d records" %
              (number, kind, threshold, cap, features, len(records)))
        table += [len(pixels), len(expected), len(records), threshold, cap, reset_at & 0xFFFFFFFF]
        pixels += pixel_words(views)
        expected += records
    table = [len(frames)] + table + [len(pixels), len(expected)]
    write_hex(os.path.join(out, "pixels.hex"), "analysis pixels", pixels, 9)
    write_hex(os.path.join(out, "expected.hex"), "feature records", expected, 74)
    write_hex(os.path.join(out, "frames.hex"),
              "frame count, then per frame: first pixel, first record, records, threshold, cap, reset",
              table, 8)


if __name__ == "__main__":
    main()
