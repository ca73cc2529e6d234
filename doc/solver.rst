Solver datapath and LDLT engine
===============================

The solver arithmetic lives in ``rtl/solver``. Every operator follows the
rules of *Solver number format* bit for bit and is a
fixed-latency pipeline with a valid bit and a tag that travels with the data.
None of them can stall, so a caller that needs backpressure reserves room for
its results before it issues.

Operators
---------

==================  =======  ===================================================
Module              Latency  Structure
==================  =======  ===================================================
amv_mul_24x24       3        Four 12x12 partial products, halves summed apart,
                             carries of the lower half added last. With
                             ``COPY_INPUTS`` set, a first stage of operand copies
                             (one pair for each partial product) makes it 4.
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
The lane registers its significands only inside the multiplier, where every
partial product has its own copy (``COPY_INPUTS``), so that no operand bit
drives the recoding of two products. The addend is one more leaf. The leaves
enter a binary tree of partial-carry-save adders with 8-bit segments, each of
which keeps a two-bit carry for the segment above, and the tree is registered
after every second level. Two stages then resolve the saved carries with a carry prefix over the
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
no rotation of the banks is needed. Each bank is one register-file macro behind
the RAM wrapper, and the issue stage keeps a separate copy of the read enable
and read row for every group of 16 banks, so that no register drives all 112.

Scoreboard
~~~~~~~~~~

An op issues only when every operand it reads has been written back:

* an op reading or writing row i waits while an L element of row i is in flight;
* W waits for D_c, and D_{c+1} waits for the W products;
* z_c waits for z_{c-1};
* every op of column c waits until 22 cycles after D_c issued.

Results return in issue order, so one pending bit per row and one bit each
for D, z and W are enough. The row bits cover every 7-bit row index, and those
from 112 up are never set. A column may start only when one of four
record slots is free, which is how output backpressure reaches the issue.

Measured rate
~~~~~~~~~~~~~

The unit test (``make unit-ldlt_engine``) compares every record with the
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
minutes to compute, so it runs outside the regular test, with the same
testbench, as ``make unit-ldlt_engine-full``.

Solver memory manager
---------------------

``amv_solver_mem`` keeps the L/y records of both engines in DRAM and writes the
warps. One instance serves both engines. For each engine it holds a record
writer (``amv_solver_ly_write``), a reverse prefetcher (``amv_solver_ly_read``)
and a warp writer (``amv_solver_warp_write``), and it owns six AXI clients:
reads ``AMV_RID_SOLVER0`` and ``AMV_RID_SOLVER1``, writes ``AMV_WID_SOLVER0``,
``AMV_WID_SOLVER1``, ``AMV_WID_WARP0`` and ``AMV_WID_WARP1``. Its client ports
are packed in that order, so they connect to arbiter slots 2 and 3 (read) and
1 to 4 (write) without reordering.

Buffers and problems
~~~~~~~~~~~~~~~~~~~~

Each engine has two L/y buffers at the offsets of the scratch layout in
*Aude-MVS interface specification*. Engine e solves problems 2e and 2e + 1 of a
frame, and buffer b of engine e always carries problem 2e + b, which also
selects the warp region that the problem's warp words are written to. The solve
control starts every problem with two handshakes per engine:

1. ``factor_start`` names the buffer that the next factorization goes into. It
   is accepted only when the engine's record writer is idle (every burst of the
   previous problem has its response) and the buffer is not being read. After
   it, the engine's records are taken on ``rec_in``.
2. ``back_start`` names the buffer to read back. It is accepted only when a
   factorization has been started into that buffer since it was last read, and
   when the prefetcher and the warp writer of the engine are idle. After it,
   records leave on ``rec_out`` and warp words are taken on ``warp``.

You can raise ``back_start`` as soon as the engine has sent its last record.
The prefetcher then waits for the write responses on its own, as described
below. The normal order is therefore factorize into 0, then read 0 while
factorizing into 1, then read 1.

``ly_writing`` and ``ly_reading`` show each buffer's state (bit 2e + b). A
buffer is being read from the ``back_start`` handshake until the last read beat
of its bottom chunk has returned, and ``factor_start`` into it is refused
during that time.

Record writes
~~~~~~~~~~~~~

