Feature analysis, matching and binning
======================================

The analysis path finds corners on the analysis luma of both views, describes
each with a 256-bit Walsh-Hadamard descriptor, matches left features to right
features by Hamming distance, and sorts the matches into per-vertex bins in
DRAM for the constraint assembly. The method follows the SKB subsystem and the
correspondence binning of "Hybrid ASIC/FPGA System for Fully Automatic
Stereo-to-Multiview Conversion using IDW" (Sections III-B and IV-C), with a
Harris-type corner score in place of the box-filter scale space.

Three units make up the path:

==================  ==================================================  ============================
Unit                Modules                                             Rate
==================  ==================================================  ============================
Features            ``amv_features`` with ``amv_corner``, ``amv_nms``,  one analysis pixel per cycle
                    ``amv_wh_desc`` and ``amv_tile_cap``
Matcher             ``amv_matcher``                                     16 Hamming distances per
                                                                        cycle
Binner (x2)         ``amv_binner``, one per view                        one match per cycle, one bin
                                                                        word written per cycle
==================  ==================================================  ============================

Every rule below is exact integer arithmetic. The reference model follows it
bit for bit, and the unit tests compare every record.

Analysis image and stream
-------------------------

The analysis image is W x H = 512 x 288 pixels, or 256 x 144 when
``IN_FORMAT[2]`` is set. Luma L(x, y) is the 8-bit ``AMV_APIX`` luma field,
with x counting pixels from the left and y lines from the top.

The analysis stream must alternate the views line by line: line y of the left
view, then line y of the right view, for y = 0 to H - 1. The first pixel of
each view's line 0 carries start of frame and the last pixel of every line
carries end of line. The features unit counts x and y itself and relies on
these flags only to restart its counters, so you must present complete frames
(the input unit pads or crops lines before this point, and a frame that ends
early is aborted, see *Frame abort*).

Inline build
~~~~~~~~~~~~

The inline build runs the same units on the frame stream of the stream input,
which ``amv_analysis_stage`` takes in place of the frame reader when its
``INLINE`` parameter is set (see *Unit interfaces*). The stream is shared with
the render, and a pixel moves only when both take it.

The path takes one pixel a cycle as long as the saliency unit's ring of 32
lines per view has room. At 512 x 288 the saliency unit needs 3.55 M cycles a
frame (``make unit-saliency``), about 12.3 k cycles for each analysis line of
both views. At 1080p60 side-by-side input an analysis line (3.75 input lines
of 8,889 cycles) arrives every 33 k cycles, so the ring does not fill and the
analysis does not hold the stream. After the last input line the saliency unit
still processes the last stripe of both views, a little over 0.22 M cycles,
which ends inside the vertical blanking of 45 lines (0.40 M cycles). The next
start of frame therefore does not wait for the analysis. These figures are
worked out from the unit measurements and were not run at full size in the
inline build.

A stream that delivers a frame faster than the saliency unit can take it is
held. The analysis stage test sends 320 x 180 clip frames at one pixel a cycle
with gaps, about 0.14 M cycles of input, while the 256 x 144 saliency unit
needs 0.92 M cycles a frame. The analysis then holds the stream for about
0.60 M cycles of each frame (``make unit-analysis_stage``).

Frame abort
~~~~~~~~~~~

In the inline build an early start of frame aborts the analysis of the ended
frame (``vid_frame_abort`` from the stream input), so that the input never
waits for missing lines. The stage then works through these steps:

1. It closes its gate to the frame stream and drops every pixel that is left
   of the ended frame. It stops issuing bin writes, and it offers no new map
   write.
2. It waits until every bin write that the binners have issued has sent its
   data, and until an offered map write has been taken. The responses still
   owed are taken by the stage and not passed to the binners, which after the
   reset count only their own. Responses of one ID return in order, so the
   first ones to arrive are those of the ended frame.
3. It holds the unpacker, scaler, features, matcher, both binners and the
   saliency unit in reset for two cycles, through a reset synchronizer, which
   drops their partial state and the rest of the frame at once.
4. Four cycles later, with no pixel of the ended frame left in the stream, it
   gives its done pulse with ``ana_truncated`` set and ``ana_scene_cut``
   clear.

