#!/usr/bin/env python3
"""Stimulus and NumPy FFT references for the FFT core test."""

import sys
from pathlib import Path

import numpy as np

DATA_W = 22
LENGTH_CODES = {512: 0, 256: 1, 32: 2, 16: 3}

# length, inverse, halve, frames, input amplitude
CASES = [
    (512, 0, 0, 3, 3400),
    (32, 0, 1, 12, 1 << 20),
    (32, 1, 1, 12, 1 << 19),
    (512, 1, 1, 3, 1 << 19),
    (256, 0, 0, 3, 3400),
    (16, 0, 1, 16, 1 << 20),
    (256, 1, 1, 2, 1 << 19),
    (16, 1, 1, 16, 1 << 19),
]


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


def word(re, im):
    mask = (1 << DATA_W) - 1
    return ((int(re) & mask) << DATA_W) | (int(im) & mask)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(1)
    inputs, expected, config = [], [], []
    for length, inverse, halve, frames, amplitude in CASES:
        print(f"gen: {length}-point {'inverse' if inverse else 'forward'}, "
              f"{'halving' if halve else 'no halving'}, {frames} frames")
        bits = length.bit_length() - 1
        config.append((LENGTH_CODES[length] << 20) | (inverse << 19) | (halve << 18) | frames)
        for frame in range(frames):
            # Mix full-scale noise, a tone and a constant so that every bin is exercised
            scale = amplitude / np.sqrt(2.0)
            noise = rng.uniform(-scale, scale, length) + 1j * rng.uniform(-scale, scale, length)
            if frame % 3 == 1:
                tone = np.exp(2j * np.pi * 5 * np.arange(length) / length) * amplitude * 0.7
                noise = 0.3 * noise + tone
            if frame % 3 == 2 and not inverse:
                noise = np.full(length, complex(amplitude * 0.6, -amplitude * 0.6))
            points = np.round(noise.real) + 1j * np.round(noise.imag)
            if inverse:
                result = np.fft.ifft(points)
            else:
                result = np.fft.fft(points) / (length if halve else 1)
            for index in range(length):
                inputs.append(word(points[index].real, points[index].imag))
            for index in range(length):
                value = result[bit_reverse(index, bits)]
                expected.append(word(np.round(value.real), np.round(value.imag)))
    for name, words in (("fft_in.hex", inputs), ("fft_expected.hex", expected)):
        with open(out / name, "w") as handle:
            handle.write(f"// {name}\n")
            handle.writelines(f"{w:011x}\n" for w in words)
    with open(out / "fft_cases.hex", "w") as handle:
        handle.write("// length code, inverse, halve, frames\n")
        handle.writelines(f"{w:06x}\n" for w in config)
    print(f"gen: {len(inputs)} points in {len(CASES)} cases")


if __name__ == "__main__":
    main()