A problem of n columns fills 14 n beats from the buffer base. The writer treats
them as one stream and writes aligned 512-byte chunks, so every burst has 16
beats except the last one of a problem, and no burst crosses a 4 KB page even
where a 448-byte record does. It requests a burst only when all of the burst's
beats sit in its 32-beat FIFO. Write responses of one ID return in order, so
each response advances the buffer's written-through point by one chunk.

Reverse prefetch
~~~~~~~~~~~~~~~~

The prefetcher requests the chunks of a buffer from the top down and delivers
the records from column n - 1 down to 0, each record as 14 beats in ascending
order with ``rec_out_last`` on the fourteenth. A chunk is requested only when
both of these hold:

* the chunk lies below the written-through point of its buffer;
* the 256-beat ring (``amv_ram_1r1w``, 16 chunks) has room, meaning the chunk
  16 above it has been delivered in full.

With no backpressure from backward substitution, up to 16 bursts of 16 beats
are in flight, which covers about 250 cycles of read latency at one beat per
cycle. A record is delivered once the chunk that holds its first beat and all
chunks above it have returned.

Warp writes
~~~~~~~~~~~

Warp words arrive last vertex first, as backward substitution produces them.
The warp writer counts rows down from h - 1 and columns down from c - 1, and
places row r of column c at byte ``4 (112 c + r)`` of the problem's region in
the frame's warp slot. It gathers eight words into one beat and writes each beat
as a single-beat burst with byte strobes for the rows that exist, so the padding
rows h to 111 are never written. A problem is done when its last warp word has
been taken and its last write response has returned. ``warp_done`` pulses once
the fourth problem since ``solve_start`` is done, which makes the slot complete.

Abort and reset
~~~~~~~~~~~~~~~

``abort_req`` comes from the deadline watchdog and is held until
``abort_ack``. From the cycle after the request the manager issues no new
request, drops incoming records and warp words (their ready is high), empties
``rec_out`` (its valid falls, as in a reset) and finishes every burst it has
already requested. ``abort_ack`` rises when no request is valid, no burst is
open and no write beat is owed, and every buffer and the completion count are
then cleared.

During a core reset, no handshake is accepted, ``rec_in_ready`` and
``warp_ready`` are low and no valid is raised. A start presented in the first
cycle after the reset is accepted at the second rising edge of ``clk``.

Ports
~~~~~

``E`` is the number of engines (2). Per-engine fields are packed with engine 0
in the lowest bits.

========================  =====  ========  =========================================
Port                      Dir    Width     Description
========================  =====  ========  =========================================
``scratch_page``          in     28        Scratch base, address bits 39:12
``warp_slot``             in     2         Warp slot of the frame being solved
``grid_rows``             in     7         Grid rows h
``grid_cols``             in     8         Grid columns
``grid_vertices``         in     15        Vertices n, h times the columns
``solve_start``           in     1         Pulse, clears the completion count
``abort_req``             in     1         Abort request, held until acknowledged
``abort_ack``             out    1         Abort drained
``warp_done``             out    1         Pulse, warp slot complete
``read_error``            out    E         Pulse, SLVERR or DECERR on a solver read
``write_error``           out    2 E       Pulse per write client, error response
``factor_start_*``        \-     E         ``valid``, ``ready``, ``buffer``
``back_start_*``          \-     E         ``valid``, ``ready``, ``buffer``
``ly_writing``            out    2 E       Buffer being written
``ly_reading``            out    2 E       Buffer being read
``rec_in_*``              in     E, 256 E  Engine records: ``valid``, ``ready``,
                                           ``data``
``rec_out_*``             out    E, 256 E  Records toward backward substitution:
                                           ``valid``, ``ready``, ``data``,
                                           ``last``
``warp_*``                in     E, 32 E   Warp words: ``valid``, ``ready``,
                                           ``data``
``cl_ar*``, ``cl_r*``     \-     E         Read clients, as the arbiter's client
                                           ports
``cl_aw*``, ``cl_w*``,    \-     2 E       Write clients, as the arbiter's client
``cl_b*``                                  ports
========================  =====  ========  =========================================

The context inputs must hold their values while a solve runs. They are sampled
at each ``factor_start`` and ``back_start`` handshake.

Measured results
~~~~~~~~~~~~~~~~