The scene-cut detector is not reset. It drops its partial sums and keeps the
thumbnail rows that the ended frame wrote, with the key and sample count of
the last complete frame, so that the next frame is compared over the whole
thumbnail (see *Scene cut*). An abort takes about ten cycles plus the time
that the issued bin writes take to send their data, which waits only on the
write data channel, not on the responses. The ended frame's sets
are taken again by the next frame, so whatever it wrote is overwritten before
a solve reads it.

Between the steps the frame scheduler starts the next slot only when the done
pulse has come, so no pixel of the new frame reaches a unit before the units
have left reset. The bound checker asserts that no pixel enters the unpacker
during an abort, that the units are reset with no bin or map write in flight,
and that no bin or map write is offered into a set that a solve still reads.

Corner score
------------

A pixel is interior when 8 <= x <= W - 9 and 8 <= y <= H - 9. The score of
every other pixel is zero. For an interior pixel, with integer arithmetic and
no rounding:

==========================================================  ========================================
Quantity                                                    Definition
==========================================================  ========================================
gx(x, y)                                                    L(x + 1, y) - L(x - 1, y)
gy(x, y)                                                    L(x, y + 1) - L(x, y - 1)
Sxx, Syy, Sxy                                               sums of gx^2, gy^2 and gx gy over the
                                                            3 x 3 window centred on (x, y)
A, B, C                                                     Sxx >> 4, Syy >> 4, Sxy >> 4, where >>
                                                            on a negative Sxy rounds toward minus
                                                            infinity
R                                                           A B - C^2 - ((A + B)^2 >> 4)
score                                                       0 when R <= 0, else min(R >> 10, 65535)
==========================================================  ========================================

R lies between -2^31 and 2^31, so a 33-bit signed datapath holds it. All luma
reads of an interior pixel lie inside the image, so no border rule is needed.

Non-maximum suppression and threshold
-------------------------------------

Pixel p = (x, y) with score s(p) is a candidate when all of the following hold:

* s(p) > T, where T is ``FEAT_CFG[15:0]``;
* s(p) > s(q) for the four neighbours before p in scan order, (x - 1, y - 1),
  (x, y - 1), (x + 1, y - 1) and (x - 1, y);
* s(p) >= s(q) for the four neighbours after p, (x + 1, y), (x - 1, y + 1),
  (x, y + 1) and (x + 1, y + 1).

Of two equal neighbouring maxima the one earlier in scan order is kept. Since
T >= 0 and the score is zero outside the interior, every candidate is an
interior pixel. Two candidates are never horizontally adjacent.

Tile cap
--------

The image is divided into tiles of 16 x 16 pixels, tile (x >> 4, y >> 4). The
candidates of one tile are ranked by score, higher first, and equal scores by
scan order (smaller y, then smaller x). The first K of that ranking are kept as
features, with K = min(``FEAT_CFG[19:16]``, 8). K = 0 keeps none.

Descriptor
----------

The descriptor of a feature at (x, y) covers the 16 x 16 patch of columns
x - 8 to x + 7 and lines y - 8 to y + 7, split into 4 x 4 cells. Cell (i, j),
with i the cell column and j the cell row, both 0 to 3, holds the pixels
L(x - 8 + 4i + c, y - 8 + 4j + r) for r, c = 0 to 3.

Each cell is transformed with the 16 two-dimensional Walsh-Hadamard kernels of
order 4, in sequency order. With

====  =================
u     h_u[0..3]
====  =================
0     +1  +1  +1  +1
1     +1  +1  -1  -1
2     +1  -1  -1  +1
3     +1  -1  +1  -1
====  =================

the response of kernel k = 4u + v is R_k = sum over r and c of
h_u[r] h_v[c] L(r, c), so u selects the vertical and v the horizontal pattern.
Bit 16 (4j + i) + k of the descriptor is set when R_k > 0. Bit 0 is the lowest
bit of the ``AMV_FEAT`` descriptor field. Kernel 0 is the cell sum, so its bit
is set for every cell that is not entirely black.

Feature stream
--------------

Features leave ``amv_features`` as ``AMV_FEAT`` records:

============  =========  ======================================================
Field         Bits       Contents
============  =========  ======================================================
x             8:0        Column in analysis pixels
y             17:9       Line in analysis pixels
score         33:18      Corner score
descriptor    289:34     Descriptor, bit b at 34 + b
view          290        0 left, 1 right
mark          291        End-of-tile-row marker, carries no feature
last          292        Set on the marker of the frame's last tile row
============  =========  ======================================================

