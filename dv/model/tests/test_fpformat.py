"""Solver format operators"""

import random
from fractions import Fraction

import numpy as np
import pytest

from amv_model import fpformat as fp

SEED = 20261

SMALLEST = Fraction(1, 1 << 24)
LARGEST = Fraction((1 << 24) - 1, 1 << 23) * (1 << 39)


def reference_pack(value):
    # Normalize by repeated halving and doubling, independent of the model's bit counting.
    value = Fraction(value)
    if value == 0:
        return fp.ZERO, False
    sign = 1 if value < 0 else 0
    mag = abs(value)
    k = 0
    while mag >= (1 << 24):
        mag /= 2
        k += 1
    while mag < (1 << 23):
        mag *= 2
        k -= 1
    exp = k + 47
    if exp > 63:
        return (sign << 31) | 0x3FFF_FFFF, True
    if exp < 0:
        return fp.ZERO, False
    return (sign << 31) | (exp << 24) | int(mag), False


def reference_dot(terms, addend=None):
    unit = Fraction(1, 1 << 48)
    total = Fraction(0) if addend is None else fp.unpack(addend)
    overflow = False
    for a, b, negate in terms:
        product = fp.unpack(a) * fp.unpack(b)
        mag = abs(product) // unit * unit
        if mag >= (1 << 40):
            overflow = True
            continue
        negative = (product < 0) != bool(negate)
        total += -mag if negative else mag
    if abs(total) >= (1 << 40):
        return (int(total < 0) << 31) | 0x3FFF_FFFF, True
    word, _ = reference_pack(total)
    return word, overflow


def random_word(rng, exp_low=0, exp_high=63, zero_share=0.05):
    if rng.random() < zero_share:
        return fp.ZERO | (rng.getrandbits(30) & 0x3FFF_FFFF) | (rng.getrandbits(1) << 31) | (1 << 30)
    sign = rng.getrandbits(1)
    exp = rng.randint(exp_low, exp_high)
    man = (1 << 23) | rng.getrandbits(23)
    return (sign << 31) | (exp << 24) | man


# Check constants and corners

def test_constants():
    print("checking constants")
    assert fp.pack(1) == (fp.ONE, False)
    assert fp.unpack(fp.ONE) == 1
    assert fp.unpack(fp.MAX) == LARGEST
    assert fp.pack(SMALLEST) == (0x0080_0000, False)
    assert fp.unpack(0x0080_0000) == SMALLEST
    assert fp.pack(0) == (fp.ZERO, False)
    assert fp.unpack(fp.ZERO) == 0


def test_zero_input_ignores_other_bits():
    dirty_zero = 0xFFFF_FFFF
    assert fp.unpack(dirty_zero) == 0
    assert fp.mul(dirty_zero, fp.ONE) == (fp.ZERO, False)
    assert fp.mul(fp.MAX, dirty_zero) == (fp.ZERO, False)
    assert fp.dot([(dirty_zero, fp.MAX, True)], fp.ONE) == (fp.ONE, False)
    assert fp.to_fixed(dirty_zero, 12, 32) == (0, False)


def test_invalid_word_is_rejected():
    with pytest.raises(ValueError):
        fp.unpack(0x1800_0000)


def test_pack_limits():
    print("checking saturation and underflow")
    assert fp.pack(LARGEST) == (fp.MAX, False)
    assert fp.pack(Fraction(1 << 40)) == (fp.MAX, True)
    assert fp.pack(-Fraction(1 << 40)) == (0xBFFF_FFFF, True)
    assert fp.pack(-LARGEST) == (0xBFFF_FFFF, False)
    assert fp.pack(SMALLEST - Fraction(1, 1 << 60)) == (fp.ZERO, False)
    assert fp.pack(-SMALLEST / 2) == (fp.ZERO, False)
    assert fp.pack(-SMALLEST) == (0x8080_0000, False)


def test_pack_truncates_toward_zero():
    step = Fraction(1, 1 << 23)
    assert fp.unpack(fp.pack(1 + step * Fraction(99, 100))[0]) == 1
    assert fp.unpack(fp.pack(-(1 + step * Fraction(99, 100)))[0]) == -1
    assert fp.unpack(fp.pack(Fraction(1, 3))[0]) < Fraction(1, 3)
    assert fp.unpack(fp.pack(Fraction(-1, 3))[0]) > Fraction(-1, 3)


@pytest.mark.parametrize("power", range(-24, 40))
def test_powers_of_two(power):
    word, overflow = fp.pack(Fraction(2) ** power)
    assert not overflow
    assert word == ((power + 24) << 24) | (1 << 23)
    negative, _ = fp.pack(-Fraction(2) ** power)
    assert negative == word | (1 << 31)


