"""Solver number format"""

from fractions import Fraction

import numpy as np

SIGN_BIT = 31
ZERO_BIT = 30
EXP_LSB = 24
EXP_W = 6
MAN_W = 24
EXP_BIAS = 24
EXP_MAX = (1 << EXP_W) - 1
MAN_HIDDEN = 1 << (MAN_W - 1)
MAN_MASK = (1 << MAN_W) - 1

ZERO = 0x4000_0000
ONE = 0x1880_0000
MAX = 0x3FFF_FFFF

ACC_W = 96
ACC_FRAC = 48
ACC_SUM_LIMIT = 1 << (EXP_MAX - EXP_BIAS + 1 + ACC_FRAC)
ACC_TERM_LIMIT = ACC_SUM_LIMIT

# Value of a word is m x 2^(e - EXP_SHIFT).
EXP_SHIFT = EXP_BIAS + MAN_W - 1


def fields(word):
    """Split a word into (sign, zero, exp, man)."""
    return ((word >> SIGN_BIT) & 1,
            (word >> ZERO_BIT) & 1,
            (word >> EXP_LSB) & EXP_MAX,
            word & MAN_MASK)


def is_zero(word):
    return bool((word >> ZERO_BIT) & 1)


def is_valid(word):
    """True for zero and for words with the leading significand bit set."""
    return 0 <= word < (1 << 32) and (is_zero(word) or bool(word & MAN_HIDDEN))


def _check(word):
    if not is_valid(word):
        raise ValueError(f"not a solver word: 0x{word:08x}")


def _decode(word):
    """Return (sign, man, exp) with value (-1)^sign x man x 2^exp, man = 0 for zero."""
    _check(word)
    sign, zero, exp, man = fields(word)
    if zero:
        return 0, 0, 0
    return sign, man, exp - EXP_SHIFT


def _saturated(sign):
    return ((sign << SIGN_BIT) | MAX), True


def pack_scaled(sign, mag, scale):
    """Pack (-1)^sign x mag x 2^scale for a non-negative integer mag."""
    if mag == 0:
        return ZERO, False

    # normalize to a 24-bit significand, truncating
    length = mag.bit_length()
    if length >= MAN_W:
        man = mag >> (length - MAN_W)
    else:
        man = mag << (MAN_W - length)
    exp = scale + length - MAN_W + EXP_SHIFT

    if exp > EXP_MAX:
        return _saturated(sign)
    if exp < 0:
        return ZERO, False
    return (sign << SIGN_BIT) | (exp << EXP_LSB) | man, False


def pack(value):
    """Pack an exact value (Fraction or int). Returns (word, overflow)."""
    value = Fraction(value)
    if value == 0:
        return ZERO, False
    sign = 1 if value < 0 else 0
    num = abs(value.numerator)
    den = value.denominator

    # find k with 2^23 <= |v| / 2^k < 2^24
    top = num.bit_length() - den.bit_length()
    if top >= 0:
        log2 = top if num >= (den << top) else top - 1
    else:
        log2 = top if (num << -top) >= den else top - 1
    k = log2 - (MAN_W - 1)

    if k >= 0:
        man = num // (den << k)
    else:
        man = (num << -k) // den
    return pack_scaled(sign, man, k)


def unpack(word):
    """Exact value of a word as a Fraction."""
    sign, man, exp = _decode(word)
    value = Fraction(man) * Fraction(2) ** exp
    return -value if sign else value


def to_float(word):
    """Value of a word as a float64 (exact, since the significand has 24 bits)."""
    sign, man, exp = _decode(word)
    value = float(man) * 2.0 ** exp
    return -value if sign else value


def from_float(value):
    """Pack a float64 exactly as given, truncating to the format."""
    return pack(Fraction(value))


def mul(a, b):
    sign_a, man_a, exp_a = _decode(a)
    sign_b, man_b, exp_b = _decode(b)
    return pack_scaled(sign_a ^ sign_b, man_a * man_b, exp_a + exp_b)


def recip(a):
    sign, man, exp = _decode(a)
    if man == 0:
        return _saturated(0)
    return pack(Fraction(1, man) * Fraction(2) ** (-exp) * (-1 if sign else 1))