A frame has H / 16 tile rows. For each tile row t in turn, the unit sends the
left view's features of that row, a left marker, the right view's features and
a right marker. Within a view the tiles go from left to right, and within a
tile the features go in rank order. A marker has y = 16 t, its view bit, and x,
score and descriptor zero. It is sent even for a tile row without features, so
a frame without features consists of H / 8 markers. The right marker of the
last tile row has ``last`` set.

Matching
--------

Let tol = min(``MATCH_CFG[20:16]``, 16), dmin and dmax the signed fields of
``MATCH_RANGE``, and thr = ``MATCH_CFG[8:0]``. For a left feature l at
(xl, yl) in tile row t, a right feature r at (xr, yr) of the same frame is a
candidate when abs(yr - yl) <= tol and dmin <= xl - xr <= dmax. Every such right
feature lies in tile row t - 1, t or t + 1, because tol is at most 16.

The distance of a candidate is the number of bits in which the two descriptors
differ, 0 to 256. Candidates are taken in the order of the feature stream:
tile row t - 1, then t, then t + 1. The best candidate is the first one with
the smallest distance, b. The second-best distance s is the smallest distance
among all other candidates, or 256 when there is only one candidate. The left
feature is matched when it has at least one candidate and b <= thr. Its
confidence is

    confidence = min(255, ((s - b) << ``MATCH_CFG[27:24]``) + 1)

so a match never has confidence zero. A right feature may be the best candidate
of several left features, and each of those matches is kept.

Coordinates of a match are converted from analysis pixels to view pixels in
the u12.2 format, with sx = ``ANA_STEP[15:0]`` and sy = ``ANA_STEP[31:16]``
(u4.12):

    X = clamp((((2x + 1) sx) >> 11) - 2, 0, 16383)

    Y = clamp((((2y + 1) sy) >> 11) - 2, 0, 16383)

which maps the centre of analysis pixel x to view position (x + 0.5) sx - 0.5,
truncated to a quarter pixel. X and Y never decrease as x and y grow.

Match stream
~~~~~~~~~~~~

The matcher drives one stream per binner. Each record is ``AMV_MATCH_REC_W``
bits wide:

============  =========  ======================================================
Field         Bits       Contents
============  =========  ======================================================
source x      13:0       Source point, view pixels, u12.2
source y      27:14
target x      41:28      Target point, view pixels, u12.2
target y      55:42
confidence    63:56      1 to 255 for a match, 0 on a marker
mark          64         Progress marker, carries no match
last          65         Set on the frame's last marker
============  =========  ======================================================

The left binner's stream has the left point as source and the right point as
target, and the right binner's stream has them swapped. Both streams carry the
same records in the same order. After the left features of tile row t have been
matched, their matches are sent in the order of the left features, and then one
marker. The marker's source y is the converted line of a bound that no later
match of the frame goes below: Y(16 (t + 1)) on the left stream and
Y(max(0, 16 (t + 1) - tol)) on the right stream. All its other fields are zero.
The marker of the last tile row has ``last`` set.

The matcher also pulses ``match_count_inc`` once for every match, for
``CNT_MATCHES``.

Binning
-------

The grid has C = ``GRID_SIZE[7:0]`` columns and h = ``GRID_SIZE[22:16]`` rows of
vertices. A match goes to the cell that contains its source point, computed
with the reciprocals ``GRID_RECIP`` (rx and ry, u0.16) and no divide:

    cx = min((X rx) >> 18, C - 2)

    cy = min((Y ry) >> 18, h - 2)

where X and Y are the source coordinates of the record as u12.2 integers. The
match is stored in the bin of the cell's upper-left vertex (cx, cy), vertex
number n = cx h + cy.

A bin holds at most four matches. Its matches are ranked by confidence, higher
first, and equal confidences in arrival order. A new match enters when the bin
holds fewer than four, or when its confidence is above the lowest one held. In
the second case the lowest-ranked match (lowest confidence, latest arrival
among equals) leaves. Entry i of the bin word (bits 64 i + 63 to 64 i) holds the match of rank
i, in the ``AMV_MATCH`` layout of bits 63:0, and unused entries are zero.

Writing the bins
~~~~~~~~~~~~~~~~

Each binner writes its view v to the bin set s of the frame, at

    scratch base + 0xA_2000 (2 s + v) + 32 n

