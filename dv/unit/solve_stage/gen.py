#!/usr/bin/env python3
"""Solve stage cases: memory image, maps, register set and expected warp slots."""

import argparse
import os
import random
import sys
import time

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import assembly  # noqa: E402
from amv_model import fpformat as fp  # noqa: E402
from amv_model import ldlt  # noqa: E402
from amv_model import microcode  # noqa: E402
from amv_model import regs  # noqa: E402

IMAGE = os.path.join(ROOT, "sw", "microcode", "assembly.hex")

# Scratch layout, byte offsets from the scratch base
AXI = regs.read_localparams(os.path.join(ROOT, "rtl", "include", "amv_axi.vh"))
BIN_BLOCK = AXI["AMV_SCR_BIN_BLOCK"]
WARP_AREA = AXI["AMV_SCR_WARP"]
WARP_SLOT = AXI["AMV_SCR_WARP_SLOT"]
WARP_PROBLEM = AXI["AMV_SCR_WARP_PROBLEM"]
WARP_ROWS = 112
BEAT_BYTES = 32
COORD_MAX = (1 << 14) - 1
SET_WORDS = regs.PARAMS["AMV_SET_W"] // 32
SHADOW_FIRST = regs.PARAMS["AMV_REG_SHADOW_FIRST"]
TOLERANCE = 0.5

# Grid of the grid and empty cases: 32x18, or 12x16 in the coverage form, whose band of 17 is
# still longer than the 14-cycle scalar product
GRID = (32, 18)
COVER_GRID = (12, 16)


def shadow_word(name):
    return (regs.PARAMS["AMV_REG_" + name] - SHADOW_FIRST) // 4


def random_bins(rng, columns, rows, step_x, step_y, counts):
    """One bin word per vertex; matches inside the cell with moderate disparity."""
    words = []
    for k in range(columns * rows):
        column, row = divmod(k, rows)
        count = rng.choice(counts)
        slots = rng.sample(range(4), count)
        word = 0
        for slot in slots:
            sx = min(int((column + rng.random()) * step_x * 4), COORD_MAX)
            sy = min(int((row + rng.random()) * step_y * 4), COORD_MAX)
            tx = min(max(sx + rng.randint(-120, 120), 0), COORD_MAX)
            ty = min(max(sy + rng.randint(-24, 24), 0), COORD_MAX)
            confidence = rng.randint(1, 255)
            entry = confidence << 56 | ty << 42 | tx << 28 | sy << 14 | sx
            word |= entry << (64 * slot)
        words.append(word)
    return words


