#!/usr/bin/env python3
"""Stimulus and expected records for the assembly core test."""

import os
import random
import subprocess
import sys
from fractions import Fraction

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import fpformat  # noqa: E402
from amv_model import microcode  # noqa: E402

IMAGE = os.path.join(ROOT, "sw", "microcode", "assembly.hex")
SOURCE = os.path.join(ROOT, "sw", "microcode", "assembly.asm")
ASSEMBLER = os.path.join(ROOT, "sw", "microcode", "amv_asm.py")
FORWARD_SOURCE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "forward.asm")
END_TAG = 4
OVERFLOW_SCALE = 1 << 22
SEED = 1


def word(value):
    return fpformat.pack(Fraction(value))[0]


def config_words(scene_cut, edge_on_rows, npts, vertices):
    edge = word(1000)
    return [
        fpformat.ZERO if scene_cut else word(Fraction(1, 50)),
        word(1),
        word(10),
        edge if edge_on_rows else fpformat.ZERO,
        fpformat.ZERO if edge_on_rows else edge,
        word(Fraction(1, 1024)),
        word(npts),
        word(vertices),
        fpformat.ZERO,
        word(1),
        word(2),
        word(Fraction(1, 1 << 17)),
        word(128),
    ]


def random_fraction(rng, low, high):
    return Fraction(rng.randint(int(low * 4096), int(high * 4096)), 4096)


def vertex_words(rng, column, row, columns, rows, records, edge_on_rows, scale=1):
    inside = row < rows - 1 and column < columns - 1
    sal = random_fraction(rng, 0, 1) ** 2 * scale
    edge = random_fraction(rng, 0, 1) ** 2 * scale
    edge_present = row < rows - 1 if edge_on_rows else column < columns - 1
    header = [
        word(sal) if row < rows - 1 else fpformat.ZERO,
        word(sal) if column < columns - 1 else fpformat.ZERO,
        word(edge) if edge_present else fpformat.ZERO,
        word(random_fraction(rng, -6, 6) * scale),
    ]
    body = []
    count = records if inside else 0
    for _ in range(count):
        body += [word(random_fraction(rng, 0, 1) * scale) for _ in range(4)]
        body.append(word(random_fraction(rng, -8, 8) * scale))
    if not body:
        body = [fpformat.ZERO] * 5
    tag = len(body) // 5 - 1
    return [(value, tag) for value in header + body], count


def problem(rng, columns, rows, scene_cut, edge_on_rows, records_of, scale=1):
    data = []
    npts = 0
    for column in range(columns):
        for row in range(rows):
            words, count = vertex_words(rng, column, row, columns, rows,
                                        records_of(column, row), edge_on_rows, scale)
            data += words
            npts += count
    data.append((fpformat.ZERO, END_TAG))
    config = config_words(scene_cut, edge_on_rows, npts, columns * rows)
    return config, data


def read_image(path=IMAGE):
    with open(path) as handle:
        lines = [line.strip() for line in handle if not line.startswith("//")]
    return [int(line, 16) for line in lines if line]


def write_case(folder, name, rows, image, config, data):
    records, overflow = microcode.run_program(image, rows, config, data)
    with open(os.path.join(folder, f"{name}.cfg"), "w") as handle:
        handle.writelines(f"{value:08x}\n" for value in config)
    with open(os.path.join(folder, f"{name}.data"), "w") as handle:
        handle.writelines(f"{tag << 32 | value:09x}\n" for value, tag in data)
    with open(os.path.join(folder, f"{name}.exp"), "w") as handle:
        for record in records:
            packed = 0
            for index, value in enumerate(record):
                packed |= value << (32 * index)
            handle.write(f"{packed:048x}\n")
    with open(os.path.join(folder, f"{name}.meta"), "w") as handle:
        handle.write(f"{rows} {len(config)} {len(data)} {len(records)} {int(overflow)}\n")
    print(f"case {name}: {len(records)} records, {len(data)} data words, overflow {int(overflow)}")
    return overflow


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)

    # The committed image must match a fresh assembly of the source
    subprocess.run([sys.executable, ASSEMBLER, SOURCE, "--check", IMAGE], check=True)
    image = read_image()
    with open(os.path.join(folder, "program.hex"), "w") as handle:
        handle.writelines(f"{value:016x}\n" for value in image)

    # Random match counts, x and y problems, a scene cut and an empty frame
    cases = [
        ("random_x", 7, 5, False, True, lambda c, r: rng.randint(0, 4)),
        ("random_y", 5, 9, False, False, lambda c, r: rng.randint(0, 4)),
        ("scene_cut", 6, 4, True, True, lambda c, r: rng.randint(0, 4)),
        ("no_match", 4, 3, True, False, lambda c, r: 0),
        ("tall", 3, 108, False, True, lambda c, r: rng.randint(0, 2)),
    ]
    for name, columns, rows, cut, edge_rows, records_of in cases:
        config, data = problem(rng, columns, rows, cut, edge_rows, records_of)
        write_case(folder, name, rows, image, config, data)

    # Four records at every vertex, for the cycle count
    config, data = [], []
    columns, rows = 16, 12
    for column in range(columns):
        for row in range(rows):
            words, _ = vertex_words(rng, column, row, columns + 1, rows + 1, 4, True)
            data += words
    data.append((fpformat.ZERO, END_TAG))
    config = config_words(False, True, 4 * columns * rows, columns * rows)
    write_case(folder, "cap", rows, image, config, data)

    # Scale every input by 2^22 so that products and sums pass 2^40
    config, data = problem(rng, 4, 5, False, True, lambda c, r: rng.randint(1, 3), OVERFLOW_SCALE)
    overflow = write_case(folder, "overflow", 5, image, config, data)
    if not overflow:
        sys.exit("case overflow: the model sets no overflow flag")

    # Matrix loads right behind stores, with a program of their own
    forward_hex = os.path.join(folder, "forward.hex")
    subprocess.run([sys.executable, ASSEMBLER, FORWARD_SOURCE, "-o", forward_hex], check=True)
    forward_image = read_image(forward_hex)
    with open(os.path.join(folder, "forward_program.hex"), "w") as handle:
        handle.writelines(f"{value:016x}\n" for value in forward_image)
    config = [word(Fraction(3, 4)), word(-5), word(Fraction(1, 3)), fpformat.ZERO]
    data = [(word(Fraction(-7, 8)), 0)]
    write_case(folder, "forward", 4, forward_image, config, data)


if __name__ == "__main__":
    main()