The unit test (``make unit-solver_mem``) runs the manager through the real
arbiters against the DRAM model, which returns reads ahead of older writes
whenever AXI allows it and delays write responses by up to 200 cycles. It
checks every delivered record against the data the engine wrote, every warp
word and padding word of the slot, completion after the last warp response,
a refused factorization into a buffer being read, start requests raised again
in the cycle after a handshake, two aborts with reads and
writes in flight, and a core reset in mid-traffic. The read rate was measured
with a read latency of 100 to 160 cycles, no other traffic and backpressure
only from the memory model.

================================  ===========  ==========================
Case                              Read beats   Read beats per cycle
================================  ===========  ==========================
One engine reading (n = 1296)     18144        0.99
Both engines reading together     18144 each   0.50 each (port limit 1.0)
================================  ===========  ==========================

Backward substitution
---------------------

``amv_back_sub`` solves L^T x = y for one problem from the L/y records that the
memory manager reads back in reverse column order, and writes one warp word per
vertex, last vertex first. The core has two, one per engine, and each works on
its engine's previous problem while the engine factorizes the next. The unit
takes no timing from the engine. It waits only for records and for room at its
output.

=============  =====  ======  ===============================================
Port           Dir    Width   Function
=============  =====  ======  ===============================================
start          in     1       Starts a problem when ``busy`` is low
aborting       in     1       Abandons the running problem
cfg_n          in     15      Vertices n, 1 to 20736
cfg_p          in     7       Band p, 1 to 111
busy           out    1       From start until the last warp word leaves
done           out    1       One-cycle pulse at the end of a problem
overflow       out    1       A scalar product overflowed
saturated      out    1       A warp word was clipped to the 32-bit range
in_*           in     256     Record beats, valid/ready, last column first
out_data       out    32      Warp word, valid/ready
out_index      out    15      Vertex of the warp word
=============  =====  ======  ===============================================

Datapath
~~~~~~~~

Every column takes one pass through a 111-lane ``amv_pcs_dot``. The record of
column j is gathered into a register of 14 beats. The unit counts the beats
itself, so ``rec_out_last`` of the memory manager is left open. Word 0 (y_j) is
the addend, and lane m multiplies L(j+1+m, j), word m+1 of the record, by
x(j+1+m), with every term negated. The x values sit in a shift register of 110
words beside the newest result, and the newest result moves into it when a
column issues. Lane m therefore always meets its own row, and no RAM is read.

A lane mask enables lane m only when m < p and j+1+m < n. A disabled lane reads
the format zero, so the unit ignores whatever the record holds in rows past the
last vertex and in the words past the band.

Column j-1 needs x_j, which leaves the scalar product 14 cycles after column j
issues. The newest x bypasses the shift register, so column j-1 can issue in the
cycle in which x_j appears. The next record streams in during the pass, and its
first beat is taken in the cycle in which its predecessor issues. The record and
the recurrence both take 14 cycles, so a column issues every 14 cycles while
records arrive without gaps. Note that the record is then never complete before
x_j, and the wait for x_j only matters if the scalar-product latency grows.

Each x_j goes through ``amv_fp_to_fixed`` (f = 12, w = 32) into a four-entry
output FIFO. Because the operators cannot stall, a column issues only when the
FIFO has room for its result, counting the results still in flight.

================================  ============================================
Event                             Cycle
================================  ============================================
First record beat taken           The cycle after ``start``
Column issues                     The cycle after its last record beat, at the
                                  earliest
Warp word valid                   17 cycles after its column issues
Next column issues                14 cycles after the previous one, at the
                                  earliest
================================  ============================================

Flags and abort
~~~~~~~~~~~~~~~

``overflow`` is set by any product term or sum of 2^40 or more, as in the
reference model's ``back_substitute``, and it fails the solve. ``saturated``
is set when ``to_fixed`` clips a warp word, and the clipped word is still
written. Both hold until the next start.

From the cycle after ``aborting`` rises, the unit takes no record beat and
offers no warp word until ``busy`` has fallen. It drops the results still in
flight and empties its FIFO, and ``busy`` falls without a done pulse at most 18
cycles after ``aborting`` rises. A one-cycle pulse is enough. You can drive it
from the watchdog's ``abort_req``, because the memory manager also reacts from
the cycle after the request, stops the record stream and takes every warp word. A solve that aborts should
acknowledge only once ``busy`` has fallen. A reset ends a problem at once, and a
start in the first cycle after the reset is taken.

