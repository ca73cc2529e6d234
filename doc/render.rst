Render and accumulation
=======================

Four render units (``amv_ewa_unit``) turn splat jobs into weighted subpixel
contributions. Each unit feeds its own fully associative cache
(``amv_l1_cache``), the four caches feed the sliding window of panel rows
(``amv_window``), and the window hands retired rows to the normalizer
(``amv_normalize``), which divides value sums by weight sums into 10-bit codes.
The filter is the EWA splat of the reference paper *Hybrid ASIC/FPGA System for
Fully Automatic Stereo-to-Multiview Conversion using IDW*, Sections III-D and
IV-E. Every step below is integer arithmetic, and the reference model follows
it bit for bit.

In the formulas, ``>>`` is an arithmetic shift to the right (it rounds toward
minus infinity), ``msb(v)`` is the position of the highest set bit of a
positive integer, and ``a mod n`` lies in ``0 .. n-1`` for every integer a.

Coordinates
-----------

Panel pixel px is centred at x = px and panel row l at y = l. Subpixel column
k = 3 px + c carries colour c (0 red, 1 green, 2 blue) and is centred at
x = px + (c - 1)/3, so green sits on the pixel centre. The render units work
horizontally in subpixel units, in which column k is centred at 3x + 1 = k.
The view of subpixel column k in panel row l is (A k + B l + C) mod N, with A,
B, C and N from the ``LATTICE`` register.

EWA unit
--------

The unit takes one splat job a cycle (``AMV_SPLAT`` record). Its fields are the
panel position x, y (signed, 6 fraction bits), the Jacobian J00, J01, J10, J11
(signed, 12 fraction bits, J00 = dx/du, J01 = dx/dv, J10 = dy/du, J11 = dy/dv),
the colour codes R, G, B, the view v and the end-of-row flag. The frame
context supplies the panel width PW and height PH, the lattice and
``SIGMA2_DISP`` (written SD below, u8.8).

Centre
~~~~~~

::

   X  = 3 x + 64
   kc = (X + 32) >> 6          fx = X - 64 kc
   lc = (y + 32) >> 6          fy = y - 64 lc

kc and lc are the nearest subpixel column and row, and fx, fy lie in
-32 .. 31. A splat emits nothing when v >= N, kc < -64, kc > 3 PW + 63,
lc < -16 or lc > PH + 15.

Covariance
~~~~~~~~~~

The interpolation variance sigma_i^2 is 623/4096 (0.1521, sigma_i = 0.39).
Covariances are in panel pixels squared with 12 fraction bits::

   P00 = J00^2 + J01^2
   P01 = J00 J10 + J01 J11
   P11 = J10^2 + J11^2
   C00 = (623 P00) >> 24       C01 = (623 P01) >> 24       C11 = (623 P11) >> 24
   S00 = max(C00, 16 SD)       S11 = max(C11, 16 SD)       S01 = C01
   det = max(S00 S11 - S01^2, 1)

The adaptive anti-aliasing raises each diagonal to at least SD and leaves the
off-diagonal term alone. det has 24 fraction bits.

Reciprocal and inverse square root
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both come from tables of 65 entries with linear interpolation. For a
positive integer v with e = msb(v)::

   m = v << (15 - e)  when e <= 15,   m = v >> (e - 15)  otherwise
   i = (m >> 9) - 64                  (0 .. 63)
   f = m & 511
   interp(T) = T[i] - (((T[i] - T[i+1]) f) >> 9)

The tables hold, for i = 0 .. 64, values rounded to the nearest integer::

   RECIP[i] = 2^16 x 64 / (64 + i)                 (65536 down to 32768)
   RSQE[i]  = 2^16 / sqrt(1 + i/64)                (65536 down to 46341)
   RSQO[i]  = 2^16 / sqrt(2 + i/32)                (46341 down to 32768)

For det, with e = msb(det) and h = e >> 1::

   rinv = interp(RECIP)
   rs   = interp(RSQE) when e is even, interp(RSQO) when e is odd

With det standing for its real value det x 2^-24, 1/det is close to
rinv x 2^(8 - e) and 1/sqrt(det) to rs x 2^(-4 - h).

Conic
~~~~~

The exponent is evaluated as q9 = 9 q, where q is the usual quadratic form
(v - w)^T Sigma^-1 (v - w), with the horizontal distance dX in subpixels and
the vertical distance dy in rows. The coefficients have 12 fraction bits::

   ca = sat20(scale(S11 rinv))
   cb = sat21(scale(-6 S01 rinv))
   cc = sat20(scale(9 S00 rinv))
   scale(t) = t >> (e - 8)  when e >= 8,   t << (8 - e)  otherwise

sat20 clamps to 0 .. 2^20 - 1 and sat21 to -(2^20 - 1) .. 2^20 - 1.

Normalization factor
~~~~~~~~~~~~~~~~~~~~

The weight of a splat is scaled by abs(det J) / sqrt(det Sigma). The constant
1/(2 pi) of the paper cancels in the normalizer and is left out. The factor has
13 fraction bits::

   NJ = abs(J00 J11 - J01 J10)
   nf = min((NJ rs) >> (15 + h), 65535)

Bounding box
~~~~~~~~~~~~

The box reaches about 3 sigma from the nearest row and column, and is clipped
to 7 rows and 23 subpixel columns on each side::

   ry = number of r in 1 .. 7  with (2r - 1)^2 x 4096 <  36 S11
   rx = number of r in 1 .. 23 with (2r - 1)^2 x 4096 < 324 S00

The box holds the rows lc - ry .. lc + ry and the columns klo = kc - rx to
khi = kc + rx.

Lattice enumeration
~~~~~~~~~~~~~~~~~~~

In row l, the first column of view v at or after klo is klo + d(l), where d(l)
is the one value in 0 .. N-1 with (A (klo + d) + B l + C) mod N = v. The row's
candidates are k = klo + d(l) + N j for j = 0 .. M-1, with::

   M  = 1 + number of j in 1 .. 23 with N j <= 2 rx
   RP = floor(24 / M)                     rows per pass
   P  = ceil((2 ry + 1) / RP)             passes

