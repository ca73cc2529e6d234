Saliency and edges
==================

The saliency unit (``amv_saliency``) turns the analysis image of both views
into one saliency sample and one edge sample per warp grid vertex and view,
and writes them into the map store. Saliency is the quaternion phase spectrum
method of *Hybrid ASIC/FPGA System for Fully Automatic Stereo-to-Multiview
Conversion using IDW* (Sections III-B and IV-C), computed in 16 overlapping
stripes with one 1D FFT core, and edges are the Sobel gradient magnitude. Both
maps are box filtered or not, sampled bilinearly at the vertices and scaled to
the 16-bit map format.

Every step below is integer arithmetic, and the bit-accurate reference model
follows it exactly. In the formulas ``>>`` is an arithmetic shift to the right
(it rounds toward minus infinity), ``rnd(v, k)`` is ``(v + 2^(k-1)) >> k``
(round half up) and ``min`` and ``max`` act on integers.

Modules
-------

===================  ==================================================================
Module               Job
===================  ==================================================================
``amv_saliency``     Unit top: analysis row ring, frame control, map store writes
``amv_qft_stripe``   Stripe sequencer, quaternion channels, stripe buffers, squared
                     magnitude, edge stripe and readout
``amv_phase_norm``   Phase normalization pipeline (19 cycles)
``amv_fft``          Pipelined radix-2 single-path delay feedback FFT core
``amv_sobel``        3x3 Sobel magnitude on a luma row stream
``amv_box_filter``   9-tap separable box filter on an extended row stream (one a view)
``amv_grid_sample``  Bilinear sampling at the grid vertices (one a view)
``amv_sal_mul``      Two-stage multiplier used by the modules above, with a
                     carry select on the upper half of the final sum
===================  ==================================================================

Frame inputs
------------

The unit takes these fields from the frame's register set with its start
pulse:

================  ========  =====================================================
Register          Symbol    Use
================  ========  =====================================================
``IN_FORMAT[2]``  small     Analysis image 256x144 instead of 512x288
``ANA_STEP``      SX, SY    View pixels per analysis pixel and line, u4.12
``GRID_SIZE``     GW, GH    Grid columns and rows of vertices
``GRID_STEP``     GSX, GSY  View pixels per grid cell across and down, u8.8
================  ========  =====================================================

The analysis image is AW x AH pixels (512 x 288, or 256 x 144 when small is
set). Stripes have O = AH / 16 own rows (18 or 9), a margin of M rows (3 or 2)
from each neighbour and an FFT height of SL rows (32 or 16). The row FFT
length is AW. N = AW x SL is the number of points of a stripe transform
(2^14, or 2^12 when small is set), and n = log2(N).

Analysis stream
---------------

The unit takes ``AMV_APIX`` records in the order of the scaler: left line b,
then right line b, for b = 0 to AH - 1. It counts pixels and lines itself, and
uses start of frame and end of line only in its checker. The records are kept
in a ring of 32 lines per view, one 32-bit word {luma, R, G, B} per pixel. The
ring is a staged RAM (``amv_ram_tree``, *Staged RAM* in ``doc/synthesis.rst``)
of 16 groups of 2,048 words behind 2 register levels, so a word reaches the
stripe unit 5 cycles after its read. Line
b may enter the ring only when b < K + 32, where K is the first line still
needed by the stripe now in (or waiting for) its row pass, so the unit holds
``apix_ready`` low when it falls behind. Saliency therefore paces the analysis
stream to about 3.5 M cycles per frame when the input is faster.

Stripes
-------

Stripe k (0 to 15) of a view covers the stripe rows j = 0 to SL - 1, with
t = k O - M + j:

* ``mir(t) = -t - 1`` for t < 0, ``2 AH - t - 1`` for t >= AH, else t
  (the edge line is repeated, so line -1 is line 0);
* rows j < O + 2M hold line mir(t) of the view;
* rows j >= O + 2M are zero.

The own rows of the stripe are j = M to M + O - 1 (image lines k O to
k O + O - 1). Stripes are processed in the order left 0, right 0, left 1,
right 1 and so on. A stripe starts when its last line min(k O + O + M - 1,
AH - 1) of both views is in the ring.

Quaternion channels
-------------------

A pixel with 8-bit R, G, B is the quaternion q = M + RG mu1 + BY mu2 + I mu3
with motion M = 0, and is split into two complex channels, q = f0 + f1 mu2
with f0 = M + RG i and f1 = BY + I i. Each term is scaled by 6 so that it is
an integer:

=========  ===============================  ==================================
Channel    Real part                        Imaginary part
=========  ===============================  ==================================
0          0                                9 (R - G)
1          12 B - 6 R - 6 G + 3 abs(R - G)  2 (R + G + B)
=========  ===============================  ==================================