Measured rate
~~~~~~~~~~~~~

The unit test (``make unit-back_sub``) compares every warp word and its vertex
index with the reference model and measures the rate without input gaps or
output stalls. It fails when a column takes more than 16 cycles.

=====  =====  ===========  =================  ======================
p      n      Cycles       Cycles per column  Cycles between words
=====  =====  ===========  =================  ======================
3      80     1140         14.25              14.00
19     144    2036         14.14              14.00
109    324    4556         14.06              14.00
=====  =====  ===========  =================  ======================

A 192x108 problem therefore takes about 0.29 M cycles when the records arrive
at one beat per cycle. The two units together can then take two beats per
cycle, more than the AXI port delivers, so the end of a solve is bound by DRAM
bandwidth rather than by the recurrence.

The other problems of the test run with random input gaps and output stalls
long enough to fill the FIFO. They cover a problem of two vertices, a reset and
an abort part-way through a problem, and two problems of made-up records. The
first of those spans a wide range of exponents, and the second grows until it
overflows and saturates. Both carry nonzero words in rows past the last vertex
and random words past the band. The bound checker
(``dv/checkers/amv_back_sub_checker.sv``) asserts the handshakes, the order
and count of the warp words, and that no column issues before its record and
the x value it needs.

Solve stage
-----------

``amv_solve_stage`` is the whole solve stage of the core in one module. It
contains the feeder, the map store, both assembly cores, both engines, both
backward substitution units and the memory manager, and it reaches the AXI
arbiters through four read and four write clients. Core 0, engine 0 and
backward substitution 0 take problems 0 and 1 of the left view, and core 1,
engine 1 and backward substitution 1 take problems 2 and 3 of the right view.

Operation
~~~~~~~~~

When you pulse ``solve_start`` with the frame context, the stage takes the grid
size from the register set, starts the feeder and clears the completion count of
the memory manager. Two cycles later each engine starts its first problem, and
the stage offers ``factor_start`` for buffer 0. An engine starts its second
problem as soon as it has sent the last record of the first one. Backward
substitution of the first problem starts from buffer 0 at the same time, so it
overlaps the second factorization. Records of the second problem wait in the
engine until the memory manager takes ``factor_start`` for buffer 1, which it
does once every record write of the first problem has its response. The second
backward substitution starts when the first one has finished. The memory
manager's ``warp_done`` follows the last write response of all four problems,
and the stage answers it with ``solve_done`` in the next cycle.

``solve_failed`` is valid with ``solve_done`` and holds until the next start.
It is set by any of these:

* a pivot that is not positive, or an overflow, in either engine;
* an overflow in either assembly core;
* an overflow in either backward substitution unit (a saturated warp word does
  not fail the solve);
* an error response to any of the stage's eight clients.

A failed solve still runs to its end, so no transaction is open when
``solve_done`` pulses, and the scheduler leaves the warp slot incomplete.

``solve_cycles`` counts the cycles from the start pulse to the memory manager's
``warp_done``, and ``solve_cycles_load`` pulses with ``solve_done`` to load it
into ``CNT_SOLVE_CYCLES``. In the memory-to-memory build the start pulse comes
after the last binned feature, so this is the solve time of the requirement.

Abort
~~~~~

When ``solve_abort_req`` is high during a solve, the stage aborts the feeder,
the memory manager and backward substitution. The assembly cores and the engines
have no abort of their own, and after an abort they still hold words that the
feeder had delivered. The stage therefore waits until the memory manager has
acknowledged its abort and the feeder is idle, when no AXI transaction of the
stage is open, and then puts the cores, the engines and the backward
substitution units into reset through ``amv_reset_sync``. This empties their
FIFOs, scoreboards and pipelines at once. The program RAMs and lane memories
are not reset, so the microcode stays loaded. ``solve_abort_ack`` pulses five
cycles after the reset is asserted, when the units have left it, and the stage
is then idle. When ``warp_done`` arrives in the cycle the request rises, the solve ends
with ``solve_done`` and is not acknowledged.

Ports
~~~~~

Read clients are packed in arbiter order from ``AMV_RID_SOLVER0``: solver 0,
solver 1, feeder bins and feeder warp, so they connect to read slots 2 to 5.
Write clients are packed as the memory manager packs them and connect to write
slots 1 to 4.