def term(a, b, negate=False):
    """Accumulator term of a x b in units of 2^-48. Returns (term, overflow)."""
    sign_a, man_a, exp_a = _decode(a)
    sign_b, man_b, exp_b = _decode(b)
    mag = man_a * man_b
    shift = exp_a + exp_b + ACC_FRAC
    if mag == 0:
        return 0, False

    # truncate the magnitude before the sign is applied
    mag = mag << shift if shift >= 0 else mag >> -shift
    if mag >= ACC_TERM_LIMIT:
        return 0, True
    return (-mag if sign_a ^ sign_b ^ bool(negate) else mag), False


def addend_value(c):
    """Exact accumulator value of a word in units of 2^-48."""
    sign, man, exp = _decode(c)
    mag = man << (exp + ACC_FRAC)
    return -mag if sign else mag


def normalize(acc):
    """Pack an accumulator value given in units of 2^-48. Returns (word, overflow)."""
    sign = 1 if acc < 0 else 0
    mag = -acc if sign else acc
    if mag >= ACC_SUM_LIMIT:
        return _saturated(sign)
    return pack_scaled(sign, mag, -ACC_FRAC)


def dot(terms, addend=None):
    """Fused scalar product of (a, b, negate) terms plus an optional addend word."""
    acc = 0 if addend is None else addend_value(addend)
    overflow = False
    for a, b, negate in terms:
        value, term_overflow = term(a, b, negate)
        acc += value
        overflow |= term_overflow
    word, sum_overflow = normalize(acc)
    return word, overflow or sum_overflow


def from_fixed(x, f):
    """Pack the two's complement integer x with f fractional bits."""
    return pack_scaled(1 if x < 0 else 0, abs(x), -f)


def to_fixed(word, f, w):
    """Return (w-bit two's complement pattern of trunc(a x 2^f), saturated)."""
    sign, man, exp = _decode(word)
    shift = exp + f
    mag = man << shift if shift >= 0 else man >> -shift
    value = -mag if sign else mag

    low = -(1 << (w - 1))
    high = (1 << (w - 1)) - 1
    overflow = value < low or value > high
    value = min(max(value, low), high)
    return value & ((1 << w) - 1), overflow


def signed(pattern, w):
    """Signed value of a w-bit two's complement pattern."""
    return pattern - (1 << w) if pattern >> (w - 1) else pattern


# Array helpers on NumPy int64 words, checked against the scalar operators

def _decode_array(words):
    words = np.asarray(words, dtype=np.int64)
    zero = ((words >> ZERO_BIT) & 1).astype(bool)
    sign = np.where(zero, 0, (words >> SIGN_BIT) & 1)
    man = np.where(zero, 0, words & MAN_MASK)
    exp = (words >> EXP_LSB) & EXP_MAX
    if np.any(~zero & ((man & MAN_HIDDEN) == 0)):
        raise ValueError("not a solver word")
    return sign, man, exp - EXP_SHIFT


def _pack_array(sign, mag, scale):
    # bit lengths are exact because every magnitude is below 2^53
    length = np.frexp(mag.astype(np.float64))[1]
    shift = length - MAN_W
    man = np.where(shift >= 0, mag >> np.maximum(shift, 0), mag << np.maximum(-shift, 0))
    exp = scale + shift + EXP_SHIFT

    overflow = (mag != 0) & (exp > EXP_MAX)
    underflow = (mag == 0) | (exp < 0)
    words = (sign << SIGN_BIT) | (np.clip(exp, 0, EXP_MAX) << EXP_LSB) | man
    words = np.where(overflow, (sign << SIGN_BIT) | MAX, words)
    words = np.where(underflow & ~overflow, ZERO, words)
    return words.astype(np.int64), overflow


def to_float_array(words):
    sign, man, exp = _decode_array(words)
    value = np.ldexp(man.astype(np.float64), exp)
    return np.where(sign == 1, -value, value)


def mul_array(a, b):
    sign_a, man_a, exp_a = _decode_array(a)
    sign_b, man_b, exp_b = _decode_array(b)
    return _pack_array(sign_a ^ sign_b, man_a * man_b, exp_a + exp_b)


def recip_array(a):
    sign, man, exp = _decode_array(a)
    zero = man == 0
    safe = np.where(zero, MAN_HIDDEN, man)

    # 1/(m 2^s) = (2^47 / m) 2^-(s + 47)
    mag = (1 << 47) // safe
    words, overflow = _pack_array(sign, mag, -exp - 47)
    words = np.where(zero, MAX, words)
    return words, overflow | zero
