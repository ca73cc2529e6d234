Solver number format
====================

The constraint assembly cores, the LDLT engines and the backward substitution
compute in one 32-bit floating-point format, taken from the reference paper
*Hybrid ASIC/FPGA System for Fully Automatic Stereo-to-Multiview Conversion
using IDW*, Section IV-D3. No operator rounds. This page gives the exact rules,
and the reference model follows them bit for bit.

Word
----

==========  ======  ==================================================
Bits        Field   Meaning
==========  ======  ==================================================
31          sign    1 for a negative value
30          zero    1 when the value is zero; the other bits are then
                    don't-care on input and zero on output, except the
                    sign, which is zero on output
29:24       exp     biased exponent e, bias 24
23:0        man     significand m with its leading one at bit 23
==========  ======  ==================================================

A word with the zero bit clear has the value
(-1)^sign x m x 2^(e - 24 - 23). Magnitudes run from 2^-24 (e = 0,
m = 2^23) to just under 2^40 (e = 63, m = 2^24 - 1). One is ``0x1880_0000``,
zero is ``0x4000_0000`` and the largest value is ``0x3FFF_FFFF``.

Every operator treats an input with the zero bit set as exactly zero. An input
with the zero bit clear and bit 23 of the significand clear is not produced by
any operator, and the result for it is undefined.

Packing a result
----------------

Each operator first forms an exact intermediate value v, then packs it the same
way:

1. When v is zero, the result is zero (``0x4000_0000``).
2. The magnitude is written as ``|v| = f x 2^k`` with ``2^23 <= f < 2^24`` and
   f real. The significand is ``floor(f)``, which truncates toward zero.
3. With ``e = k + 47``: when e > 63 the result saturates to the largest
   magnitude with the sign of v, and the sticky overflow flag of the unit is
   set. When e < 0 the result is zero, and no flag is set.

Operators
---------

Multiply
  ``mul(a, b)`` packs the exact product a x b. Zero when either input is zero.

Fused scalar product
  ``dot(c, a_1..a_n, b_1..b_n)`` packs ``c + sum(a_i x b_i)`` as computed in
  the accumulator below, with ``c`` optional and either sign allowed on each
  term. It serves every sum in the assembly cores, the engines and the
  backward substitution.

Reciprocal
  ``recip(a)`` packs the exact 1/a. The significand is therefore
  ``floor(2^47 / m)`` for a significand m other than 2^23, and 2^23 for m = 2^23,
  with the exponent adjusted to match. ``recip`` of zero gives the largest
  positive value (``0x3FFF_FFFF``) and sets the overflow flag. The hardware reaches this
  result with a seed table, Newton iterations and a final correction step, so
  its result must equal the exact truncation for every input.

From fixed point
  ``from_fixed(x, f)`` packs the exact value x x 2^-f of a two's complement
  integer x with f fractional bits.

To fixed point
  ``to_fixed(a, f, w)`` gives the w-bit two's complement integer
  ``trunc(a x 2^f)``, truncated toward zero and saturated to the w-bit range.
  Warp words use f = 12 and w = 32.

Accumulator
-----------

The accumulator is a 96-bit two's complement fixed-point number whose least
significant bit weighs 2^-48. It holds magnitudes up to 2^47, so 7 bits above
the format's largest value absorb the growth of up to 128 terms of the largest
magnitude.

Each product term a x b is formed exactly (48-bit significand product), and its
magnitude is truncated toward zero to a multiple of 2^-48 before its sign is
applied. A term whose magnitude is 2^40 or more sets the overflow flag, and the
term is replaced by zero. An addend c in the format (exactly representable,
since 2^-24 is a multiple of 2^-48) is added exactly. With at most 127 terms and
one addend, each below 2^40, the sum stays below 2^47 and never wraps.
All additions of the truncated terms are then exact, so the result does not
depend on the order of the terms or on the partial-carry-save segmentation of
the adder tree.

Normalization packs the accumulator's exact value as above. A sum whose
magnitude is 2^40 or more saturates and sets the overflow flag.

LDLT with forward substitution
------------------------------

The engine factorizes a symmetric banded matrix A with p subdiagonals,
A = L D L^T, in column order. For column j, with k running over
``max(0, j - p) .. j - 1``:

1. ``w_k = mul(L[j][k], D[k])`` for each k, latched once per column.
2. ``D[j] = dot(A[j][j], -L[j][k], w_k)``, then ``R[j] = recip(D[j])``.
3. ``z[j] = dot(b[j], -L[j][k], z[k])`` and ``y[j] = mul(z[j], R[j])``.
4. For each i in ``j + 1 .. min(n - 1, j + p)``:
   ``L[i][j] = mul(dot(A[i][j], -L[i][k], w_k), R[j])``, where the sum runs
   over the k that are also at least i - p.

D[j] not greater than zero, or the overflow flag set in any operator, fails the
solve.

Backward substitution
---------------------

For j from n - 1 down to 0, with i over ``j + 1 .. min(n - 1, j + p)``:
``x[j] = dot(y[j], -L[i][j], x[i])``.