@pytest.mark.parametrize("power", range(-24, 40))
def test_recip_of_powers_of_two(power):
    word, _ = fp.pack(Fraction(2) ** power)
    result, overflow = fp.recip(word)
    assert not overflow
    expected = Fraction(2) ** -power
    if expected < SMALLEST:
        assert result == fp.ZERO
    else:
        assert fp.unpack(result) == expected


def test_recip_corners():
    assert fp.recip(fp.ZERO) == (fp.MAX, True)
    assert fp.recip(fp.pack(-1)[0]) == (fp.pack(-1)[0], False)
    assert fp.recip(fp.pack(Fraction(1, 3))[0]) == (fp.pack(3)[0], False)

    # smallest input gives 2^24 exactly, largest gives zero
    assert fp.unpack(fp.recip(0x0080_0000)[0]) == 1 << 24
    assert fp.recip(fp.MAX) == (fp.ZERO, False)


# Check against exact arithmetic

def test_round_trip():
    rng = random.Random(SEED)
    for _ in range(20000):
        word = random_word(rng, zero_share=0)
        assert fp.pack(fp.unpack(word)) == (word, False)


def test_pack_random_fractions():
    rng = random.Random(SEED + 1)
    for _ in range(20000):
        value = Fraction(rng.randint(-(1 << 80), 1 << 80), rng.randint(1, 1 << 80))
        value *= Fraction(2) ** rng.randint(-60, 60)
        assert fp.pack(value) == reference_pack(value)


def test_mul_exact():
    rng = random.Random(SEED + 2)
    for index in range(20000):
        if index % 2:
            a, b = random_word(rng), random_word(rng)
        else:
            a, b = random_word(rng, 10, 40), random_word(rng, 10, 40)
        expected = reference_pack(fp.unpack(a) * fp.unpack(b))
        assert fp.mul(a, b) == expected, f"mul 0x{a:08x} 0x{b:08x}"


def test_recip_exact():
    rng = random.Random(SEED + 3)
    for _ in range(20000):
        a = random_word(rng, 0, 63, zero_share=0)
        word, overflow = fp.recip(a)
        assert (word, overflow) == reference_pack(1 / fp.unpack(a))

        # significand is floor(2^47 / m) except at m = 2^23
        man = a & 0xFF_FFFF
        if word != fp.ZERO:
            expected = (1 << 23) if man == (1 << 23) else (1 << 47) // man
            assert word & 0xFF_FFFF == expected


def test_dot_exact():
    rng = random.Random(SEED + 4)
    for index in range(3000):
        count = rng.randint(1, 112)
        low, high = (20, 30) if index % 3 else (0, 63)
        terms = [(random_word(rng, low, high), random_word(rng, low, high), rng.random() < 0.5)
                 for _ in range(count)]
        addend = random_word(rng, low, high) if rng.random() < 0.7 else None
        assert fp.dot(terms, addend) == reference_dot(terms, addend)


def test_dot_order_independent():
    rng = random.Random(SEED + 5)
    for _ in range(500):
        terms = [(random_word(rng, 0, 40), random_word(rng, 0, 40), rng.random() < 0.5) for _ in range(40)]
        addend = random_word(rng, 0, 40)
        result = fp.dot(terms, addend)
        rng.shuffle(terms)
        assert fp.dot(terms, addend) == result


def test_dot_truncates_each_term():
    # Each product is just under 2^-47 and keeps one unit of 2^-48 instead of two.
    small = 0x0080_0000
    near_two = 0x00FF_FFFF
    terms = [(small, near_two, False)] * 16
    word, overflow = fp.dot(terms, small)
    assert not overflow
    assert fp.unpack(word) == Fraction((1 << 24) + 16, 1 << 48)

    # Negative terms truncate toward zero before the sign is applied.
    one_and_half = 0x00C0_0000
    terms = [(small, one_and_half, True)] * 2
    word, _ = fp.dot(terms, 0x0180_0000)
    assert fp.unpack(word) == Fraction((1 << 25) - 2, 1 << 48)


def test_dot_term_overflow():
    big, _ = fp.pack(Fraction(1 << 39))
    sixteen, _ = fp.pack(256)
    assert fp.dot([(big, sixteen, False)], fp.ONE) == (fp.ONE, True)

    # a product just under 2^40 is kept, so opposite terms cancel
    assert fp.dot([(fp.MAX, fp.ONE, False), (fp.MAX, fp.ONE, True)]) == (fp.ZERO, False)
    scale, _ = fp.pack(2)
    assert fp.dot([(fp.MAX, scale, False), (fp.MAX, scale, True)]) == (fp.ZERO, True)
    assert fp.dot([(big, sixteen, False), (big, sixteen, True)]) == (fp.ZERO, True)


