#!/usr/bin/env python3
"""Luma rows and Sobel magnitudes for the Sobel test, from the saliency model and a local NumPy check"""

import os
import sys
from pathlib import Path

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import saliency  # noqa: E402

# width, height of each image
IMAGES = [(512, 12), (256, 9), (64, 5)]


def edge_map(luma):
    """Quarter-unit alpha-max-plus-beta-min Sobel magnitude, edges mirrored."""
    padded = np.pad(luma.astype(np.int64), 1, mode="symmetric")
    height, width = luma.shape

    def at(dy, dx):
        return padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]

    gx = at(-1, 1) + 2 * at(0, 1) + at(1, 1) - at(-1, -1) - 2 * at(0, -1) - at(1, -1)
    gy = at(1, -1) + 2 * at(1, 0) + at(1, 1) - at(-1, -1) - 2 * at(-1, 0) - at(-1, 1)
    big = np.maximum(np.abs(gx), np.abs(gy))
    small = np.minimum(np.abs(gx), np.abs(gy))
    return (30 * big + 15 * small) >> 3


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(3)
    rows, edges, sizes = [], [], []
    for index, (width, height) in enumerate(IMAGES):
        # Smooth ramps with steps and noise, plus a saturated corner
        y, x = np.mgrid[0:height, 0:width]
        luma = (x * 3 + y * 17) % 256
        luma = np.where((x // 16 + y // 3) % 2 == 0, luma, 255 - luma)
        luma = np.clip(luma + rng.integers(-20, 21, luma.shape), 0, 255)
        if index == 0:
            luma[:3, :8] = 255
            luma[3:6, :8] = 0
        # Take the model's values, and stop if the local formula disagrees with them
        expected = saliency.sobel_fixed(luma)
        if not np.array_equal(expected, edge_map(luma)):
            sys.exit(f"gen: image {index}: the saliency model and the local Sobel differ")
        print(f"gen: image {index}: {width}x{height}, largest edge {expected.max()}")
        # Send the mirrored line above and below the image
        for line in [0] + list(range(height)) + [height - 1]:
            rows.extend(int(v) for v in luma[line])
        edges.extend(int(v) for v in expected.reshape(-1))
        sizes.append((width << 16) | height)
    for name, words, digits in (("sobel_in.hex", rows, 2), ("sobel_expected.hex", edges, 4),
                                ("sobel_sizes.hex", sizes, 8)):
        with open(out / name, "w") as handle:
            handle.write(f"// {name}\n")
            handle.writelines(f"{w:0{digits}x}\n" for w in words)


if __name__ == "__main__":
    main()
