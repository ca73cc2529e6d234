#!/usr/bin/env python3
"""Stimulus and expected codes for the normalizer, from the rules in doc/render.rst."""

import math
import pathlib
import random
import sys

WSUM_W = 24
VSUM_W = 34
SUB_W = 58
CODE_MAX = 1023
ZERO_CODE = 0x155
RECORDS = 3000
PANEL_W = 40
RECIP = [round(65536 * 64 / (64 + i)) for i in range(65)]


def recip(weight):
    top = weight.bit_length() - 1
    mant = weight << (15 - top) if top <= 15 else weight >> (top - 15)
    index = (mant >> 9) - 64
    frac = mant & 511
    return RECIP[index] - (((RECIP[index] - RECIP[index + 1]) * frac) >> 9)


def code(weight, value):
    if weight == 0:
        return ZERO_CODE
    top = weight.bit_length() - 1
    rounded = (value * recip(weight) + (1 << (15 + top))) >> (16 + top)
    return min(rounded, CODE_MAX)


def random_sums(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return 0, rng.randrange(1 << 10)
    if kind == 1:
        weight = rng.randrange(1, 64)
    elif kind == 2:
        weight = (1 << WSUM_W) - 1 - rng.randrange(16)
    else:
        weight = rng.randrange(1, 1 << rng.randrange(8, WSUM_W + 1))
    target = rng.choice([0, CODE_MAX, rng.randrange(CODE_MAX + 1)])
    value = weight * target + rng.randrange(-weight, weight + 1) // 2
    value = max(0, min(value, weight * CODE_MAX, (1 << VSUM_W) - 1))
    return weight, value


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(7)
    stimulus = []
    expected = []
    for index in range(RECORDS):
        pixel = index % PANEL_W
        sof = int(index % (PANEL_W * 25) == 0)
        eol = int(pixel == PANEL_W - 1)
        word = (eol << 175) | (sof << 174)
        codes = []
        for channel in range(3):
            weight, value = random_sums(rng)
            word |= (weight | (value << WSUM_W)) << (channel * SUB_W)
            codes.append(code(weight, value))
        stimulus.append(f"{word:044x}")
        pixel_word = (codes[0] << 20) | (codes[1] << 10) | codes[2]
        expected.append(f"{(eol << 33) | (sof << 32) | pixel_word:09x}")
    (out / "stimulus.hex").write_text("\n".join(stimulus) + "\n")
    (out / "expected.hex").write_text("\n".join(expected) + "\n")
    print(f"normalize: wrote {RECORDS} pixels to {out}")


if __name__ == "__main__":
    main()