Only the candidates with k <= khi can emit. Box row rr (0 .. 2 ry) holds
c(rr) of them, the number of j in 0 .. M-1 with d(l) + N j <= 2 rx, which is M
or M - 1. The unit evaluates 24 lanes per cycle, and the lanes are laid out in
one of two ways.

* Packed, when the c(rr) add up to 24 or fewer. The splat takes one pass. Lane
  i takes the i-th candidate with k <= khi, counted row by row from row 0 and
  by j within a row, and the lanes above the last candidate are unused.
* By rows, otherwise. In pass p (0 .. P-1), lane i takes box row
  rr = p RP + floor(i / M) and candidate j = i mod M, and is used when
  i < RP M and rr <= 2 ry.

A lane's subpixel is column k in row l = lc - ry + rr. A splat of P passes
holds the unit input for P cycles. At N = 9 and the default anti-aliasing a
box has 9 rows and M = 3, so laid out by rows it takes two passes. Packed, it
holds 21 to 24 candidates and takes one, unless B is a multiple of 9.

Weight and value
~~~~~~~~~~~~~~~~

A used lane computes::

   dX = 64 (k - kc) - fx           dy = 64 (l - lc) - fy
   xx = (dX dX) >> 6      xy = (dX dy) >> 6      yy = (dy dy) >> 6
   q9 = max((ca xx + cb xy + cc yy) >> 12, 0)
   w  = min((nf EXP[q9 >> 4]) >> 19, 8191)

It emits a contribution when k <= khi, 0 <= k < 3 PW, 0 <= l < PH,
q9 < 5184 (q < 9) and w > 0. The contribution holds the column k, the row l,
the weight w and the value w x code, where code is R, G or B for k mod 3 equal
to 0, 1 or 2. The exponent table is generated (``scripts/gen_render_tables.py``)
and holds, for i = 0 .. 323::

   EXP[i] = round(2^16 exp(-(2 i + 1) / 144))

which is exp(-q/2) at the middle of each step of q9/4. A weight stays below
6800 for any Jacobian, since abs(det J)/sqrt(det Sigma) never exceeds
1/sigma_i^2.

Output groups
~~~~~~~~~~~~~

Each pass leaves the unit as one group of 24 lanes: a lane mask and one
``AMV_CONTRIB`` record a lane, in lane order, the end-of-row bit clear. A pass
in which no lane emits is dropped. All subpixels of a group differ.

An end-of-row job leaves as a token group: mask zero, the end-of-row bit set
in lane 0, and lane 0's row field set to bits 17:6 of the job's y (its integer
row, taken modulo 4096). The warp interpolation puts there the panel row at
which the unit's next source row lies before warping. A token row of 4095 ends
the unit's frame. Tokens and groups leave in job order.

The unit adds every emitted weight to a 48-bit emitted-weight count, cleared
at frame start.

L1 cache
--------

Each unit's cache (``amv_l1_cache``) merges the contributions of nearby splats
that fall on the same subpixel, so that fewer records reach the window. It
holds 64 entries in a ring in allocation order, from the oldest (the head) to
the newest (the tail). An entry holds a subpixel (row and column), its weight
and value sums and the number of contributions merged into it (1 to 8). An
entry with 8 contributions is full. It takes no further contribution and
waits for its turn to leave, and a later contribution to its subpixel takes a
new entry. The cache never holds two entries that are not full for one
subpixel. Eight contributions of at most 8191 keep the weight sum within 16
bits and the value sum within 26.

Groups pass through a compare stage and a merge stage, one group a cycle. The
compare stage matches every lane against the entries in the ring that are not
full, and against the new entries of the group in the merge stage. A lane
hits when one of them holds its subpixel, and misses otherwise. While the
merge stage holds a token, every entry belongs to the row segment before it,
so no entry is matched. In the merge stage a group is accepted when its misses fit into
the free entries, which are those neither held in the ring nor waiting to be
read out. Every hit then adds its weight and value to its entry and counts
one more contribution, and the misses take new entries at the tail in lane
order, lowest lane first. A group that does not fit waits and is compared
again in the next cycle, because entries that it hit may have left.

The subpixel compare against the ring is made one cycle ahead, in the cycle
in which the group's addresses are loaded into the compare stage. It takes
the entry addresses as they will be after that cycle's fills and registers
one match flag for each lane and entry, so that the compare stage starts from
these flags and its timing is that of the counts and the merge selection.
The flags equal a compare in the compare stage itself, so the rules above
are unchanged.

Eviction
~~~~~~~~

Entries leave from the head, oldest first, up to four a cycle. Evicted
entries leave the ring at once and pass as one group through an evict stage
and a read stage, one cycle each, into the output buffer (two groups of four
records). They stay in their places until the read stage reads them. A group
compared in the cycle of an eviction can therefore still hit an evicted
entry, and its merge reaches the entry before the entry is read. In each
cycle the cache evicts n entries, where h is the number held in the ring:

=================================================  ======================
Condition, first that applies                      n
=================================================  ======================
The evict stage holds a group that cannot move     0
on to the read stage
The merge stage holds a token, or a group that     min(4, h)
does not fit (not in the cycle it is compared
again)
h > 40, so fewer than 24 entries would be free     min(4, h - 40)
for the next group
Otherwise                                          0
=================================================  ======================

Eviction ahead of need keeps room for a whole group of 24 misses, so that in
steady state a group is accepted every cycle while old entries leave. A token
waits in the merge stage until at most three entries are held. It then leaves
with them as the last record of their output group, so every record of a row
segment is ahead of its token. A token record has the end-of-row bit set, the
token's row, and zero in the column, weight and value fields. A frame-end
token carries the frame tag of the frame that it ends, like the records ahead
of it. The cache does not evict for any other reason.

The output follows from the input and from the cycles in which
``l1_out_ready`` was low, not from the input alone. The window's sums do not
depend on the order of records, so only the rules above and the place of
tokens are guaranteed.

Ports and parameters
~~~~~~~~~~~~~~~~~~~~