with one single-beat write per vertex. The binner keeps a window of 16 cell
rows on chip. On a marker with source y Yb, every vertex row below
cb = min((Yb ry) >> 18, h - 2) that has not been written yet is written, row by
row, with cx ascending in each row. On the last marker every remaining vertex
row up to h - 1 is written. Vertex row h - 1 and vertex column C - 1 are never
the upper-left corner of a cell, so their words are always empty. Every vertex
word of the set is thus written exactly once per frame, empty or not, and a
frame without matches writes C h empty words.

A match whose cell row is 16 or more rows beyond the oldest row not yet written
cannot be held and is dropped, and ``bin_dropped`` pulses. No drop occurs while

    (16 + 2 tol) x (``ANA_STEP[31:16]`` / 4096) <= 14 x (``GRID_STEP[31:16]`` / 256)

which holds for the supported 1080p settings (tol = 3, 3.75 view lines per
analysis line, 10 view lines per cell gives 82.5 <= 140).

A binner issues a write only while the scheduler's ``bin_start_allowed`` is
high, and only with the word already in its buffer. Writes of the set wait
while it is low, and the match streams back up behind them. The binner pulses
``bin_done`` one cycle after the write response of the frame's last word, and
only then may the feeder read the set. A write response other than OKAY pulses
``bin_error``.

Scene cut
---------

