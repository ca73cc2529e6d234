#!/usr/bin/env python3
"""Thumbnail streams and expected scene-cut flags for the scene-cut unit test"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from amv_model import hexfile  # noqa: E402

SEED = 5
END_AFTER = 0
END_WITH_LAST = 1
END_THEN_NEXT = 2


MAX_COLS = 192
RESET = 1
ABORT = 2


class Detector:
    """Mean absolute difference against the thumbnail store. Each sample replaces the one at its
    grid position, and a frame is compared only with a complete frame of the same key and size.
    An aborted frame leaves its samples in the store and the last complete frame's key."""

    def __init__(self):
        self.store = {}
        self.stored = None

    def reset(self):
        self.stored = None

    def write(self, thumbnail, count):
        rows, columns = thumbnail.shape
        total = 0
        for index in range(count):
            row, column = divmod(index, columns)
            address = row * MAX_COLS + column
            total += abs(int(thumbnail[row, column]) - self.store.get(address, 0))
            self.store[address] = int(thumbnail[row, column])
        return total

    def abort(self, thumbnail, count):
        self.write(thumbnail, count)

    def frame(self, key, thumbnail, threshold):
        samples = thumbnail.size
        total = self.write(thumbnail, samples)
        cut = self.stored == (key, samples) and 256 * total > threshold * samples
        self.stored = (key, samples)
        return cut


def frames(rng):
    """(view, grid, thumbnail, threshold, end, interrupted). A frame that ends
    with the next one's first sample has the same configuration as it."""
    view, grid = (320, 180), (32, 18)

    def image(shape, low=20, high=236):
        return rng.integers(low, high, size=(shape[1], shape[0]))

    first = image(grid)
    second = image(grid)
    yield view, grid, first, 0x0400, END_AFTER, False
    yield view, grid, np.clip(first + rng.integers(-2, 3, first.shape), 0, 255), 0x0400, END_THEN_NEXT, False
    yield view, grid, second, 0x0400, END_WITH_LAST, False
    yield view, grid, second + 10, 10 * 256, END_AFTER, False
    yield view, grid, second, 10 * 256 - 1, END_AFTER, False

    grid = (48, 27)
    third = image(grid)
    yield view, grid, third, 0x0100, END_AFTER, False
    fourth = image(grid)
    yield view, grid, fourth, 0, END_THEN_NEXT, False
    changed = fourth.copy()
    changed[0, 0] += 1
    yield view, grid, changed, 0, END_AFTER, False
    yield view, grid, changed, 0, END_AFTER, False
    view = (640, 360)
    yield view, grid, 255 - changed, 0x0100, END_AFTER, False
    yield view, grid, changed, 0xFFFF, END_AFTER, False
    yield view, grid, image(grid), 0x0100, END_AFTER, RESET
    yield view, grid, 255 - changed, 0x0100, END_AFTER, False

    # An aborted frame at a cut: its rows stay, and the next frame is compared over the whole store
    yield view, grid, changed, 0x0100, END_AFTER, False
    yield view, grid, 255 - changed, 0x0100, END_AFTER, ABORT
    yield view, grid, 255 - changed, 0x0100, END_AFTER, False
    yield view, grid, 255 - changed, 0x0100, END_AFTER, False
    yield view, grid, changed, 0x0100, END_AFTER, ABORT
    yield view, grid, changed, 0x0100, END_AFTER, ABORT
    yield view, grid, 255 - changed, 0x0100, END_AFTER, False

    view, grid = (1920, 1080), (192, 108)
    part = image((100, 60))
    yield view, grid, part, 0x2000, END_AFTER, False
    yield view, grid, 255 - part, 0x2000, END_WITH_LAST, False
    whole = image(grid)
    yield view, grid, whole, 0x2000, END_AFTER, False
    yield view, grid, image(grid), 0x2000, END_AFTER, False

    view, grid = (64, 32), (2, 2)
    yield view, grid, np.array([[0, 255], [255, 0]]), 0x0010, END_AFTER, False
    yield view, grid, np.array([[0, 255], [255, 1]]), 0x0010, END_THEN_NEXT, False
    yield view, grid, np.array([[1, 255], [255, 1]]), 0x0010, END_WITH_LAST, False
    yield view, grid, np.array([[1, 255], [255, 1]]), 0x0010, END_AFTER, False


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    detector = Detector()
    samples = []
    table = []
    cuts = 0
    for number, (view, grid, thumbnail, threshold, end, interrupted) in enumerate(frames(rng)):
        rows, columns = thumbnail.shape
        first = len(samples)
        for row in range(rows):
            for column in range(columns):
                samples.append(int(thumbnail[row, column]) | column << 8 | row << 16)
        if interrupted == RESET:
            detector.reset()
            detector.write(thumbnail, rows * columns // 2)
            cut = False
        elif interrupted == ABORT:
            detector.abort(thumbnail, rows * columns // 2)
            cut = False
        else:
            cut = detector.frame((view, grid), thumbnail, threshold)
        cuts += int(cut)
        table += [view[0], view[1], grid[0], grid[1], threshold, first, rows * columns, end,
                  int(interrupted), int(cut)]
        print(f"frame {number}: view {view[0]}x{view[1]}, grid {grid[0]}x{grid[1]}, "
              f"{rows * columns} samples, threshold {threshold:#06x}, "
              f"{'interrupted' if interrupted else 'cut' if cut else 'no cut'}")
    hexfile.write_words(out / "samples.hex", samples, "row[6:0] column[7:0] luma[7:0]", 23)
    hexfile.write_words(out / "frames.hex", [len(table) // 10] + table,
                        "frames; per frame: view width, height, grid columns, rows, threshold, "
                        "first sample, samples, end mode, interrupted, cut")
    print(f"{len(table) // 10} frames, {len(samples)} samples, {cuts} cuts")


if __name__ == "__main__":
    main()