================  =====  =====  ==============================================
Port              Dir    Width  Description
================  =====  =====  ==============================================
``clk``           in     1      Core clock
``rst_n``         in     1      Reset, asynchronous assertion
``l1_in_valid``   in     1      Group from the EWA unit
``l1_in_ready``   out    1      Group taken, low during reset
``l1_in_mask``    in     24     Lanes in use
``l1_in_data``    in     1656   One ``AMV_CONTRIB`` record a lane
``l1_out_valid``  out    1      Output group valid
``l1_out_ready``  in     1      Output group taken
``l1_out_mask``   out    4      Records present, a prefix
``l1_out_data``   out    280    Four accumulation records, record 0 oldest
``l1_level``      out    7      Entries held, including evicted entries not
                                yet read out
================  =====  =====  ==============================================

=============  =======  ======================================================
Parameter      Default  Meaning
=============  =======  ======================================================
``ENTRIES``    64       Entries, a power of two
``ENTRY_W``    6        log2 of ``ENTRIES``
``RESERVE``    24       Free entries that eviction keeps for the next group
``MERGE_MAX``  8        Contributions that make an entry full
=============  =======  ======================================================

The formal harness reduces ``ENTRIES``, ``RESERVE`` and ``MERGE_MAX``. The
product uses the defaults, since 8 contributions is the limit of the record's
weight field.

Rate
~~~~

``make unit-l1_cache`` sends a stream built by the render model for unit 0 at
full size (two source row pairs of views 0, 4 and 8, 3840x2160 panel, N = 9,
``SIGMA2_DISP`` 351) through the cache with an always-ready sink.

=========================  ==============
Figure                     Measured
=========================  ==============
Splats                     11,520
Contributions a splat      12.9
Groups a splat             1.0
Records a splat            4.62
Groups a cycle             0.861
=========================  ==============

Each subpixel of a row pair leaves exactly once, which is the least possible
because a token flushes the cache. The output's four records a cycle then
limit the unit to about 0.86 splats a cycle, against the 0.62 that full rate
needs.

Accumulation records
~~~~~~~~~~~~~~~~~~~~

A cache and the window pass records of ``AMV_ACC_REC_W`` (70) bits: the 69-bit
contribution record with the frame tag in bit 69. A port carries up to four
records a cycle as one group (``valid``, ``ready``, a 4-bit mask and four
records, record i in bits 70 i + 69 .. 70 i). The mask is a prefix, so records
0 .. n-1 are present, record 0 is the oldest, and the whole group moves when
``valid`` and ``ready`` are both high. A token record is always the last record
of its group. The frame tag is the number of frame-end tokens (row 4095) that
the cache has passed, modulo 2, so every record of one frame carries the same
tag, and the window knows from each unit's tokens which tag to expect.

Window
------

The window holds 48 panel rows of weight sums (24 bits) and value sums
(34 bits) for every subpixel. Row l lives in slot l mod 48. Subpixel column k
lives in bank k mod 32 at address 360 (l mod 48) + (k >> 5), and each bank
holds 48 x 360 words at full size (48 x 3 ``PANEL_W_MAX`` / 32 in general, so
``PANEL_W_MAX`` must be a multiple of 32). Each bank applies one operation a
cycle: a contribution as a read-modify-write, or a read-and-clear for the
retire or the sweep. A later operation on the same address sees the new sums
through forwarding.

After a reset the window clears every address of every bank before it takes
the first contribution, because RAM contents are unknown at power-up. This
takes 48 x 360 cycles at full size. A frame start during that clear is not
needed, since every counter is still at its reset value, but an early end
during it is kept and taken once the clear is over, so that the first frame
still ends with ``win_discard_done`` when its input ends within the first
17.3 k cycles after the reset.

Input ports and bank queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the four render units has its own port. A group of up to four records
enters a register slice, where the bank address of every record has already
been formed. From the slice the whole group is written into the unit's bank
queues in one cycle, each record into the queue of its bank, behind the
records of the same group that go to the same bank. Every unit has one queue
for every bank (128 queues of 4 entries), so records of one unit to one bank
stay in order. A group is taken only when every queue it needs has room for
all of its records in that bank. Four entries is the least depth that takes a
group of four records to one bank.

A token is the last record of its group. It is held in the port until every
record of its unit ahead of it has left the queues, and the unit takes no
further group meanwhile. The token row then becomes the unit's token row
``T``. A frame-end token (row 4095) also flips the frame tag that the window
expects from that unit, and the unit takes no further group until the next
``win_frame_start``.

Bank pipeline
~~~~~~~~~~~~~

Every bank has the same pipeline. In the select stage the bank takes, in this
order of priority, a sweep address, a retire subpixel, or the oldest record of
one of the four unit queues, the units taking turns (round robin). In the
classify stage a selected record of row l is compared with the bank's two row
counters, ``started`` (one past the last row whose retire has reached the bank)
and ``done`` (one past the last row whose retire has passed through it):

* late when l < ``started``, and dropped;
* early when l >= ``done`` + 48, and dropped;
* accumulated otherwise.

A dropped record adds its weight to the late or early weight sum and one to the
late or early count. Any other operation then issues into the bank's
read-modify-write, described below. A record counts as applied from that
issue on: the written flags and the sweep take that point, and every later
operation on its word sees its sums.

Bank read-modify-write
~~~~~~~~~~~~~~~~~~~~~~

Each bank keeps its words in a staged RAM (``amv_ram_tree``, see *Staged RAM*
in the synthesis description) with ``BANK_LEVELS`` = 2 register levels and
groups of ``BANK_GROUP_DEPTH`` = 2,048 words. At full size the 17,280 words of
58 bits make nine groups, eight of 2,048 words and one of 896, and the address
and write data reach each group through its own registers. A read issued in
cycle t returns its data in cycle t + 5, so the loop from a read to the write
of the new sums is 2 x ``BANK_LEVELS`` + 3 = 7 cycles:

========  =========  ==========================================================
Stage     Cycle      Work
========  =========  ==========================================================
Issue     t          Read issued, address compared with the 7 operations ahead
1         t + 1      Youngest match at a distance of 2 to 7 selected
2 to 4    t + 2 to   Read in the RAM's stages, the selection carried along
          t + 4