def warp_column_beats(words, column, rows, fill):
    """Beats of one warp column, rows past h taken from fill."""
    lanes = list(fill)
    for row in range(rows):
        lanes[row] = words[column * rows + row]
    return [sum(lanes[beat * 8 + lane] << (32 * lane) for lane in range(8))
            for beat in range(WARP_ROWS // 8)]


def make_case(folder, rng, name, columns, rows, counts, prev, scene_cut, weights=None,
              bin_set=0, prev_slot=0, warp_slot=1, exact=True):
    start = time.time()
    step_x = 320.0 / columns if columns <= 64 else 1920.0 / columns
    step_y = 180.0 / rows if rows <= 36 else 1080.0 / rows
    recip = assembly.grid_recip_word(step_x, step_y)
    scratch = rng.randrange(1, 1 << 20) << 12
    vertices = columns * rows
    frame_regs = microcode.FrameRegisters(grid_recip=recip)
    if weights:
        for key, value in weights.items():
            setattr(frame_regs, key, value)

    dram = {}
    views = []
    maps = []
    for view in range(2):
        bins = random_bins(rng, columns, rows, step_x, step_y, counts)
        base = scratch + BIN_BLOCK * (2 * bin_set + view)
        for k, word in enumerate(bins):
            dram[base + BEAT_BYTES * k] = word
        saliency = np.array([rng.randint(0, 0xFFFF) for _ in range(vertices)])
        edge = np.array([rng.randint(0, 0x3FFF) for _ in range(vertices)])
        for k in range(vertices):
            maps.append((bin_set, view, k, int(saliency[k]), int(edge[k])))
        views.append((bins, saliency, edge))

    # Previous warp, small displacements
    previous = [[rng.randint(-6 << 12, 6 << 12) & 0xFFFF_FFFF for _ in range(vertices)]
                for _ in range(4)]
    if prev:
        for problem in range(4):
            base = scratch + WARP_AREA + WARP_SLOT * prev_slot + WARP_PROBLEM * problem
            for column in range(columns):
                fill = [rng.getrandbits(32) for _ in range(WARP_ROWS)]
                for beat, value in enumerate(warp_column_beats(previous[problem], column, rows, fill)):
                    dram[base + column * WARP_ROWS * 4 + beat * BEAT_BYTES] = value

    # Noise in the slot being written; padding rows must keep it
    noise = {}
    for problem in range(4):
        base = scratch + WARP_AREA + WARP_SLOT * warp_slot + WARP_PROBLEM * problem
        for column in range(columns):
            lanes = [rng.getrandbits(32) for _ in range(WARP_ROWS)]
            noise[(problem, column)] = lanes
            for beat in range(WARP_ROWS // 8):
                dram[base + column * WARP_ROWS * 4 + beat * BEAT_BYTES] = sum(
                    lanes[beat * 8 + lane] << (32 * lane) for lane in range(8))

    # Bit-accurate assembly and float64 reference of each problem, and the exact solve
    image = microcode.load_program(IMAGE)
    expected, reference, records, failed_any = [], [], [], False
    for problem in range(4):
        bins, saliency, edge = views[problem // 2]
        frame = assembly.AssemblyInput(
            grid_w=columns, grid_h=rows, grid_recip=recip, bins=bins, saliency=saliency,
            edge=edge, previous_words=np.array(previous[problem]) if prev else None,
            scene_cut=scene_cut)
        result = microcode.run_problem(frame, frame_regs, problem, program=image)
        system = ldlt.from_grid(result.records, rows)
        records.append(result.records)
        if exact:
            x, _, failed = ldlt.solve(system)
            failed = failed or result.overflow
            warp = [fp.to_fixed(word, 12, 32)[0] for word in x]
            try:
                ref = ldlt.reference_solve(system)
            except Exception:
                ref = np.zeros(vertices)
        else:
            # Skip the bit-accurate solve, which adds about 12 minutes at full size, and stop on
            # a reference that can't be formed, since the share is then all that is checked
            if result.overflow:
                raise SystemExit(f"case {name}: problem {problem} overflows in the assembly")
            ref = ldlt.reference_solve(system)
            if not np.all(np.isfinite(ref)):
                raise SystemExit(f"case {name}: problem {problem} has no finite float64 solution")
            warp, failed = None, False
        failed_any |= failed
        expected.append(warp)
        reference.append(ref)
        print(f"case {name}: problem {problem} assembled, {time.time() - start:.1f} s", flush=True)

    # Register set and frame record bits
    shadow = [0] * SET_WORDS
    shadow[shadow_word("GRID_SIZE")] = rows << 16 | columns
    shadow[shadow_word("GRID_RECIP")] = recip
    shadow[shadow_word("LAMBDA_T")] = frame_regs.lambda_t
    shadow[shadow_word("LAMBDA_PT")] = frame_regs.lambda_pt
    shadow[shadow_word("LAMBDA_SAL")] = frame_regs.lambda_sal
    shadow[shadow_word("LAMBDA_EDGE")] = frame_regs.lambda_edge
    shadow[shadow_word("ANCHOR")] = frame_regs.anchor

    prefix = os.path.join(folder, name)
    with open(prefix + ".dram", "w") as handle:
        for address in sorted(dram):
            handle.write(f"{address:010x} {dram[address]:064x}\n")
    with open(prefix + ".map", "w") as handle:
        for set_index, view, k, sal, edge_value in maps:
            handle.write(f"{set_index:x} {view:x} {k:04x} {sal:04x} {edge_value:04x}\n")
    with open(prefix + ".set", "w") as handle:
        handle.writelines(f"{word:08x}\n" for word in shadow)

    # Expected slot words: warp rows, then the noise left in the padding rows
    with open(prefix + ".exp", "w") as handle:
        for problem in range(4):
            for column in range(columns):
                for row in range(WARP_ROWS):
                    if row < rows and expected[problem] is not None:
                        value = expected[problem][column * rows + row]
                    else:
                        value = noise[(problem, column)][row]
                    handle.write(f"{value:08x}\n")
    with open(prefix + ".ref", "w") as handle:
        for problem in range(4):
            for value in reference[problem]:
                fixed = int(round(float(value) * 4096.0))
                fixed = max(min(fixed, (1 << 31) - 1), -(1 << 31))
                handle.write(f"{fixed & 0xFFFF_FFFF:08x}\n")
    with open(prefix + ".asm", "w") as handle:
        for problem in range(4):
            handle.writelines(f"{microcode.record_words(record):048x}\n"
                              for record in records[problem])
    with open(prefix + ".meta", "w") as handle:
        fields = [columns, rows, bin_set, int(prev), prev_slot, warp_slot, int(scene_cut),
                  scratch >> 12, int(failed_any), int(exact), len(dram), len(maps)]
        handle.write(" ".join(str(value) for value in fields) + "\n")

    # Model share against the float64 solve of the same words
    if exact and not failed_any:
        shares = []
        for problem in range(4):
            words = [fp.from_fixed(fp.signed(w, 32), 12)[0] for w in expected[problem]]
            comparison = ldlt.compare(words, reference[problem], rows, TOLERANCE)
            shares.append(f"{comparison.share * 100:.2f}%")
        share_text = ", model within 0.5 pixel " + " ".join(shares)
    else:
        share_text = ""
    print(f"case {name}: {columns}x{rows}, band {rows + 1}, previous warp "
          f"{'present' if prev else 'absent'}, scene cut {int(scene_cut)}, "
          f"failed {int(failed_any)}{share_text}, {time.time() - start:.1f} s", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--full", action="store_true",
                        help="192x108 at the four-point cap, without the bit-accurate solve")
    parser.add_argument("--cover", action="store_true",
                        help="the grid and empty cases on a smaller grid, for the coverage run")
    args = parser.parse_args()
    columns, rows = COVER_GRID if args.cover else GRID
    os.makedirs(args.folder, exist_ok=True)
    rng = random.Random(11)

    image = microcode.load_program(IMAGE)
    with open(os.path.join(args.folder, "program.hex"), "w") as handle:
        handle.writelines(f"{value:016x}\n" for value in image)

    if args.full:
        cases = ["full"]
        make_case(args.folder, rng, "full", 192, 108, [4], True, False, exact=False,
                  bin_set=1, prev_slot=2, warp_slot=0)
    else:
        cases = ["grid", "small", "empty", "pivot", "after"]
        make_case(args.folder, rng, "grid", columns, rows, [0, 1, 2, 3, 4], True, False,
                  bin_set=0, prev_slot=0, warp_slot=1)
        make_case(args.folder, rng, "small", 8, 6, [0, 1, 2, 3, 4], False, False,
                  bin_set=1, prev_slot=1, warp_slot=2)
        make_case(args.folder, rng, "empty", columns, rows, [0], False, True,
                  bin_set=0, prev_slot=1, warp_slot=0)
        make_case(args.folder, rng, "pivot", 8, 6, [0, 1, 2], True, False,
                  weights={"lambda_sal": 0x9BA0_0000}, bin_set=1, prev_slot=2, warp_slot=1)
        make_case(args.folder, rng, "after", 16, 12, [2, 3, 4], True, True,
                  bin_set=1, prev_slot=1, warp_slot=2)
    with open(os.path.join(args.folder, "cases.txt"), "w") as handle:
        handle.write("\n".join(cases) + "\n")


if __name__ == "__main__":
    main()
