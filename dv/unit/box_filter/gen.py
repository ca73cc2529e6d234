#!/usr/bin/env python3
"""Extended rows and 9x9 box sums for the box filter test, from the saliency model and a local NumPy check"""

import os
import sys
from pathlib import Path

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import saliency  # noqa: E402

IMAGES = [(64, 20), (512, 10)]
PAD = 4


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(5)
    stream, expected, sizes = [], [], []
    for width, height in IMAGES:
        values = rng.integers(0, 1 << 20, (height, width))
        values[rng.random((height, width)) < 0.5] >>= 8
        edges = rng.integers(0, 5738, (height, width))
        padded = np.pad(values, PAD, mode="symmetric")
        padded_edges = np.pad(edges, PAD, mode="symmetric")
        sums = np.zeros((height, width), dtype=np.int64)
        for dy in range(2 * PAD + 1):
            for dx in range(2 * PAD + 1):
                sums += padded[dy:dy + height, dx:dx + width]
        # Take the model's sums, and stop if the local sums disagree with them
        model = saliency.box_fixed(values)
        if not np.array_equal(model, sums):
            sys.exit(f"gen: {width}x{height}: the saliency model and the local box sums differ")
        sums = model
        print(f"gen: {width}x{height}, largest sum {sums.max()}")
        for y in range(height + 2 * PAD):
            for x in range(width + 2 * PAD):
                stream.append((int(padded_edges[y, x]) << 20) | int(padded[y, x]))
        for y in range(height):
            for x in range(width):
                expected.append((int(edges[y, x]) << 27) | int(sums[y, x]))
        sizes.append((width << 16) | height)
    for name, words, digits in (("box_in.hex", stream, 9), ("box_expected.hex", expected, 10),
                                ("box_sizes.hex", sizes, 8)):
        with open(out / name, "w") as handle:
            handle.write(f"// {name}\n")
            handle.writelines(f"{w:0{digits}x}\n" for w in words)


if __name__ == "__main__":
    main()