5         t + 5      Base word registered: the selected kept word, or the read
6         t + 6      Operation just ahead applied if it has the same address,
                     sums added, or zero for a clear
7         t + 7      Write issued, old sums of a clear leave the bank
========  =========  ==========================================================

A read misses every write issued less than 8 cycles before it, because that
write has not yet passed the RAM's stages. The bank therefore keeps the word of
its write stage and of its last five writes, which together are every write
that reaches the RAM between an operation's read and its add. At issue the
address is compared with all seven operations ahead, one comparator a stage.
The next stage keeps only the youngest match at a distance of 2 to 7, and that
choice travels with the operation to stage 5, where a one-hot multiplexer of
seven words picks the base. The operation just ahead (distance 1) forms its
sums in the same cycle, so its match is applied at the adder in stage 6. A
retire or sweep clear is a write of zero and is forwarded in the same way. The
bank still applies one operation a cycle, and each operation on a word, at any
distance from the one before, adds exactly once. ``BANK_LEVELS`` must be at
least 1.

Retiring
~~~~~~~~

Rows are retired in order from row 0. A row is retired pixel by pixel from
pixel 0, one pixel a cycle, as three read-and-clear operations on the three
adjacent banks of its subpixels. The old sums leave through per-bank retire
queues of 16 entries and are joined again into one record a pixel toward the
normalizer, with the start-of-frame flag on the first pixel of the frame and
the end-of-line flag on the last pixel of each row. A pixel's credit is out for
about 11 cycles from its issue through the bank to the join, and fewer entries
would slow the retire below one pixel a cycle. A pixel is issued only when its
three banks have room in their retire queues, so backpressure from the
normalizer never drops a sum.

Row R may start its retire when R + margin < T for all four units, margin
being ``OUT_DELAY[21:16]``. In the inline build it must also have been granted:
each ``win_retire_grant`` pulse allows one more row. ``win_out_wait`` is high in
every cycle in which a granted row waits only for the token rule, and drives
``CNT_OUT_WAIT``. A unit may start a source row whose nominal panel row is Y
only when Y + margin < ``win_retire_row`` + 48, where ``win_retire_row`` is the
next row to retire. The retire row depends only on source rows already
finished. The two rules progress together only while 2 x margin < 48. A unit
that waits to start the source row at nominal row Y lets every row R with
R + margin < Y retire, so the retire row reaches Y - margin, and the unit may
then start when Y + margin < Y - margin + 48. From a margin of 24 rows
neither rule can advance once the first rows are retired, at any vertical
step. Two more conditions hold the rules back. No row past the panel height
PH is retired, so a source row whose nominal row plus the margin reaches
PH + 48 never starts. In the inline build a row must also be granted, and the
first grant needs ``OUT_DELAY`` input lines, which the line buffer can hold
only as far as four lines behind the last source row that the throttle lets
start before any retire. The configuration check refuses every margin that
breaks one of these rules (doc/interface.rst, Supported range of the inline
build).

Once row PH - 1 has been retired and its last pixel has left, the window
pulses ``win_frame_done``. The frame is closed once, in addition, the
frame-end token of every unit has been applied, and the window then pulses
``win_frame_closed``. When the image reaches below the panel, the units render
its lower source rows after the last panel row has left, and their records to
rows already retired are dropped as late up to the frame-end tokens.
``win_frame_closed`` can then follow ``win_frame_done`` by many source rows.
When every token comes before the last pixel, both pulses come in the same
cycle. An early end ends with ``win_discard_done`` and never with
``win_frame_closed``.

Frame start and early end
~~~~~~~~~~~~~~~~~~~~~~~~~

``win_frame_start`` sets every row counter and token row to zero and clears
the per-frame sums. When a frame ends early, ``win_discard`` makes the window
finish the pixel row it is retiring and retire no further row. It keeps
applying records of the ending frame until the frame-end token of each of the
four units has been applied. After four more cycles, in which the last records
issue into the banks and set their written flags, it steps through the 48 row
slots. It reads
and clears every address of a slot whose written flag is set, the banks in
parallel (360 cycles a slot at full size), and passes any other slot in one
cycle. Records still in the bank pipelines reach the sweep's clears by
forwarding. The sweep adds the weight read to the discarded-weight sum, and
``win_discard_done`` follows once the old sums of its last clear have left the
banks and been added. No record is taken until the next ``win_frame_start``.

Each row slot has a written flag. A record applied to a bank sets the flag of
its row's slot, unless the retire of that row has begun, and the first pixel
of a row's retire resets it a cycle later, after every record marked before it
has landed. The sweep resets the flag of each slot that it clears. A record of
a row whose retire has begun lands ahead of that bank's clear of the row, so
its flag would outlive the row, and a record of the row 48 below is applied
only after every clear of the row in its bank. The sweep after an early end
therefore costs 360 cycles for each row that holds contributions and 48
cycles for the rest: at most 17.3 k cycles at full size, and 53 cycles for a
frame that never rendered, so two early ends in a row cost one clear at most.
The clear after reset still clears every address, and its weight is added to
no sum, so it is counted in no frame.

Records carry the frame tag of their unit. The bound checker asserts that every
record taken carries the tag that its unit is expected to send, and that no
record of a frame whose clear has begun reaches a bank. It also counts, from
the bank operations alone, the addresses of each slot that hold a record, and
asserts that the sweep passes over no slot that holds one and that the window
is empty after an early end.

Weight sums
~~~~~~~~~~~

=====================  ============================================
Sum (48 bits)          Holds
=====================  ============================================
``win_sum_in``         Weight of every record taken from a unit
``win_sum_retired``    Weight read by retire operations
``win_sum_late``       Weight dropped as late
``win_sum_early``      Weight dropped as early
``win_sum_discard``    Weight read by the discard sweep
=====================  ============================================

At ``win_frame_closed`` or ``win_discard_done``, ``win_sum_in`` equals the
sum of the other four, and equals the emitted weight of the four render units.
At ``win_frame_done`` the sums can still lack records that are dropped as late
after the last pixel.
A subpixel weight sum cannot wrap, since it would take about 2,500 peak
weights on one subpixel.

