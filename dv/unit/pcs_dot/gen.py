#!/usr/bin/env python3
"""Stimulus and expected results for the fused scalar product test."""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from amv_model import fpformat as fp  # noqa: E402

SEED = 1
LANES = 112
COUNT = 3000


def word(sign, exp, man):
    return (sign << 31) | (exp << 24) | man


def random_word(rng, low=0, high=63, zero_share=0.05):
    if rng.random() < zero_share:
        return fp.ZERO | (rng.getrandbits(1) << 31)
    return word(rng.getrandbits(1), rng.randint(low, high), (1 << 23) | rng.getrandbits(23))


def make_case(rng, kind):
    a = [fp.ZERO] * LANES
    b = [fp.ZERO] * LANES
    negate = [rng.getrandbits(1) for _ in range(LANES)]
    addend = random_word(rng)
    terms_en = 1 if rng.random() > 0.05 else 0
    if kind == "random":
        centre = rng.randint(10, 50)
        for lane in range(LANES):
            a[lane] = random_word(rng, max(0, centre - 12), min(63, centre + 12))
            b[lane] = random_word(rng, max(0, 47 - 12), min(63, 47 + 12))
        addend = random_word(rng, max(0, centre - 10), min(63, centre + 10))
    elif kind == "sparse":
        for _ in range(rng.randint(0, 4)):
            lane = rng.randrange(LANES)
            a[lane] = random_word(rng)
            b[lane] = random_word(rng)
    elif kind == "cancel":
        # equal products of opposite sign leave only the small terms
        for lane in range(0, LANES - 1, 2):
            a[lane] = random_word(rng, 30, 50, 0)
            b[lane] = random_word(rng, 30, 50, 0)
            a[lane + 1], b[lane + 1] = a[lane], b[lane]
            negate[lane + 1] = negate[lane] ^ 1
        a[LANES - 1] = random_word(rng, 0, 20, 0)
        b[LANES - 1] = random_word(rng, 0, 30, 0)
        addend = random_word(rng, 0, 40)
    elif kind == "huge":
        # terms near 2^47 and above it: saturation, term overflow, sums past 96 bits
        sign = rng.getrandbits(1)
        for lane in range(LANES):
            a[lane] = word(0, rng.randint(55, 63), (1 << 23) | rng.getrandbits(23))
            b[lane] = word(0, rng.randint(35, 40), (1 << 23) | rng.getrandbits(23))
            negate[lane] = sign if rng.random() < 0.9 else sign ^ 1
    elif kind == "tiny":
        for lane in range(LANES):
            a[lane] = random_word(rng, 0, 15)
            b[lane] = random_word(rng, 0, 15)
        addend = random_word(rng, 0, 8)
    return a, b, negate, terms_en, addend


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = random.Random(SEED)
    kinds = ["random", "sparse", "cancel", "huge", "tiny"]
    with open(os.path.join(folder, "vectors.txt"), "w") as handle:
        for index in range(COUNT):
            kind = kinds[index % len(kinds)] if index >= 5 else kinds[index]
            a, b, negate, terms_en, addend = make_case(rng, kind)
            terms = [(a[i], b[i], bool(negate[i])) for i in range(LANES)] if terms_en else []
            result, overflow = fp.dot(terms, addend)
            products = [fp.mul(a[i], b[i]) for i in range(LANES)]
            negate_mask = sum(bit << lane for lane, bit in enumerate(negate))
            product_overflow = sum(int(flag) << lane for lane, (_, flag) in enumerate(products))
            handle.write(f"{terms_en} {negate_mask:x} {addend:08x} {result:08x} {int(overflow)} "
                         f"{product_overflow:x}\n")
            handle.write(" ".join(f"{w:08x}" for w in a) + "\n")
            handle.write(" ".join(f"{w:08x}" for w in b) + "\n")
            handle.write(" ".join(f"{w:08x}" for w, _ in products) + "\n")
    print(f"pcs_dot: wrote {COUNT} vectors of {LANES} lanes")


if __name__ == "__main__":
    main()
