#!/usr/bin/env python3
"""FFT core vectors: exact values from the model and NumPy references"""

import os
import sys
from pathlib import Path

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import hexfile, saliency  # noqa: E402

DATA_W = 22
SEED = 1
LENGTHS = {code: length for length, code in saliency.LENGTH_CODES.items()}


def signed(value):
    return value - (1 << DATA_W) if value >> (DATA_W - 1) else value


def word(re, im):
    mask = (1 << DATA_W) - 1
    return ((int(re) & mask) << DATA_W) | (int(im) & mask)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)

    # Write inputs and exact outputs from the bit-accurate model
    saliency.write_fft_files(out, SEED)
    _, inputs = hexfile.read_words(out / "fft_in.hex")
    _, cases = hexfile.read_words(out / "fft_cases.hex")

    # Compute the float64 transform of the same points, rounded
    reference = []
    start = 0
    for case in cases:
        length = LENGTHS[case >> 20 & 3]
        inverse = case >> 19 & 1
        halve = case >> 18 & 1
        bits = length.bit_length() - 1
        order = [saliency.bit_reverse(index, bits) for index in range(length)]
        print(f"gen: {length}-point {'inverse' if inverse else 'forward'}, "
              f"{'halving' if halve else 'no halving'}, {case & 0xFFFF} transforms")
        for _ in range(case & 0xFFFF):
            points = np.array([complex(signed(w >> DATA_W), signed(w & ((1 << DATA_W) - 1)))
                               for w in inputs[start:start + length]])
            if inverse:
                result = np.fft.ifft(points)
            else:
                result = np.fft.fft(points) / (length if halve else 1)
            reference += [word(np.round(result[k].real), np.round(result[k].imag))
                          for k in order]
            start += length
    hexfile.write_words(out / "fft_numpy.hex", reference, "NumPy FFT, rounded, bit-reversed order",
                        2 * DATA_W)
    print(f"gen: {len(reference)} NumPy reference points")


if __name__ == "__main__":
    main()
