#!/usr/bin/env python3
"""Stimulus and expected splat jobs for the warp interpolation test."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from amv_model import warp_interp  # noqa: E402
from amv_model.warp_interp import WarpConfig  # noqa: E402

SEED = 7
SCRATCH = 0x0123450


def fixed(value, frac):
    return int(round(value * (1 << frac)))


def config(width, height, grid_w, grid_h, positions, sources, baseline,
           scale_x, scale_y, margin, slot):
    padded = list(positions) + [0.0] * (9 - len(positions))
    padded_sources = list(sources) + [0] * (9 - len(sources))
    return WarpConfig(
        width=width, height=height, grid_cols=grid_w, grid_rows=grid_h,
        recip_x=min(fixed((grid_w - 1) / width, 16), 0xFFFF),
        recip_y=min(fixed((grid_h - 1) / height, 16), 0xFFFF),
        views=len(positions), baseline=fixed(baseline, 12),
        positions=[fixed(p, 12) for p in padded], sources=padded_sources,
        step_x=fixed(scale_x, 12), step_y=fixed(scale_y, 12),
        margin=margin, scratch=SCRATCH << 12, slot=slot)


def random_warp(rng, grid_w, grid_h, spread, wild=0):
    """Displacement words [problem][column, row], smooth plus noise."""
    warp = np.zeros((4, grid_w, grid_h), dtype=np.int64)
    cols = np.linspace(-1.0, 1.0, grid_w)[:, None]
    rows = np.linspace(-1.0, 1.0, grid_h)[None, :]
    for problem in range(4):
        tilt = rng.uniform(-spread, spread, size=2)
        field = tilt[0] * cols + tilt[1] * rows
        field = field + rng.uniform(-spread / 4, spread / 4, size=(grid_w, grid_h))
        warp[problem] = np.round(field * 4096).astype(np.int64)
    for _ in range(wild):
        problem, column, row = rng.integers(4), rng.integers(grid_w), rng.integers(grid_h)
        warp[problem, column, row] = int(rng.choice([1, -1])) * int(rng.integers(1 << 23, 1 << 30))
    return warp & 0xFFFF_FFFF


def write_case(out, index, case, rng):
    cfg = case["cfg"]
    stored = case["stored"]
    valid = case["valid"]

    # The stored warp may be of another grid size than the frame
    stored_cfg = WarpConfig(**{**cfg.__dict__, "grid_cols": stored.shape[1],
                               "grid_rows": stored.shape[2]})
    memory = warp_interp.warp_memory(stored_cfg, stored)
    error_beats = sorted(warp_interp.warp_region(cfg, problem) + 448 * column + 32 * beat
                         for problem, column, beat in case.get("errors", []))
    errors = [read for read, (address, *_rest) in enumerate(warp_interp.fetch_reads(cfg))
              if address in error_beats]

    left = rng.integers(0, 1 << 30, size=(cfg.height, cfg.width), dtype=np.int64)
    right = rng.integers(0, 1 << 30, size=(cfg.height, cfg.width), dtype=np.int64)
    jobs = warp_interp.interpolate(cfg, stored if valid else None, left, right,
                                   errors=errors, valid=valid)

    with open(out / f"case{index}_cfg.hex", "w") as f:
        for word in cfg.register_set():
            f.write(f"{word:08x}\n")
        f.write(f"{cfg.slot:x}\n{int(valid):x}\n{SCRATCH:07x}\n")
        f.write(f"{case.get('reset_after', 0):x}\n{len(error_beats):x}\n")
        for address in error_beats:
            f.write(f"{address:010x}\n")
        words = [(address + 4 * word, (data >> (32 * word)) & 0xFFFF_FFFF)
                 for address, data in sorted(memory.items()) for word in range(8)]
        f.write(f"{len(words):x}\n")
        for address, value in words:
            f.write(f"{address:010x} {value:08x}\n")
    with open(out / f"case{index}_tex.hex", "w") as f:
        f.write(f"{cfg.height * 2 * cfg.width:x}\n")
        for row in range(cfg.height):
            for pixel in list(left[row]) + list(right[row]):
                f.write(f"{int(pixel):08x}\n")
    for unit in range(4):
        with open(out / f"case{index}_unit{unit}.hex", "w") as f:
            f.write(f"{len(jobs[unit]):x}\n")
            for job in jobs[unit]:
                f.write(f"{job.encode():035x}\n")
    total = sum(len(unit_jobs) for unit_jobs in jobs)
    print(f"gen: case {index} {case['name']}: {cfg.width}x{cfg.height}, "
          f"{len(errors)} error reads, {total} jobs")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    spread = [-0.5, -0.25, 0.0, 0.25, 0.4, 0.6, 0.75, 1.0, 1.5]
    both = [0, 0, 0, 0, 0, 1, 1, 1, 1]
    cases = []

    # Nine views from both sources
    cases.append(dict(name="warp", valid=True, stored=random_warp(rng, 9, 5, 6.0),
                      cfg=config(64, 32, 9, 5, spread, both, 1.0, 2.0, 2.0, 8, 1)))

    # No complete warp yet
    cases.append(dict(name="absent", valid=False, stored=random_warp(rng, 9, 5, 6.0),
                      cfg=config(64, 32, 9, 5, spread[:5], [0, 0, 1, 1, 1], 1.0, 2.0, 2.0, 8, 0)))

    # A warp of another grid size counts as absent
    cases.append(dict(name="other_grid", valid=False, stored=random_warp(rng, 12, 7, 6.0),
                      cfg=config(64, 32, 9, 5, spread, both, 1.0, 2.0, 2.0, 8, 2)))

    # Views extrapolated to twice the baseline, with clamped words
    positions = [-0.5, 0.0, 0.25, 1.0, 0.75, 1.0, 1.5]
    cases.append(dict(name="twice_baseline", valid=True,
                      stored=random_warp(rng, 9, 5, 40.0, wild=6),
                      cfg=config(64, 32, 9, 5, positions, [0, 0, 0, 0, 1, 1, 1], 2.0, 2.0, 2.0, 8, 2)))

    # Cells smaller than a source row, straddled beats and error responses
    cases.append(dict(name="small_cells", valid=True, stored=random_warp(rng, 33, 40, 3.0),
                      errors=[(0, 3, 0), (3, 17, 2), (1, 32, 4)],
                      cfg=config(70, 32, 33, 40, [0.1, 0.9, 0.3], [0, 1, 0], 1.0, 1.5, 1.25, 20, 0)))

    # Core reset in the middle of a row, then the whole frame again
    cases.append(dict(name="reset", valid=True, stored=random_warp(rng, 9, 5, 6.0), reset_after=2500,
                      cfg=config(64, 32, 9, 5, spread, both, 1.0, 2.0, 2.0, 8, 1)))

    for index, case in enumerate(cases):
        write_case(out, index, case, rng)
    with open(out / "cases.hex", "w") as f:
        f.write(f"{len(cases):x}\n")
    print(f"gen: {len(cases)} cases written to {out}")


if __name__ == "__main__":
    main()