Every sum and drop count changes nine cycles after the event that adds to it
(a group taken, a record dropped, a pixel joined, or a bank word read by the
sweep). The inputs of an event are added in pairs, one level of six a cycle,
and each 48-bit sum is added in two halves a cycle apart. The end pulses
(``win_frame_done``, ``win_frame_closed`` and ``win_discard_done``) are
delayed to match, so every event before the cycle that raises a pulse is in
the sums when the pulse is asserted. ``win_frame_start`` clears the sums, the
additions still in the pipeline and a frame close not yet pulsed.

Ports and parameters
~~~~~~~~~~~~~~~~~~~~

=======================  ===  =====  ==============================================
Port                     Dir  Width  Description
=======================  ===  =====  ==============================================
``clk``, ``rst_n``       in   1      Core clock and reset
``cfg_panel_w``          in   12     Panel width PW in pixels
``cfg_panel_h``          in   12     Panel height PH in rows
``cfg_m2m``              in   1      Memory-to-memory build, no grants needed
``cfg_margin``           in   6      Margin of the token rule
``win_frame_start``      in   1      Start of a frame
``win_retire_grant``     in   1      One more row may be retired (inline)
``win_discard``          in   1      Early end of the frame
``win_discard_done``     out  1      Early-end clear finished
``win_frame_done``       out  1      Last pixel of the frame has left
``win_frame_closed``     out  1      Last pixel has left and every unit's
                                     frame-end token has been applied, the
                                     frame's sums are complete
``win_retire_row``       out  12     Next row to retire
``win_out_wait``         out  1      A granted row waits for the token rule
``win_in_valid``         in   4      Group valid, one bit a unit
``win_in_ready``         out  4      Group taken, one bit a unit
``win_in_mask``          in   16     Records present, 4 bits a unit (a prefix)
``win_in_data``          in   1120   Records, 280 bits a unit (four records of
                                     ``AMV_ACC_REC_W`` bits)
``win_out_valid``        out  1      Joined pixel valid
``win_out_ready``        in   1      Normalizer ready
``win_out_data``         out  176    Three subpixel sums and the flags
                                     (``AMV_RSUM_W``)
``win_sum_*``            out  48     Weight sums, as above
``win_count_late``       out  32     Records dropped as late
``win_count_early``      out  32     Records dropped as early
=======================  ===  =====  ==============================================

======================  ========  ================================================
Parameter               Default   Use
======================  ========  ================================================
``PANEL_W_MAX``         3840      Widest panel, a multiple of 32
``ADDR_W``              15        Bank address width, enough for
                                  48 x 3 ``PANEL_W_MAX`` / 32 words
``QUEUE_DEPTH``         4         Entries of each bank queue (at least 4)
``QUEUE_PTR_W``         2         log2 of ``QUEUE_DEPTH``
``RETIRE_DEPTH``        16        Entries of each retire queue
``RETIRE_PTR_W``        4         log2 of ``RETIRE_DEPTH``
``BANK_LEVELS``         2         Register levels of each bank's staged RAM
``BANK_GROUP_DEPTH``    2048      Words of each group of a bank's staged RAM
======================  ========  ================================================

Throughput
~~~~~~~~~~

At full size the four caches send about 9.5 records a cycle and the retire
reads about 2.6 subpixels a cycle, so the banks are loaded to about 38% of
their capacity. ``make unit-window`` measures the rates on a 64x40 panel with
random columns. Each unit offers a full group in every cycle.

=========================================  ================  ===============
Case                                       Records a cycle   Pixels retired
                                           per unit          a cycle
=========================================  ================  ===============
One unit, four adjacent subpixels a group  4.00              \-
Four units, no retire (50% bank load)      3.98 to 4.00      \-
Four units beside the retire (59% load)    3.98 to 3.99      1.00
Retire alone                               \-                1.00
=========================================  ================  ===============

Normalizer
----------