=========================  =====  =====  ==============================================
Port                       Dir    Width  Description
=========================  =====  =====  ==============================================
``scratch_base``           in     40     Scratch base, sampled at the start
``solve_start``            in     1      Start a solve (pulse, while idle)
``solve_set``              in     992    Register set, held until the end
``solve_frame``            in     158    Frame record (scene cut, bin set), held
``solve_warp_slot``        in     2      Warp slot to write
``solve_prev_slot``        in     2      Warp slot of the previous warp
``solve_prev_valid``       in     1      Previous warp present and of the same size
``solve_done``             out    1      Solve ended (pulse)
``solve_failed``           out    1      Failure, valid with ``solve_done``
``solve_busy``             out    1      From the start until done or acknowledgement
``solve_abort_req``        in     1      Abort, held until ``solve_abort_ack``
``solve_abort_ack``        out    1      Abort drained and units cleared (pulse)
``solve_cycles``           out    32     Cycles of the last solve, saturating
``solve_cycles_load``      out    1      Load ``CNT_SOLVE_CYCLES`` (pulse)
``bin_set_busy``           in     2      Set read by a running solve, one bit a set
``prog_wr_*``              in     \-     Program RAM write of both cores
``map_wr_*``               \-     \-     Map store write port
``rd_ar*``, ``rd_r*``      \-     4      Read clients, arbiter slots 2 to 5
``wr_aw*``, ``wr_w*``,     \-     4      Write clients, arbiter slots 1 to 4
``wr_b*``
=========================  =====  =====  ==============================================

Measured results
~~~~~~~~~~~~~~~~

The unit test (``make unit-solve_stage``) runs the stage behind the real
arbiters against the DRAM model with random latency (reads 4 to 120 cycles,
write responses 2 to 150), random ready and valid on every channel, and reads
returned out of order across IDs. Every warp word of the slot is compared with
the assembly core simulator followed by the bit-accurate LDLT model, and the
padding rows must keep the noise written there beforehand. Each vertex is also
compared with a float64 ``solveh_banded`` of the same assembled words. The
test also covers a pivot failure (negative saliency weight), one error
response each on the bin reads, a record prefetch and a warp write, an abort with
reads and writes in flight followed by a clean solve, a reset in mid-solve
followed by a start in the first cycle after it, and a map write held off the
set being solved. The cycles below are those of ``solve_cycles`` with seed 1.

==========================  ======  ===  ==========  ========  ===============
Case                        Grid    p    Previous    Cycles    Within 0.5 px
==========================  ======  ===  ==========  ========  ===============
Random bins, 0 to 4         32x18   19   present     100241    100%
Random bins, 0 to 4         8x6     7    absent      14082     100%
No correspondences          32x18   19   absent      86642     100%
Scene cut, 2 to 4 matches   16x12   13   present     41230     100%
Pivot failure               8x6     7    present     13003     failed
==========================  ======  ===  ==========  ========  ===============

The full-size measurement runs the same testbench at 192x108 (p = 109) with
every cell at the four-point cap and a previous warp, against the DRAM model
with reads of 80 to 160 cycles, write responses of 20 to 100 cycles and 90%
ready and valid on every channel. Each problem is assembled by the assembly
core simulator, and its words are solved in float64 by ``solveh_banded``. The
bit-accurate LDLT model is left out at this size, so the warp words are not
compared bit for bit. Instead the test fails when fewer than 99.9% of the
82,944 vertices lie within 0.5 pixel of that float64 solution, and it lists
the first 20 misses. Every record that a core hands its engine must also equal
the simulator's record of that vertex, so the reference is a solution of the
system that the design assembled. The padding rows are compared exactly, and
the four solves must end within 7.0 M cycles.

==================================  =======================================
Result                              Value
==================================  =======================================
Solve start to last warp response   5345592 cycles (target 7.0 M)
Assembly records against the model  82944 of 82944 equal
Vertices within 0.5 pixel           82944 of 82944 (100%)
AXI traffic                         1296384 read beats, 1171968 written
==================================  =======================================

You run the regular test with ``make unit-solve_stage`` and the full-size
measurement with ``make unit-solve_stage-full``. The full-size vectors take
one to two minutes to generate and the simulation about 4 minutes.