Both parts fit 13 bits signed. The phase spectrum does not depend on the
common factor 6.

FFT core
--------

``amv_fft`` is a radix-2 decimation-in-frequency single-path delay feedback
pipeline of nine stages. It takes one complex point a cycle in natural order
and delivers each transform in bit-reversed order. Stage s (0 to 8) has span
D = 256 >> s and a delay line of D points. A transform of length L = 2^m uses
stages 9 - m to 8 and bypasses the others. Lengths 512, 256, 32 and 16 are
used.

Words are 22 bits signed for each of the real and imaginary parts. In each
active stage, for the points x(p) and x(p + D) of a block of 2D points
(p = 0 to D - 1):

====================  =================================================
Output                Value
====================  =================================================
Upper, position p     u = x(p) + x(p + D)
Lower, position p+D   v = (x(p) - x(p + D)) W(p << s)
====================  =================================================

When the stage halves, u and v use ``rnd(x(p) + x(p + D), 1)`` and
``rnd(x(p) - x(p + D), 1)`` on each part, before the twiddle. The twiddle
product of d = dr + di i and W(j) = C(j) - S(j) i is

   vr = rnd(dr C(j) + di S(j), 16)
   vi = rnd(di C(j) - dr S(j), 16)

with C(j) = floor(65536 cos(2 pi j / 512) + 1/2) and S(j) = floor(65536
sin(2 pi j / 512) + 1/2) for j = 0 to 255 (18 bits signed). The table is the
generated file ``rtl/saliency/amv_fft_twiddle.v`` written by
``rtl/saliency/gen_fft_twiddle.py``. Stages 7 and 8 use only j = 0 and
j = 128, which the core applies without a multiplier and with the same
result. The output of length L sits in bit-reversed order: the k-th output
point of a transform is bin rev_m(k).

An inverse transform swaps the real and imaginary parts of each point at the
core input and again at its output. With every stage halving, the result is
the inverse DFT including its 1/L factor, rounded at each stage.

The length, direction and halving mode change only with ``fft_clear``. Each
stage keeps its own register copy of the halving mode, so ``fft_halve`` must
settle at least one cycle before the first point after the clear.

The core is checked against NumPy's FFT. Every output part must lie within
128 LSB of the exact transform, rounded, for a transform without halving, and
within 32 LSB for a halving transform, with inputs up to 2^20 in magnitude
(the 18-bit twiddles limit the accuracy, not the rounding).

The core advances only when it accepts a point, so you push each last
transform out with L + 45 further points whose ``in_keep`` is low. Such
points never leave the core. Length, direction and halving may change only
with ``fft_clear``, which empties the pipeline.

The four runs of a stripe use the core as follows. No part overflows 22 bits
for any input image.

=====  ==================  ======  =======  =========================================
Run    Direction           Length  Halving  Input and output
=====  ==================  ======  =======  =========================================
1      Rows, forward       AW      none     Channel integers, rows j < O + 2M only
2      Columns, forward    SL      every    Output of run 1, zero below row O + 2M
3      Columns, inverse    SL      every    Phase spectrum P, parts scaled by 2^20
4      Rows, inverse       AW      every    Output of run 3, own rows only
=====  ==================  ======  =======  =========================================

Each run processes channel 0 and then channel 1 of a row or column before the
next one. The stripe buffer holds one complex word (44 bits) per channel and
point, AW x SL x 2 channels, in two staged RAMs of 16384 x 44 bits at most
(``amv_ram_tree``, 8 groups of 2,048 words behind 2 levels). Every run writes
its results in place. A run reads the row ring or the stripe buffers 5 cycles
ahead of the words' arrival and carries the control of each point along with
the read. The words read from the stripe buffers, the row ring and the buffer
that holds channel 0 of the row inverse run are registered before any
arithmetic, because they come from across the macros (``doc/synthesis.rst``,
Memories).

Phase normalization
-------------------

Between runs 2 and 3 the spectrum F0 = a0 + b0 i, F1 = a1 + b1 i of each point
is divided by its quaternion magnitude. With

   m = a0^2 + b0^2 + a1^2 + b1^2            (at most 45 bits)

the phase spectrum is zero when m = 0. Otherwise, with h the position of the
leading one of m and e = h >> 1 (so m = 4^e f with 1 <= f < 4):

====  =====================================================================
Step  Value
====  =====================================================================
1     g = m << (16 - 2e) when 2e <= 16, else m >> (2e - 16) (u2.16, 17 to
      18 bits)
2     y0 = T(g >> 10), where T(i) = floor(2^16 / sqrt((i + 1/2) / 64) + 1/2)
      for i = 64 to 255 (the seed table, u1.16)
