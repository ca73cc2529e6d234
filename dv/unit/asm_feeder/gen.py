#!/usr/bin/env python3
"""Stimulus and expected FIFO words for the assembly feeder test."""

import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import assembly  # noqa: E402
from amv_model import fpformat  # noqa: E402
from amv_model import microcode  # noqa: E402

SEED = 1

# Scratch layout, byte offsets from the scratch base
BIN_BLOCK = 0xA_2000
WARP_AREA = 0x270_0000
WARP_SLOT = 0x5_4000
WARP_PROBLEM = 0x1_5000
WARP_ROWS = 112
BEAT_BYTES = 32
COORD_MAX = (1 << 14) - 1


def random_word(rng):
    """A nonzero solver word of moderate size."""
    return (rng.randint(0, 1) << 31 | rng.randint(10, 40) << 24
            | 1 << 23 | rng.randint(0, (1 << 23) - 1))


def random_bins(rng, columns, rows, step_x, step_y, full):
    """One bin word per vertex, entries in random slots."""
    words = []
    for k in range(columns * rows):
        column, row = divmod(k, rows)
        count = 4 if full else rng.choice([0, 0, 1, 2, 3, 4, 4])
        slots = rng.sample(range(4), count)
        entries = [(0, 0, 0, 0, 0)] * 4
        for slot in slots:
            # mostly inside the cell, sometimes outside to hit the clamp
            if rng.random() < 0.85:
                sx = int(((column + rng.random()) * step_x) * 4)
                sy = int(((row + rng.random()) * step_y) * 4)
            else:
                sx = rng.randint(0, COORD_MAX)
                sy = rng.randint(0, COORD_MAX)
            sx = min(max(sx, 0), COORD_MAX)
            sy = min(max(sy, 0), COORD_MAX)
            tx = min(max(sx + rng.randint(-400, 400), 0), COORD_MAX)
            ty = min(max(sy + rng.randint(-60, 60), 0), COORD_MAX)
            confidence = rng.randint(1, 255)
            entries[slot] = (sx, sy, tx, ty, confidence)
        word = 0
        for index, (sx, sy, tx, ty, confidence) in enumerate(entries):
            entry = confidence << 56 | ty << 42 | tx << 28 | sy << 14 | sx
            if confidence == 0 and rng.random() < 0.5:
                # an empty entry may carry stale coordinates
                entry = rng.getrandbits(56)
            word |= entry << (64 * index)
        words.append(word)
    return words


def random_samples(rng, count):
    values = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.05:
            values.append(0)
        elif pick < 0.1:
            values.append(0xFFFF)
        else:
            values.append(rng.randint(0, 0xFFFF))
    return values


def random_warp(rng, count):
    return [rng.randint(-40 << 12, 40 << 12) & 0xFFFF_FFFF for _ in range(count)]


