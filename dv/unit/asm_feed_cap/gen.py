#!/usr/bin/env python3
"""Feeder and two assembly cores at the four-point cap: stimulus and records."""

import os
import random
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "asm_feeder"))

from amv_model import microcode  # noqa: E402
import gen as feeder_gen  # noqa: E402

IMAGE = os.path.join(ROOT, "sw", "microcode", "assembly.hex")
SOURCE = os.path.join(ROOT, "sw", "microcode", "assembly.asm")
ASSEMBLER = os.path.join(ROOT, "sw", "microcode", "amv_asm.py")
SEED = 7
END_TAG = 4


def split_problems(words):
    """Cut a core's data words at its end words, one list per problem."""
    problems, current = [], []
    for value in words:
        current.append((value >> 32, value & 0xFFFF_FFFF))
        if value >> 32 == END_TAG:
            problems.append(current)
            current = []
    return problems


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)

    # The committed image must match a fresh assembly of the source
    subprocess.run([sys.executable, ASSEMBLER, SOURCE, "--check", IMAGE], check=True)
    image = microcode.load_program(IMAGE)
    with open(os.path.join(folder, "program.hex"), "w") as handle:
        handle.writelines(f"{value:016x}\n" for value in image)

    rows, expected = feeder_gen.make_case(folder, rng, "cap", 16, 12, "present", False, 0, 1,
                                          full=True)

    # Records of each core from the instruction-set simulator
    for core in range(2):
        config, data = expected[core]
        records = []
        for problem, words in enumerate(split_problems(data)):
            result = microcode.AssemblyCore(image).run(rows, config[13 * problem:13 * (problem + 1)],
                                                       words)
            if result.overflow:
                raise SystemExit(f"core {core} problem {problem} overflows")
            records += [microcode.record_words(record) for record in result.records]
        feeder_gen.write_hex(os.path.join(folder, f"cap.rec{core}"), records, 48)
        print(f"core {core}: {len(records)} records")


if __name__ == "__main__":
    main()