The normalizer takes one pixel a cycle (three weight and value sums) and
emits the 32-bit pixel {2'b0, R, G, B} with its start-of-frame and end-of-line
flags. For each subpixel with weight sum W and value sum V::

   code = ZERO_CODE                                        when W = 0
   code = min((V r + 2^(15 + e)) >> (16 + e), 1023)        otherwise

where e = msb(W) and r = interp(RECIP) of W, as above.

Render stage
------------

``amv_render_stage`` is the render path of either build as one module for
``amv_core``, and the parameter ``INLINE`` selects the build. The warp
interpolation hands splat jobs to the four EWA units by view number modulo 4.
Each unit feeds its own L1 cache, the four caches feed the window, and the
window hands retired rows to the normalizer. Only the texture source and the
pixel sink differ between the builds:

=========  ==========================================  ==========================
Build      Texture source                              Pixel sink
=========  ==========================================  ==========================
m2m        ``amv_frame_fetch`` reads the rendered      ``amv_frame_writer``
           frame (frame n-2 of the slot) from DRAM     writes the panel frame
Inline     ``amv_line_buffer`` holds the last lines    ``out_*`` toward
           of the frame stream                         ``amv_panel_out``
=========  ==========================================  ==========================

Both sources deliver the texture in the order of the frame stream, left view
row y and then right view row y, one 32-bit pixel {2'b0, R, G, B} at a time.

Frame flow
~~~~~~~~~~

You start a frame with a one-cycle ``rs_start`` while ``rs_busy`` is low, and
every unit starts in the next cycle. A start while the stage is busy is
ignored. The register set, frame record, warp slot, warp validity and scratch
base must hold until ``rs_done``. The stage takes these fields from them:

=====================================  ===========================================
Source                                 Use
=====================================  ===========================================
Descriptor input address and stride    Texture rows of the rendered frame (m2m)
``IN_SIZE``, ``IN_FORMAT[0]``          View size and packing of the texture
Warp slot, validity, scratch base      Warp read, identity warp when not valid
``PANEL_SIZE``, ``LATTICE``,           Render units, window and frame writer
``SIGMA2_DISP``
``OUT_DELAY[21:16]``                   Window margin of the retire rule
``ZERO_CODE``                          Normalizer
Descriptor output address and stride   Panel frame (m2m)
=====================================  ===========================================

A row is retired only behind the end-of-row tokens of all four units, that
is, once the row plus the margin lies above every unit's last token row. In
the m2m build this rule alone paces the retire. The stage pulses ``rs_done``
once the warp interpolation, the texture engine, the window and the frame
writer have all reported the end of the frame. The window reports it with
``win_frame_closed``, after every unit's frame-end token, and the frame writer
after the write response of the last burst. A frame read from memory never
ends early.

Inline build
~~~~~~~~~~~~

The frame stream (``vid_*``) fills the line buffer, a FIFO of
``LINE_DEPTH`` pixels. It stores two pixels in each word of a single-port RAM
(``amv_ram_1rw``), so that the one port serves a write and a read in every two
pixels. A line that ends on the first pixel of a word closes the word at once,
with a flag that marks its second pixel as absent, so every complete line is
in the RAM when its last pixel is taken. A word is written in the cycle after
it closes, and a read waits while a write takes the port. The reads fill a
queue of four words, from which one pixel a cycle leaves. A pixel is taken
whenever the RAM has room for another word, so the input stalls only when the
RAM is full. Lines of odd length leave half a word unused, so the buffer then
holds slightly fewer than ``LINE_DEPTH`` pixels. The buffer
hands out only whole lines, so the warp interpolation starts source row y
once line y has arrived and, as in m2m, once the warp band of that row has
been fetched. At full size the buffer holds 16,384 pixels, about four
1920-pixel line pairs. That covers the clear after an early end (about two
input lines), the render lag and the warp band fetch, during which the next
frame keeps arriving.

The render of a frame starts at ``rs_start``, which the frame scheduler gives
shortly before the input start of frame is let in, together with the newest
complete warp slot and its validity. After an early end the scheduler gives it
only once the render of the ended frame is done, which can be up to the length
of the clear after the start of frame. The line buffer drops what is left of
an earlier frame up to the start-of-frame pixel of the rendered frame, and
passes the frame from there. A start of frame with another one behind it in
the buffer belongs to a frame that ended early and is not rendered, so it is
dropped too, even before its first line is complete. The buffer never passes a
second start of frame, so the frame after it waits in the buffer until the
next ``rs_start``. Note that every input frame must get its ``rs_start`` or be
followed by a later start of frame, because a frame that has neither stalls
the input once the buffer is full. In ``amv_core`` this holds by
construction: the stream input drops at the port every frame that the
scheduler does not render (a frame refused for its configuration, or one that
arrives while the block is stopped), and the scheduler withholds a render
only from a frame that has itself ended early.

Rows leave at the pace of ``amv_panel_out``. Each ``out_retire_grant`` pulse
allows one more row, and the window retires that row only when the retire
rule above also holds. The stage counts the grants from the input start of
frame and hands them to the window once the window runs that frame, because
an early end can hold the next render start past the first grants of its
frame. Grants that come after an early end and before the next input start of
frame are dropped, because they pace the ended frame, and a grant kept from
them would let the window retire the first row of the next frame ahead of its
delay.
``out_wait`` is high in each cycle in which a granted row waits for a
render unit, and it drives ``CNT_OUT_WAIT``. The stage pulses ``rs_done``
when the warp interpolation has finished, the window has closed the frame
(``win_frame_closed``) and the last row has left toward the panel output.

Early end
~~~~~~~~~

``vid_frame_abort`` ends the rendered frame early. It is a one-cycle pulse,
asserted after the last pixel of the ended frame has been taken and no later
than the cycle in which the next start of frame is taken. In response:

1. The line buffer stops the texture stream and drops the rest of the ended
   frame, both what it holds and what still arrives up to the next start of
   frame.
2. The warp interpolation issues no further job, so every unit stops at a
   splat boundary, and it sends each unit the frame-end token (row 4095). The
   warp fetch issues no further read and waits for its reads in flight.
3. Each L1 flushes at that token, so no entry of the frame is left behind.
4. The window, told by ``win_discard``, finishes the row it is retiring,
   starts no other, and takes contributions until the frame-end token of
   every unit has arrived. It then clears every live row into
   ``SUM_DISCARD`` and pulses ``win_discard_done``.
5. The stage pulses ``rs_done`` with the sums of the truncated frame once the
   window has pulsed ``win_discard_done``. A frame close that the window
   reported before ``win_discard`` is set aside, because the clear still
   follows and the next frame start must not cut it short.

The output frame carries the rows retired before the early end and no
others, and the next frame renders in full. This holds also when every row
of the output has left before the early end while the units still render
source rows below the panel, because the next frame starts only after their
frame-end tokens and the clear. A pulse while the stage is idle,
or while it still clears the window after an earlier early end, only makes the
line buffer drop the rest of the input frame. In ``amv_core`` the input keeps
flowing into the line buffer during the clear: the next slot starts as soon
as the analysis has aborted the ended frame, and the next render starts when
this one is done.

Weight sums and drop counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rs_sums_load`` pulses with ``rs_done`` and carries the five 48-bit sums of the
frame for ``SUM_EMITTED`` to ``SUM_DISCARD``. The emitted sum is the total of
the four units' emitted weight, and the others are the window's own sums. For
every frame the emitted sum equals the retired, late, early and discarded sums
together, and the bound checker asserts this at each ``rs_sums_load``. The
sums are complete then, because ``rs_done`` waits for ``win_frame_closed`` or,
after an early end, ``win_discard_done``.

The window can drop up to four contributions a cycle, while ``CNT_LATE`` and
``CNT_EARLY`` count one a cycle. The stage therefore keeps the drops it has not
yet passed on and raises ``rs_cnt_late_inc`` or ``rs_cnt_early_inc`` once for
each of them. ``rs_done`` waits until both are low, so the counters are
complete when the frame is reported done. ``rs_late_event`` pulses in every
cycle in which the window counted a drop, for the ``LATE`` interrupt bit.

Reset
~~~~~

A core reset in mid-frame drops the frame. After it the window clears every
bank address, which takes 48 x 3 ``PANEL_W_MAX`` / 32 cycles, and takes no
contribution until it has finished. A start in the first cycle after the reset
is taken, and the frame waits for the window.

Ports and parameters
~~~~~~~~~~~~~~~~~~~~

=========================  =====  =====  =============================================
Port                       Dir    Width  Description
=========================  =====  =====  =============================================
``clk``, ``rst_n``         in     1      Core clock and reset
``rs_start``               in     1      Start pulse
``rs_set``                 in     992    Register set of the frame
``rs_frame``               in     158    Frame record, descriptor in bits 144:0
``rs_warp_slot``           in     2      Warp slot to read
``rs_warp_valid``          in     1      Warp present and of the frame's size
``rs_scratch``             in     40     Scratch base
``rs_busy``                out    1      From the start until the done pulse
``rs_done``                out    1      End of the frame
``rs_sums_load``           out    1      Sums valid, with ``rs_done``
``rs_sum_*``               out    48     Emitted, retired, late, early and
                                         discarded weight of the frame
``rs_cnt_late_inc``        out    1      One late contribution
``rs_cnt_early_inc``       out    1      One early contribution
``rs_late_event``          out    1      A drop in the window this cycle
``wf_*``                   \-     \-     Read client ``AMV_RID_WARP_FETCH``
                                         (``arvalid``, ``arready``, ``araddr``,
                                         ``arlen``, ``rvalid``)
``tex_*``                  \-     \-     Read client ``AMV_RID_TEXTURE``, as above
``rd_*``                   in     \-     Read data shared by both read clients
                                         (``rdata``, ``rresp``, ``rlast``)
``fw_*``                   \-     \-     Write client ``AMV_WID_FRAME_WRITER``
                                         (``awvalid``, ``awready``, ``awaddr``,
                                         ``awlen``, ``wvalid``, ``wready``,
                                         ``wdata``, ``wstrb``, ``bvalid``,
                                         ``bresp``)
``vid_valid``              in     1      Frame stream pixel valid (inline)
``vid_ready``              out    1      Frame stream pixel taken
``vid_data``               in     32     Pixel {2'b0, R, G, B}
``vid_sof``, ``vid_eol``   in     1      Start of frame, end of line
``vid_frame_abort``        in     1      The input frame ended early (pulse)
``out_retire_grant``       in     1      One more row may retire (pulse)
``out_valid``              out    1      Normalized pixel valid (inline)
``out_ready``              in     1      Normalized pixel taken
``out_data``               out    32     Pixel {2'b0, R, G, B}
``out_sof``, ``out_eol``   out    1      First pixel of the frame, last of a row
``out_wait``               out    1      A granted row waits for a render unit
=========================  =====  =====  =============================================

The memory clients are idle in the inline build, and the ``vid_*`` and
``out_*`` ports in the m2m build.

=================  ========  ================================================
Parameter          Default   Use
=================  ========  ================================================
``PANEL_W_MAX``    3840      Widest panel, sets the depth of the window banks
``WINDOW_ADDR_W``  15        Window bank address width, enough for
                             48 x 3 ``PANEL_W_MAX`` / 32 words
``INLINE``         0         1 selects the inline build
``LINE_DEPTH``     16384     Line buffer size in pixels (inline)
``LINE_ADDR_W``    14        Line buffer address width
=================  ========  ================================================

A test with a 640x360 panel sets 640 and 13, and the inline test keeps four
640-pixel lines (2560 and 12).

Measured results
~~~~~~~~~~~~~~~~

``make unit-render_stage`` renders four frames of 320x180 side-by-side view
pairs from ffmpeg test sources into a 640x360 panel with nine views, through
the real read and write arbiters and the DRAM model with random ready, latency
and gaps between read beats. The warps are 32x18 with random displacements.
The written frame is compared pixel by pixel with the bit-accurate render
model fed by the bit-accurate warp interpolation model, and subpixel by
subpixel with the float64 EWA model of the same warp words. Every frame also
checks its emitted weight against the model and how the window split it into
retired, late, early and discarded weight.

Unit 0 renders three of the nine views (172,980 splats a frame at this size),
the other units two. The third frame is reset 150,000 cycles after its start,
while its output is being written, and started again in the first cycle after
the reset. A fourth frame runs with a margin of zero and a vertical warp of
8 view pixels, so that the window drops contributions as late and as early. It
is not compared with the model, which does not follow the drops, but its
emitted weight is, together with the sums and the counter pulses. A fifth
frame (mandelbrot, random warp) is checked in the same way. Its image reaches
4 rows below a 356-row panel at a margin of 1 row, so that its last source
rows are dropped as late on the last panel rows after they have left. In the
run after the frame close was added it took 230,107 cycles with 34,973 late
and 920 early contributions.

=====================  =================  ===========  ================  ========
Frame                  Warp               Cycles       Within 2 codes    Misses
=====================  =================  ===========  ================  ========
testsrc2               Random             1,094,619    99.958%           288
mandelbrot             Absent             1,117,790    100.000%          0
smptehdbars, reset     Twice baseline     1,075,381    99.956%           305
testsrc2, zero margin  Vertical 8 pixels  967,793      not compared      \-
=====================  =================  ===========  ================  ========

Every compared frame matches the bit-accurate model in every pixel, and every
weight emitted is retired. The drop frame counts 726,017 late and 243,073
early contributions. Cycles run from the start pulse to ``rs_done``, so unit 0
renders about 0.16 splats a cycle at this size.

Full-size rate
~~~~~~~~~~~~~~

``make unit-render_stage-full`` measures the render rate at full size. It
renders the first 24 rows of a 1080p side-by-side frame (testsrc2, 1920-pixel
view rows) into a 3840-wide panel with nine views, N = 9, ``SIGMA2_DISP`` at
351 (1.37) and a margin of 16 rows. The frame passes through the texture read,
the warp fetch and interpolation, the four render units, their L1 caches, the
window, the normalizer and the frame writer, with the DRAM model at 90% ready
and up to 12 cycles of latency. The warp is a 192x108 grid for the whole
1080-row view. Its horizontal displacement is a smooth disparity field of up to
24 view pixels, and its vertical displacement a keystone that reaches 5.5 view
pixels at the corners, opposite in the two views. The panel is cut to 64 rows,
which hold every contribution of the band, so that the retire of empty rows
does not lengthen the run.

The run checks every pixel of the written frame and the emitted weight against
the bit-accurate model, checks that all of the emitted weight is retired with
no late, early or discarded weight, and checks that unit 0 took the model's
number of splats. It then prints these figures, each line with the prefix
``full:``:

* the cycles per input line of every unit, from the end-of-row token of source
  row 3 to that of row 19, divided by 16;
* the cycles per input line of unit 0 by cause (below);
* records per splat leaving the L1 caches, and passes per splat of unit 0;
* the bank load over the same rows, which is the records and retire operations
  taken by the window per bank and cycle;
* the retire path, which is the pixels retired and the cycles in which the
  normalizer or the frame writer held the stage before it;
* an m2m frame estimate, the cycles of the band plus 1,056 more input lines at
  the measured rate.

The run fails when unit 0 needs more than 8,889 cycles per input line or the
frame estimate exceeds 10.0 M cycles. Each cycle of unit 0 is counted under
the first cause that applies:

=======================  ====================================================
Cause                    Unit 0 in that cycle
=======================  ====================================================
Job taken                Takes a splat job
Extra raster pass        Holds a splat for a second or later pass
L1 flush                 Is held while its L1 evicts behind an end-of-row token
Window backpressure      Is held while the window refuses its L1's record
L1 eviction              Is held while its L1 evicts to make room
Retire throttle          Has no job, because the row waits for the retire row
Warp band wait           Has no job, because the row waits for its warp band
Texture wait             Has no job, because the texture read is behind
Other unit full          Has no job, because another unit's job FIFO is full
Row start and pipeline   Has no job at a row start, a token or the pipeline fill
=======================  ====================================================

With ``FULL_PLUSARGS=+frontend`` the run measures the warp interpolation and
the render units alone. Every group is taken as soon as it is offered and the
retire throttle is held open. The frame then cannot finish, so only the emitted
weight is checked against the model.

The cycle figures below are per input line of unit 0, which renders 5,760
splats in each. The first two columns were measured with the earlier L1 cache
of one record a cycle and the 16-bank window, before and after the lanes were
packed (before packing every splat at this geometry took two passes). The
third column is the design as it stands, with four records a cycle from each
64-entry L1 cache into the 32-bank window. The last column is the front end
alone.

=========================  ============  ============  ============  ============
Figure                     Two passes    Packed        Four records  Front end
=========================  ============  ============  ============  ============
Cycles per input line      35,749        35,747        6,720         5,763
Job taken                  5,761         5,761         5,761         5,761
Extra raster pass          5,760         0             0             0
L1 flush                   35            37            11            0
Window backpressure        478           500           0             0
L1 eviction                23,713        29,448        947           0
Row start and pipeline     0             0             0             2
Other causes               0             0             0             0
Records per splat, unit 0  4.93          4.93          4.48          \-
Records per splat, all     4.60          4.60          4.45          \-
Passes per splat           2.000         1.000         1.000         1.000
Bank load                  0.172         0.172         0.435         \-
Band frame (cycles)        959,205       958,745       305,208       \-
m2m frame estimate         38.7 M        38.7 M        7.40 M        \-
=========================  ============  ============  ============  ============

With one record a cycle out of each L1 cache, the caches set the rate. With
four, unit 0 takes 6,720 cycles per input line against the 8,889 of 1080p60
(0.857 splats a cycle), and the rest of its stalls are L1 evictions that wait
for room. The figures of the third column were measured again once the window
banks were staged (a 7-cycle read-modify-write loop) and came out the same but
for the band, which took 305,208 cycles instead of 305,212. The window's banks run at 43.5 % of their capacity, below the
budget of about 60 %, and no L1 waits for the window. The normalizer and
the frame writer never held the stage before them (245,760 pixels retired in
245,760 cycles), so the retire of one pixel a cycle keeps pace. On their own,
the warp interpolation and render units take 5,763 cycles per input line
(0.999 splats a cycle), with no wait for texture or warp bands.

Inline build
~~~~~~~~~~~~

``make unit-render_stage_inline`` runs the inline build of the stage with
the real ``amv_panel_out`` and a panel clock of 594 MHz. The same 320x180 view
pairs, nine views, 32x18 warps and 640x360 panel are used, with a margin of 16
rows and a vertical step of 2. The frame stream sends one pixel a cycle with
random gaps (85 % valid), each 640-pixel line in a line period of 8,889
cycles (1080p60), and 20 blank lines between frames. The panel sink takes at
most one row in each 4,400-cycle panel line. Every complete output frame is
compared pixel by pixel with the bit-accurate model, and every frame's sums
with its emitted weight.

The second frame ends early in line 98, which follows line 97 at once so
that the render is inside row 97 while it arrives. The testbench ends the frame
at the first pixel boundary of line 98 at which the L1 cache of every unit
holds entries, which it reads through the hierarchy, and fails if none comes
before the line is complete. In the run below that is after 65 pixels. The
third frame follows at once. The fourth is reset 300,000 cycles after its start of frame and sent
again from its first pixel. That pixel is presented in the first cycle after
the reset and waits one cycle there, because the line buffer's ready comes
from a flop that is low in reset.

=======================  ======  ===========  ==========================  =========
Frame                    Delay   Cycles       Output                      Waits
=======================  ======  ===========  ==========================  =========
testsrc2                 10      1,777,804    360 rows, exact             0
mandelbrot, early end    10      \-           177 rows, exact             0
smptehdbars              10      1,777,804    360 rows, exact             0
testsrc2, reset          16      1,777,805    360 rows, exact             0
=======================  ======  ===========  ==========================  =========

Cycles run from the input start of frame to ``rs_done``. No frame drops a
contribution as late or early, no granted row waits, the input never stalls
and the panel sees no underrun. The frame that ends early emits 2,357,071,142
of weight, of which 2,154,058,508 is retired and 203,012,634 discarded, and
its stage is done 1,941 cycles after the early end. The run is that of the
staged window banks. Before them the same frame ended early after 63 pixels
and its stage was done 3,468 cycles after the early end, with the same weights. Note that unit 0 renders
960 splats a line here against 5,760 at full size, so these waits say nothing
about the full-size render rate.
