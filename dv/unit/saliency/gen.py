#!/usr/bin/env python3
"""Analysis stream, expected map writes and float64 references for the saliency test"""

import os
import sys
from pathlib import Path

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import hexfile, saliency  # noqa: E402

SEED = 11

# Name, small, SX, SY, columns, rows, GSX, GSY: a 320x180 view at 256x144, and 1080p at 512x288
CASES = [
    ("small", True, 5120, 5120, 33, 19, 2560, 2560),
    ("large", False, 15360, 15360, 192, 108, 2560, 2560),
]


def float_samples(rgb8, cfg):
    """Saliency samples from NumPy's FFT, in map codes, vertex order c h + r."""
    width, height = cfg.size
    length = cfg.layout[2]

    # S is 256 times the saliency relative to the stripe mean, 256 N times the squared magnitude
    raw = saliency.saliency_raw(rgb8) * 256.0 * width * length
    smooth = saliency.box_filter(raw) / saliency.SALIENCY_UNIT
    values = saliency.sample_grid(smooth, cfg.grid_cols, cfg.grid_rows,
                                  (cfg.grid_step_x / 256, cfg.grid_step_y / 256),
                                  (cfg.step_x / 4096, cfg.step_y / 4096))
    return np.clip(values * saliency.MAP_ONE, 0, saliency.MAP_MAX)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    for name, small, step_x, step_y, cols, rows, grid_x, grid_y in CASES:
        folder = out / name
        cfg = saliency.SaliencyConfig(small, step_x, step_y, cols, rows, grid_x, grid_y)

        # Write the stream and the bit-accurate writes of both views
        results = saliency.write_saliency_files(folder, SEED, cfg)
        _, words = hexfile.read_words(folder / "apix.hex")
        views = saliency.apix_views(words, cfg)

        # Compare the model with NumPy's FFT before the design sees it
        for view, ((rgb8, _), result) in enumerate(zip(views, results)):
            reference = float_samples(rgb8, cfg)
            hexfile.write_words(folder / f"float_{view}.hex",
                                np.rint(reference).astype(np.int64).tolist(),
                                "float64 saliency sample per vertex c h + r", 16)
            error = np.abs(result.map_saliency.reshape(-1) - reference)
            print(f"gen: {name} view {view}: model against NumPy, largest "
                  f"{error.max():.1f} codes, median {np.median(error):.1f}")
        registers = cfg.registers()
        hexfile.write_words(folder / "config.hex",
                            [int(small), step_x, step_y, cols, rows, grid_x, grid_y],
                            "small, SX, SY, columns, rows, GSX, GSY", 16)
        print(f"gen: {name}: IN_FORMAT {registers['IN_FORMAT']:#x}, {cols}x{rows} vertices")


if __name__ == "__main__":
    main()