The scene-cut detector ``amv_scene_cut`` compares the luma thumbnail of each
analysed frame (see *Luma thumbnail* in the input unit's description) with the
thumbnail of the previous analysed frame, which it keeps on chip. With N the
number of samples the frame delivered, L and P the new and the stored luma of
each sample, and T = ``SCENE_CUT[15:0]`` (u8.8), the frame is a scene cut when

    256 x sum of abs(L - P) > T x N

This is the mean absolute difference compared with T, exactly and without a
divide. The detector keeps it as a running sum of 256 abs(L - P) - T, one term
per sample, and reports a cut when the sum ends above zero. A threshold of
0xFF00 or more never gives a cut, and a threshold of zero gives one whenever
any sample has changed.

A frame is compared only with a stored thumbnail of the same ``IN_SIZE``, the
same ``GRID_SIZE`` and the same number of samples, and otherwise gives no cut.
In every case its samples replace the stored ones, so after a change of view or
grid size the next frame is compared with the first frame of the new size. A
core reset empties the store, and the first frame after it gives no cut.

A frame that ends early is aborted with ``cut_abort``, held high for at least
one cycle after its last sample. The samples that it delivered stay in the
store, in place of the previous frame's samples at those vertices, but its
partial sum is dropped, it gets no answer, and the store keeps the size and
sample count of the last complete frame. The next complete frame is therefore
compared over the whole store: with the ended frame where its rows arrived and
with the frame before it elsewhere. A cut at a switch of source, the usual
cause of an early start of frame, is reported for the first complete frame of
the new source.

The detector takes one sample per cycle and is always ready, except during a
reset and in the first cycle after it. Vertex (c, r) is kept at address
192 r + c. You pulse ``thumb_end`` (the scaler's done pulse) in or after the
cycle in which the frame's last sample is taken, and samples taken after that
cycle belong to the next frame. Nine cycles after ``thumb_end`` the detector
pulses ``cut_done`` for one cycle, with ``cut_flag`` set for a cut. The
configuration inputs must stay stable from the first sample of a frame until
its ``cut_done``, so the next frame's samples may follow the end pulse at once
only when its configuration is the same.

The thumbnail is a staged RAM (``amv_ram_tree``) of eleven groups of 2,048
words behind two register levels, so the stored luma of a sample returns five
cycles after the sample is taken. A sample writes its new luma in the same
access that reads the old one, and the word written never depends on the word
read, so the detector needs no forwarding. A later sample's read sees every
earlier write, as with a single RAM. An abort drops every sample still in the
pipeline from the sum, while their writes have already been issued and stay.

Ports
-----

Configuration inputs are taken from the frame's register set and must stay
stable while a frame is in the unit.

``amv_features``
~~~~~~~~~~~~~~~~

=====================  =====  ======================  ===========================
Port                   Dir    Width                   Description
=====================  =====  ======================  ===========================
``clk``, ``rst_n``     in     1                       Core clock and reset
``cfg_small``          in     1                       ``IN_FORMAT[2]``
``cfg_threshold``      in     16                      ``FEAT_CFG[15:0]``
``cfg_cap``            in     4                       ``FEAT_CFG[19:16]``
``pix_valid``          in     1                       Analysis pixel
``pix_ready``          out    1
``pix_data``           in     ``AMV_APIX_W``
``feat_valid``         out    1                       Feature or marker
``feat_ready``         in     1
``feat_data``          out    ``AMV_FEAT_W``
=====================  =====  ======================  ===========================

``amv_matcher``
~~~~~~~~~~~~~~~

=======================  =====  ====================  ===========================
Port                     Dir    Width                 Description
=======================  =====  ====================  ===========================
``clk``, ``rst_n``       in     1                     Core clock and reset
``cfg_threshold``        in     9                     ``MATCH_CFG[8:0]``
``cfg_tolerance``        in     5                     ``MATCH_CFG[20:16]``
``cfg_conf_shift``       in     4                     ``MATCH_CFG[27:24]``
``cfg_disp_min``         in     10                    ``MATCH_RANGE[9:0]``
``cfg_disp_max``         in     10                    ``MATCH_RANGE[25:16]``
``cfg_step_x``           in     16                    ``ANA_STEP[15:0]``
``cfg_step_y``           in     16                    ``ANA_STEP[31:16]``
``feat_valid``           in     1                     From ``amv_features``
``feat_ready``           out    1
``feat_data``            in     ``AMV_FEAT_W``
``left_valid``           out    1                     Stream to the left binner
``left_ready``           in     1
``left_data``            out    ``AMV_MATCH_REC_W``
``right_valid``          out    1                     Stream to the right binner
``right_ready``          in     1
``right_data``           out    ``AMV_MATCH_REC_W``
``match_count_inc``      out    1                     One pulse per match
=======================  =====  ====================  ===========================

``amv_binner``
~~~~~~~~~~~~~~

The parameter ``VIEW`` (0 left, 1 right) selects the bin block and the AXI ID
(``AMV_WID_BINNER_L`` or ``AMV_WID_BINNER_R``, given by the arbiter port it is
connected to).

=======================  =====  ====================  ===========================
Port                     Dir    Width                 Description
=======================  =====  ====================  ===========================
``clk``, ``rst_n``       in     1                     Core clock and reset
``cfg_scratch``          in     40                    Scratch base
``cfg_bin_set``          in     1                     The frame's bin set
``cfg_grid_cols``        in     8                     ``GRID_SIZE[7:0]``
``cfg_grid_rows``        in     7                     ``GRID_SIZE[22:16]``
``cfg_recip_x``          in     16                    ``GRID_RECIP[15:0]``
``cfg_recip_y``          in     16                    ``GRID_RECIP[31:16]``
``bin_start_allowed``    in     1                     From the scheduler
``match_valid``          in     1                     From ``amv_matcher``
``match_ready``          out    1
``match_data``           in     ``AMV_MATCH_REC_W``
``aw_valid``             out    1                     Write client, single-beat
``aw_ready``             in     1                     bursts (``aw_len`` zero)
``aw_addr``              out    40
``aw_len``               out    8
``w_valid``              out    1
``w_ready``              in     1
``w_data``               out    256
``w_strb``               out    32                    All ones
``b_valid``              in     1
``b_resp``               in     2
``bin_done``             out    1                     Last response of the frame
``bin_dropped``          out    1                     Match dropped, window full
``bin_error``            out    1                     Response not OKAY
``bin_count``            out    16                    Matches of the frame that
                                                      were not dropped, from
                                                      ``bin_done`` on
=======================  =====  ====================  ===========================

``amv_scene_cut``
~~~~~~~~~~~~~~~~~

=======================  =====  ====================  ===========================
Port                     Dir    Width                 Description
=======================  =====  ====================  ===========================
``clk``, ``rst_n``       in     1                     Core clock and reset
``cfg_view_w``           in     11                    ``IN_SIZE[10:0]``
``cfg_view_h``           in     11                    ``IN_SIZE[26:16]``
``cfg_grid_cols``        in     8                     ``GRID_SIZE[7:0]``
``cfg_grid_rows``        in     7                     ``GRID_SIZE[22:16]``
``cfg_threshold``        in     16                    ``SCENE_CUT[15:0]``
``thumb_valid``          in     1                     Thumbnail record from the
``thumb_ready``          out    1                     scaler (``sc_thumb_*``)
``thumb_data``           in     23
``thumb_end``            in     1                     Thumbnail complete (pulse)
``cut_abort``            in     1                     Drop the frame's sum, keep
                                                      its samples (level)
``cut_done``             out    1                     Answer for the frame (pulse)
``cut_flag``             out    1                     Scene cut, with ``cut_done``
=======================  =====  ====================  ===========================

Storage and latency
-------------------

=====================  ==============================================  ============
Store                  Organisation                                    Size
=====================  ==============================================  ============
Luma lines             4 lines x 2 views x 512 x 8 bits                32 kbit
Score lines            2 lines x 2 views x 512 x 16 bits               32 kbit
Candidate delay        4 lines x 2 views x 512 x 16 bits               64 kbit
Cell sign lines        4 x 2 views x 512 x 48 bits (3 line delays)     192 kbit
Tile lists             2 tile-row buffers x 2 views x 32 tiles         28 kbit
Tile descriptors       2 x 2 views x 32 tiles x 8 x 256 bits           256 kbit
Matcher left features  2 tile rows x 256 x 274 bits                    137 kbit
Matcher right          4 tile rows x 256 x 274 bits                    274 kbit
features
Bin window (x2)        16 cell rows x 192 x 256 bits                   768 kbit
Bin word flags (x2)    16 cell rows x 192 flags, in flops              3 kbit
Scene-cut thumbnail    20736 x 8 bits                                  162 kbit
=====================  ==============================================  ============

The features of tile row t leave once line min(16 t + 22, H - 1) of their view
has entered the unit. The stream stalls only when the output has been held back
for longer than one tile row. A tile row of left features is matched once the
right marker of the next tile row has arrived (the last row of the frame once
its own right marker has). The matcher holds 16 left features against each
streamed right candidate, so a tile row of n left and m candidate features
takes about (n / 16) (m + 40) cycles, well below the 16 k cycles per tile row
of the input at 512 x 288.

A binner takes one record per cycle. Each match updates its bin in the window
by a read, a merge and a write. The window holds 3,072 words of 256 bits (16
cell rows of 192 cells, word 192 r + c for cell row r mod 16 and column c) in
192 fakeregfile_64x64 macros. It is built with the staged wrapper
``amv_ram_tree`` (see *Synthesis and timing*, *Staged RAM*) in 12 groups of 256 words, each
group 16 macros (4 deep by 4 wide), with two fan-out and two merge levels, so
a read returns 5 cycles after it is issued. The merge runs in the cycle the
word returns and the write is issued one cycle later, so an operation is in its
loop for 7 cycles and a read does not see the writes of the 6 operations issued
just before it.

Each operation therefore looks, when it issues, for the newest of those 6 that
has the same word, and at its merge takes that one's merged word in place of
the read data. The binner keeps its last 6 merged words for this. Matches of
one cell are kept at any distance, consecutive cycles included, and nothing is
held. A word flushed by a marker takes part in the same way, as a write of an
empty bin, so a match that reuses the window row of a row just written out
starts from an empty bin.

A marker holds the stream while its rows are written out, at one word per
cycle as long as the arbiter takes them. Words leave through a 16-entry buffer,
whose slots are taken when the read issues, so that the 7-cycle loop still
leaves a word a cycle. ``bin_done`` follows the last response by one cycle.

========================  ================================================
Window figure             Value
========================  ================================================
Words, width              3,072 x 256 bits
Macros                    192 fakeregfile_64x64, 12 groups of 16
Read latency              5 cycles (``WIN_LEVELS`` = 2)
Operations forwarded      the 6 issued just before
Flush rate, full grid     20,736 words in 20,737 cycles (``make unit-binner``)
========================  ================================================

Resets
------

A core reset clears every unit of the path. Lines, tile lists, matcher buffers
and bin windows are not cleared and need not be, because every frame writes
what it reads. After the reset the features unit takes pixels again from the
next start of frame on, and the matcher and binners start a new frame with the
first record they receive. Each window word of a binner has a flag, cleared
by the reset and when the word is written out, so a bin never starts with
matches of an earlier frame. A frame that was in the path at the reset is lost
and its bins are incomplete, so the scheduler must not hand it to the solve.