3     q = (y0 y0) >> 16
4     t = (q g) >> 16
5     y1 = (y0 (3 x 2^16 - t)) >> 17 (u1.16, about 2^16 / sqrt(f))
6     P(c) = c y1 << (4 - e) when e <= 4, else rnd(c y1, e - 4), for each
      part c of a0, b0, a1, b1
====  =====================================================================

P is the phase spectrum with its parts scaled by 2^20. The seed table is the
generated file ``rtl/saliency/amv_phase_seed.v`` written by
``rtl/saliency/gen_phase_seed.py``, and the formula above is its definition.
``amv_phase_norm`` reads both channel words of a point in the same cycle and
recomputes P for channel 1, so run 3 needs no pass of its own. Run 3 reads a
column of both buffers ahead of the core's writes to it, because the core
delays every point by more than SL + 45 accepted points.

Squared magnitude
-----------------

Run 4 gives x0 and x1, the inverse transforms of both channels, with parts
scaled by 2^20. The saliency of an own-row pixel is

   S = min((x0r^2 + x0i^2 + x1r^2 + x1i^2) >> (32 - n), 2^20 - 1)

which is 256 times the saliency relative to the stripe mean at both image
sizes. By Parseval the raw saliency of a stripe sums to one, so its mean is
1/N, and the parts carry 2^40 in the sum of squares. The shift is 18 bits at
512x288 and 20 bits at 256x144.

Readout and edge rows
---------------------

Run 4 keeps channel 0 of each row in a 512-word row buffer until channel 1 of
the same bin leaves the core, and writes S into a saliency buffer of the own
rows (18 x 512 x 20 bits). Once run 4 of a stripe has ended, the stripe's own
rows are read out from that buffer, in parallel with the next stripe's runs.
The saliency buffer is single, so run 4 of the next stripe waits until the
readout has ended. Each row is sent as an extended row of
AW + 8 points, pixels mir_w(a - 4) for a = 0 to AW + 7, where mir_w mirrors at
both ends of the row as mir does for lines. The row sequence of a view is
extended the same way: stripe 0 first sends image lines 3, 2, 1, 0, and
stripe 15 ends with lines AH - 1, AH - 2, AH - 3, AH - 4. Each view
therefore sends AH + 8 extended rows of AW + 8 points to its box filter.

During run 1 the luma of stripe rows M - 1 to M + O of channel 0 feeds
``amv_sobel``, whose output for the own rows is kept in a double-buffered edge
stripe (2 x 18 x 512 x 13 bits) and sent with the readout.

The saliency buffer and both edge banks are staged RAMs (``amv_ram_tree``, 5
groups of 2,048 words behind 2 levels), which return a word 5 cycles after its
read. The readout goes through an 8-word FIFO and issues a read only while the
words in the FIFO and the reads in flight leave room for it, so a stalled box
filter loses no word.

Sobel magnitude
---------------

For luma L with lines and columns mirrored at the image edges::

   gx = L(x+1, y-1) + 2 L(x+1, y) + L(x+1, y+1) - L(x-1, y-1) - 2 L(x-1, y) - L(x-1, y+1)
   gy = L(x-1, y+1) + 2 L(x, y+1) + L(x+1, y+1) - L(x-1, y-1) - 2 L(x, y-1) - L(x+1, y-1)
   E  = (30 max(|gx|, |gy|) + 15 min(|gx|, |gy|)) >> 3

E is four times the alpha-max-plus-beta-min estimate with alpha = 15/16 and
beta = 15/32 (at most 5737, 13 bits).

``amv_sobel`` takes a luma stream of rows of ``sobel_width`` pixels, and you
send the lines above and below the image (or stripe) yourself, so that the
rows i - 2, i - 1 and i of the stream give the output row i - 1. It mirrors
the columns itself and spends one cycle after each row on the last column,
with ``in_ready`` low. ``sobel_clear`` restarts the row count. The unit test
compares every value with an integer NumPy implementation of the formula.

Box filter
----------

``amv_box_filter`` sums 9 consecutive points of each extended row and then 9
consecutive extended rows, so that for pixel (x, y)::

   B(x, y) = sum over |dx| <= 4, |dy| <= 4 of S(mir_w(x + dx), mir(y + dy))

(at most 27 bits). The sum is exact, and the division by 81 is folded into
the final scale. The edge value E travels with the filtered value, delayed to
the same pixel.

``amv_box_filter`` takes extended rows of ``box_width`` + 8 points, each point
a saliency value S and the edge value of pixel mir_w(a - 4), and keeps a
running horizontal sum, a ring of nine rows of horizontal sums and a column
sum per pixel. It gives one output per pixel of every extended row from the
ninth on. ``box_clear`` restarts the row count. The unit test compares every
sum and edge with a NumPy sum over the mirrored image.