def put_warp(dram, base, columns, rows, words, rng):
    """Warp words at 4 (112 c + r), padding rows filled with noise."""
    for column in range(columns):
        lanes = [rng.getrandbits(32) for _ in range(WARP_ROWS)]
        for row in range(rows):
            lanes[row] = words[column * rows + row]
        for beat in range(WARP_ROWS // 8):
            value = 0
            for lane in range(8):
                value |= lanes[beat * 8 + lane] << (32 * lane)
            dram[base + column * WARP_ROWS * 4 + beat * BEAT_BYTES] = value


def write_hex(path, values, digits):
    with open(path, "w") as handle:
        handle.writelines(f"{value:0{digits}x}\n" for value in values)


def make_case(folder, rng, name, columns, rows, prev, scene_cut, bin_set, slot,
              full=False):
    """Write one case. prev is 'present', 'absent' or 'other' (a warp of
    another grid). Returns the grid height and each core's expected
    configuration and data words."""
    step_x = rng.choice([10.0, 10.5, 20.0, 7.25])
    step_y = rng.choice([10.0, 12.5, 9.75])
    recip = assembly.grid_recip_word(step_x, step_y)
    scratch = rng.randrange(0, 1 << 28) << 12
    vertices = columns * rows
    regs = microcode.FrameRegisters(
        lambda_t=random_word(rng), lambda_pt=random_word(rng),
        lambda_sal=random_word(rng), lambda_edge=random_word(rng),
        anchor=random_word(rng), grid_recip=recip)

    dram = {}
    maps = []
    views = []
    for view in range(2):
        bins = random_bins(rng, columns, rows, step_x, step_y, full)
        base = scratch + BIN_BLOCK * (2 * bin_set + view)
        for k, word in enumerate(bins):
            dram[base + BEAT_BYTES * k] = word
        saliency = random_samples(rng, vertices)
        edge = random_samples(rng, vertices)
        for k in range(vertices):
            maps.append((bin_set, view, k, saliency[k], edge[k]))
            # the other set holds noise that must never be read
            maps.append((1 - bin_set, view, k, rng.getrandbits(16), rng.getrandbits(16)))
        views.append((bins, saliency, edge))

    # Previous warp of all four problems
    warps = [random_warp(rng, vertices) for _ in range(4)]
    if prev != "absent":
        for problem in range(4):
            base = scratch + WARP_AREA + WARP_SLOT * slot + WARP_PROBLEM * problem
            if prev == "present":
                put_warp(dram, base, columns, rows, warps[problem], rng)
            else:
                other_rows = rows + 3
                put_warp(dram, base, columns + 1, other_rows,
                         random_warp(rng, (columns + 1) * other_rows), rng)

    # Expected words from the model's feeder
    expected = []
    for core in range(2):
        bins, saliency, edge = views[core]
        config_words, data_words = [], []
        for axis in range(2):
            problem = 2 * core + axis
            frame = assembly.AssemblyInput(
                grid_w=columns, grid_h=rows, grid_recip=recip, bins=bins,
                saliency=saliency, edge=edge,
                previous_words=warps[problem] if prev == "present" else None,
                scene_cut=scene_cut)
            config, data = microcode.feed(frame, regs, problem)
            config_words += config
            data_words += [tag << 32 | word for tag, word in data]
        expected.append((config_words, data_words))

    prefix = os.path.join(folder, name)
    with open(prefix + ".dram", "w") as handle:
        for address in sorted(dram):
            handle.write(f"{address:010x} {dram[address]:064x}\n")
    with open(prefix + ".map", "w") as handle:
        for set_index, view, k, sal, edge_value in maps:
            handle.write(f"{set_index:x} {view:x} {k:04x} {sal:04x} {edge_value:04x}\n")
    for core in range(2):
        write_hex(f"{prefix}.cfg{core}", expected[core][0], 8)
        write_hex(f"{prefix}.data{core}", expected[core][1], 9)
    with open(prefix + ".meta", "w") as handle:
        fields = [columns, rows, recip, int(scene_cut), bin_set,
                  int(prev == "present"), slot, scratch, regs.lambda_t,
                  regs.lambda_pt, regs.lambda_sal, regs.lambda_edge, regs.anchor,
                  len(dram), len(maps), len(expected[0][0]), len(expected[0][1]),
                  len(expected[1][0]), len(expected[1][1])]
        handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
    matches = sum(microcode.match_count(views[core][0], columns, rows) for core in range(2))
    print(f"case {name}: {columns}x{rows} grid, previous warp {prev}, "
          f"{matches} matches, {len(expected[0][1]) + len(expected[1][1])} data words")
    return rows, expected


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)
    make_case(folder, rng, "base", 7, 5, "present", False, 0, 1)
    make_case(folder, rng, "absent", 6, 9, "absent", True, 1, 0)
    make_case(folder, rng, "other", 5, 4, "other", False, 0, 2)
    make_case(folder, rng, "tall", 3, 108, "present", False, 1, 2)
    make_case(folder, rng, "small", 2, 2, "present", False, 0, 0)
    make_case(folder, rng, "wide", 40, 7, "present", True, 1, 1)
    make_case(folder, rng, "full", 12, 10, "present", False, 0, 1, full=True)


if __name__ == "__main__":
    main()
