Solver datapath and LDLT engine
===============================

The solver arithmetic lives in ``rtl/solver``. Every operator follows the
rules of *Solver number format* (``solver_format.rst``) bit for bit and is a
fixed-latency pipeline with a valid bit and a tag that travels with the data.
None of them can stall, so a caller that needs backpressure reserves room for
its results before it issues.

Operators
---------

==================  =======  ===================================================
Module              Latency  Structure
==================  =======  ===================================================
amv_mul_24x24       3        Four 12x12 partial products, halves summed apart,
                             carries of the lower half added last
amv_fp_mul          4        amv_mul_24x24, then amv_fp_prod_pack
amv_fp_pack         3        Magnitude, leading zero bytes, leading zero bits
                             and pack (parameters IN_W and FRAC)
amv_fp_from_fixed   3        amv_fp_pack on the fixed-point input
amv_fp_to_fixed     2        Aligning shift, then sign and saturation
amv_fp_recip        22       Seed table, two Newton steps, one correction step
amv_pcs_dot         14       Lanes 5, adder tree 4, carry resolve 2, pack 3
==================  =======  ===================================================

Latency is counted from the cycle in which ``in_valid`` is high to the cycle in
which ``out_valid`` is high. The lane products of ``amv_pcs_dot`` (``prod_*``)
appear 5 cycles after the input.

The reciprocal looks up an 8-bit seed from the bits below the leading one
(``amv_fp_recip_seed``, written by ``gen_recip_seed.py``). Two Newton steps of
the form y + y(1 - m y) bring the estimate within one unit of
``floor(2^47 / m)``, and the remainder ``2^47 - q m``, of which only the low 26
bits are formed, moves the estimate up or down by one. The result equals the
exact truncation for all 2^23 significands.

Scalar product
~~~~~~~~~~~~~~

Each lane multiplies its operands exactly, aligns the 48-bit product to the
accumulator (LSB 2^-48) with one right shift, truncates the magnitude and then
applies the sign as a one's complement plus a carry into the lowest segment.
The addend is one more leaf. The leaves enter a binary tree of
partial-carry-save adders with 12-bit segments, each of which keeps a two-bit
carry for the segment above, and the tree is registered after every second
level. Two stages then resolve the saved carries with a carry prefix over the
segments, and ``amv_fp_pack`` normalizes the 96-bit sum. The sum is exact, so
the result does not depend on the lane order or the segmentation.

LDLT engine
-----------

``amv_ldlt_engine`` factorizes one banded problem at a time and streams one
L/y record per column to the solver memory manager.

=============  =====  ======  ===============================================
Port           Dir    Width   Function
=============  =====  ======  ===============================================
start          in     1       Starts a problem when ``busy`` is low
cfg_n          in     15      Vertices n, 2 to 20736
cfg_p          in     7       Band p = h + 1, 3 to 111
busy           out    1       From start until the last record beat leaves
done           out    1       One-cycle pulse at the end of a problem
fail_pivot     out    1       A pivot was zero or negative
fail_overflow  out    1       An operator overflowed
fail_column    out    15      First column with a failure, valid with a flag
stall_count    out    32      Cycles lost to the scoreboard in this problem
in_*           in     192     ``AMV_ASM_COL`` per vertex, valid/ready
out_*          out    256     Record beats, valid/ready, ``out_last`` on beat 13
=============  =====  ======  ===============================================

The failure flags and the counter hold their values until the next start. A
failed problem still runs to the end, so the memory manager always receives n
records.

Records
~~~~~~~

A record has 14 beats of eight words, word w at bits ``32w+31 .. 32w`` of beat
``w / 8``. Word 0 holds y_j and word o holds L(j+o, j) for o from 1 to p. Rows
past the last vertex hold the format zero ``0x4000_0000``, and words past p are
``0x0000_0000``.

Issue order
~~~~~~~~~~~

The engine issues one scalar product per cycle. For column c the order is
L(c+1, c), z_c, then L(c+2, c) to L(c+p-1, c). As soon as L(c+1, c) has been
written back, two ops for the next column take priority:

1. W, which reads row c+1 and latches the per-lane products
   w_k = L(c+1, k) D_k for the next column. The same slot carries
   L(c+p, c), whose sum has no terms.
2. D_{c+1}, whose result feeds the reciprocal.

This gives p + 2 slots per column. Since the reciprocal is needed only at the
multiply behind the sum, column c+1 can start 22 cycles after D_{c+1} issues.

Column k of L lives in bank ``k mod 112`` at address ``row mod 112``, and each
lane keeps its own D_k and z_k and two w_k, one per column parity. A lane takes
part in an op when its column lies in the op's window, and an idle lane reads
as zero through its zero bit. The exact sum makes the lane order irrelevant, so
no rotation of the banks is needed.

Scoreboard
~~~~~~~~~~

An op issues only when every operand it reads has been written back:

* an op reading or writing row i waits while an L element of row i is in flight;
* W waits for D_c, and D_{c+1} waits for the W products;
* z_c waits for z_{c-1};
* every op of column c waits until 22 cycles after D_c issued.

Results return in issue order, so one pending bit per row (112 rows) and one
bit each for D, z and W are enough. A column may start only when one of four
record slots is free, which is how output backpressure reaches the issue.

Measured rate
~~~~~~~~~~~~~

The unit test (``dv/unit/ldlt_engine``) compares every record with the
reference model and measures the rate without input gaps or backpressure.

=====  =====  =================  =============
p      n      Cycles per column  Stall cycles
=====  =====  =================  =============
3      120    52.1               5616
19     576    52.0               18000
40     468    52.0               5433
109    540    102.4              1198
109    20736  110.8              1198
=====  =====  =================  =============

Below about p = 50 the loop L(c+1, c), W, D_{c+1}, reciprocal sets the rate at
about 52 cycles per column. At p = 109 the run averages over the last 109
columns, which have fewer elements, and a full column takes p + 2 = 111 slots.
The 192x108 grid (n = 20736) takes 2.30 M cycles. Its reference takes a few
minutes to compute, so it runs outside the regular test, with
``gen.py BUILD_DIR --full`` and the same testbench.