Grid sampling
-------------

Vertex (c, r) lies at view position (c GSX / 256, r GSY / 256). Its analysis
position follows from the reciprocals RX = floor(2^28 / SX) and RY =
floor(2^28 / SY), which the sampler forms once per frame by a serial division (a step below 1024, a quarter pixel, saturates the
reciprocal at 2^18 - 1, which no view size needs):

   Tc = ((c GSX + 128) RX) >> 16
   pc = min(max(Tc - 128, 0), 256 (AW - 1))
   x0 = min(pc >> 8, AW - 2)      fx = pc - 256 x0      (0 to 256)

and likewise y0 and fy from r, GSY, RY and AH. For each map value V (B or
E) the sample is

   Hx(y) = rnd(V(x0, y) (256 - fx) + V(x0 + 1, y) fx, 8)
   Q     = rnd(Hx(y0) (256 - fy) + Hx(y0 + 1) fy, 8)

The 16-bit map samples (u0.16) are

   saliency = min((Q_B x 103563) >> 20, 65535)
   edge     = min(16 Q_E, 65535)

so that saliency 1.0 stands for 32 times the stripe mean saliency (103563 is
8/81 x 2^20 rounded) and edge 1.0 for a gradient magnitude of 1024. The scale
is fixed and is not normalized to the frame's peak, so frames with
little structure give small saliency samples.

The saliency scale is the same at both analysis sizes. On the test clips the
mean saliency sample is about the same at 256 x 144 and 512 x 288, so the
saliency and data weights of the solver keep their balance with the other
terms when the size changes. The largest values of Q_B at 512 x 288 are about
five times those at 256 x 144, however, and a few samples clip there. At most
1 % of the saliency samples of the test clips may clip at 65535 at either
size. The test clips are the first two frames of each source of
``amv_model.clips``, both views, at 320 x 180 on a 33 x 19 grid for 256 x 144
and at 1920 x 1080 on a 192 x 108 grid for 512 x 288, with vertices 10 view
pixels apart. ``make model-test`` checks the limit, and the README gives the
measured shares.

Map store writes
----------------

Each sampler writes the pair {edge, saliency} of vertex c GH + r of its view
into the set given with the start pulse. A vertex row r is written once lines
y0 and y0 + 1 have passed the box filter, in column order. The two views share
the write port with alternating priority. ``map_wr_valid`` holds until
``map_wr_ready``, so a set busy with a solve stalls the unit.

Ports
-----

==========================  =====  =====  ============================================
Port                        Dir    Width  Description
==========================  =====  =====  ============================================
``sal_start``               in     1      Start of a frame's saliency (pulse, idle only)
``sal_small``               in     1      ``IN_FORMAT[2]``
``sal_step_x``              in     16     ``ANA_STEP[15:0]``
``sal_step_y``              in     16     ``ANA_STEP[31:16]``
``sal_grid_cols``           in     8      ``GRID_SIZE[7:0]``
``sal_grid_rows``           in     7      ``GRID_SIZE[22:16]``
``sal_grid_step_x``         in     16     ``GRID_STEP[15:0]``
``sal_grid_step_y``         in     16     ``GRID_STEP[31:16]``
``sal_set``                 in     1      Map store set of the frame
``sal_done``                out    1      Last sample of both views written (pulse)
``sal_busy``                out    1      Frame in progress
``apix_valid``              in     1      Analysis pixel
``apix_ready``              out    1      Analysis pixel taken
``apix_data``               in     35     ``AMV_APIX`` record
``map_wr_*``                out    \-     Map store write port (see *Unit interfaces*)
==========================  =====  =====  ============================================

The configuration inputs are sampled with ``sal_start``. A reset in mid-frame
drops the frame, and ``apix_ready`` and ``map_wr_valid`` are low during the
reset and in the first cycle after it.

Rate
----

At 512 x 288 a stripe of one view takes AW (O + 2M) x 2 + AW x 2 SL x 2 +
AW O x 2 = 108,544 core steps plus one pipeline flush per run, about 110 k
cycles. The flush of each run includes the 5-cycle read latency of the row ring and
the stripe buffers. A frame of 32 stripes takes about 3.5 M cycles, inside the 4.2 M
budget. ``make unit-saliency`` measures these figures:

==========  ================  =================
Image       Cycles a stripe   Cycles a frame
==========  ================  =================
512 x 288   109,874           3,550,484
256 x 144   28,434            919,748
==========  ================  =================

The frame figures include the last readout, box filter and sampler, with the
analysis stream and the map store never stalling.
