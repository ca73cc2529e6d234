#!/usr/bin/env python3
"""Map lines and expected vertex writes for the grid sampler test"""

import os
import sys
from pathlib import Path

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import hexfile, saliency  # noqa: E402

SEED = 7
SUM_MAX = (1 << 27) - 1
EDGE_MAX = 5737

# small, SX, SY, columns, rows, GSX, GSY
CASES = [
    (True, 5120, 5120, 33, 19, 2560, 2560),
    (False, 15360, 15360, 192, 108, 2560, 2560),
    (True, 4096, 4096, 60, 100, 1100, 300),
]


def case_maps(rng, cfg):
    width, height = cfg.size
    ys, xs = np.mgrid[0:height, 0:width]
    smooth = (1 << 18) * (1.2 + np.sin(xs / 7.0) * np.cos(ys / 5.0))
    sums = np.clip(smooth + rng.integers(-(1 << 16), 1 << 16, (height, width)), 0, SUM_MAX)
    sums[rng.random((height, width)) < 0.01] = SUM_MAX
    edges = rng.integers(0, EDGE_MAX + 1, (height, width))
    return sums.astype(np.int64), edges


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    stream, writes, config = [], [], []
    for small, step_x, step_y, cols, rows, grid_x, grid_y in CASES:
        cfg = saliency.SaliencyConfig(small, step_x, step_y, cols, rows, grid_x, grid_y)
        sums, edges = case_maps(rng, cfg)
        sample_sum = saliency.sample_fixed(sums, cfg)
        sample_edge = saliency.sample_fixed(edges, cfg)
        map_saliency = np.minimum((sample_sum * saliency.SALIENCY_SCALE) >> 20, saliency.MAP_MAX)
        map_edge = np.minimum(saliency.EDGE_SCALE * sample_edge, saliency.MAP_MAX)
        stream += (sums.reshape(-1) << 13 | edges.reshape(-1)).tolist()
        writes += [(c * rows + r) << 32 | int(map_edge[c, r]) << 16 | int(map_saliency[c, r])
                   for r in range(rows) for c in range(cols)]
        config += [int(small), step_x, step_y, cols, rows, grid_x, grid_y]
        print(f"gen: {cfg.size[0]}x{cfg.size[1]}, grid {cols}x{rows}, "
              f"saturated saliency {int((map_saliency == saliency.MAP_MAX).sum())}")
    hexfile.write_words(out / "grid_in.hex", stream, "sum[26:0] edge[12:0]", 40)
    hexfile.write_words(out / "grid_writes.hex", writes, "vertex edge saliency", 47)
    hexfile.write_words(out / "grid_cases.hex", config,
                        "small, SX, SY, columns, rows, GSX, GSY per case", 16)
    print(f"gen: {len(stream)} pixels, {len(writes)} writes in {len(CASES)} cases")


if __name__ == "__main__":
    main()