def test_dot_sum_limits():
    half, _ = fp.pack(Fraction(1 << 39))
    assert fp.dot([(half, fp.ONE, False)] * 2) == (fp.MAX, True)
    assert fp.dot([(half, fp.ONE, True)] * 2) == (0xBFFF_FFFF, True)
    assert fp.dot([(half, fp.ONE, False)]) == (half, False)
    assert fp.dot([(0x0080_0000, 0x0080_0000, False)]) == (fp.ZERO, False)
    assert fp.dot([]) == (fp.ZERO, False)
    assert fp.dot([(fp.ONE, fp.ONE, False)], fp.pack(-1)[0]) == (fp.ZERO, False)


def test_fixed_point():
    print("checking fixed-point conversions")
    rng = random.Random(SEED + 6)
    for _ in range(20000):
        x = rng.randint(-(1 << 31), (1 << 31) - 1)
        f = rng.randint(0, 24)
        word, overflow = fp.from_fixed(x, f)
        assert not overflow
        assert (word, overflow) == reference_pack(Fraction(x, 1 << f))
        if abs(x) < (1 << 24):
            assert fp.signed(fp.to_fixed(word, f, 32)[0], 32) == x

    assert fp.to_fixed(fp.pack(Fraction(-3, 2))[0], 0, 8) == (0xFF, False)
    assert fp.to_fixed(fp.pack(Fraction(3, 2))[0], 0, 8) == (1, False)
    assert fp.to_fixed(fp.pack(Fraction(-1, 4096))[0], 12, 32) == (0xFFFF_FFFF, False)
    assert fp.to_fixed(fp.pack(Fraction(-1, 8192))[0], 12, 32) == (0, False)
    assert fp.to_fixed(fp.MAX, 12, 32) == (0x7FFF_FFFF, True)
    assert fp.to_fixed(0xBFFF_FFFF, 12, 32) == (0x8000_0000, True)
    assert fp.to_fixed(fp.pack(127)[0], 0, 8) == (127, False)
    assert fp.to_fixed(fp.pack(128)[0], 0, 8) == (127, True)
    assert fp.to_fixed(fp.pack(-128)[0], 0, 8) == (0x80, False)


# Check against float64 within the truncation bound

def test_against_float64():
    rng = np.random.default_rng(SEED + 7)
    bound = 2.0 ** -23
    for _ in range(5000):
        a_value, b_value = rng.uniform(-1e4, 1e4, size=2)
        a, _ = fp.from_float(a_value)
        b, _ = fp.from_float(b_value)
        a_value, b_value = fp.to_float(a), fp.to_float(b)

        product = a_value * b_value
        result = fp.to_float(fp.mul(a, b)[0])
        assert abs(result - product) <= bound * abs(product)
        assert abs(result) <= abs(product)

        inverse = 1.0 / a_value
        result = fp.to_float(fp.recip(a)[0])
        assert abs(result - inverse) <= bound * abs(inverse)

    for _ in range(500):
        count = int(rng.integers(1, 113))
        values = rng.uniform(-100.0, 100.0, size=(count, 2))
        words = [(fp.from_float(x)[0], fp.from_float(y)[0], bool(rng.integers(2))) for x, y in values]
        exact = sum((-1 if neg else 1) * fp.to_float(x) * fp.to_float(y) for x, y, neg in words)
        result = fp.to_float(fp.dot(words)[0])
        assert abs(result - exact) <= bound * abs(exact) + count * 2.0 ** -48 + 1e-9 * abs(exact)


# Check the array helpers against the scalar operators

def test_array_helpers():
    rng = random.Random(SEED + 8)
    a = [random_word(rng) for _ in range(50000)]
    b = [random_word(rng) for _ in range(50000)]

    words, overflow = fp.mul_array(a, b)
    assert [(int(w), bool(o)) for w, o in zip(words, overflow)] == [fp.mul(x, y) for x, y in zip(a, b)]

    words, overflow = fp.recip_array(a)
    assert [(int(w), bool(o)) for w, o in zip(words, overflow)] == [fp.recip(x) for x in a]

    assert list(fp.to_float_array(a)) == [fp.to_float(x) for x in a]


def test_recip_every_significand():
    # Every significand at one exponent, against exact integer division.
    print("checking the reciprocal of all 2^23 significands")
    man = np.arange(1 << 23, 1 << 24, dtype=np.int64)
    words, overflow = fp.recip_array((24 << 24) | man)
    assert not overflow.any()
    expected = np.where(man == (1 << 23), 1 << 23, (1 << 47) // man)
    assert np.array_equal(words & 0xFF_FFFF, expected)
    assert np.array_equal((words >> 24) & 63, np.where(man == (1 << 23), 24, 23))
    for index in range(0, 1 << 23, 99991):
        assert int(words[index]) == fp.recip(int((24 << 24) | man[index]))[0]
