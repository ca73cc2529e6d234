Aude-MVS interface specification
================================

Aude-MVS converts frame-packed stereo video into up to nine interleaved views
for a slanted-lenticular panel. You control it through an APB4 register port,
it signals events on one level interrupt, and it keeps its solver buffers and
warps in DRAM behind a 256-bit AXI4 master. Two builds share the core and
differ in their video ports: the inline build takes an AXI4-Stream input and
drives the panel stream on its own clock, and the memory-to-memory (m2m) build
reads stereo frames from DRAM and writes the interleaved frame back.

The solver's number format, the AXI rules with the behaviour across a core
reset, and the internal unit interfaces have documents of their own (*Solver
number format*, *AXI master and clock crossing* and *Unit interfaces*).

Ports
-----

Common ports
~~~~~~~~~~~~

=================  =====  =====  ==========================================
Port               Dir    Width  Description
=================  =====  =====  ==========================================
``clk``            in     1      Core clock, 600 MHz
``rst_n``          in     1      Core reset, active low, asynchronous
``por_n``          in     1      Power-on reset of the AXI port guard,
                                 active low; tie to the chip's power-on
                                 reset, never to ``rst_n``
``apb_psel``       in     1      APB4 select
``apb_penable``    in     1      APB4 enable
``apb_pwrite``     in     1      APB4 write
``apb_paddr``      in     16     Byte address
``apb_pwdata``     in     32     Write data
``apb_pstrb``      in     4      Write strobes
``apb_pprot``      in     3      Protection, ignored
``apb_prdata``     out    32     Read data
``apb_pready``     out    1      Ready
``apb_pslverr``    out    1      Error response
``irq``            out    1      Level interrupt, high while any enabled
                                 status bit is set
``axi_aw*``        out    \-     Write address: ``awid[3:0]``,
                                 ``awaddr[39:0]``, ``awlen[7:0]``,
                                 ``awsize[2:0]``, ``awburst[1:0]``,
                                 ``awcache[3:0]``, ``awprot[2:0]``,
                                 ``awvalid``; ``awready`` is an input
``axi_w*``         out    \-     Write data: ``wdata[255:0]``,
                                 ``wstrb[31:0]``, ``wlast``, ``wvalid``;
                                 ``wready`` is an input
``axi_b*``         in     \-     Write response: ``bid[3:0]``,
                                 ``bresp[1:0]``, ``bvalid``; ``bready`` is
                                 an output
``axi_ar*``        out    \-     Read address, as the write address
                                 (``arid`` .. ``arvalid``); ``arready`` is an
                                 input
``axi_r*``         in     \-     Read data: ``rid[3:0]``, ``rdata[255:0]``,
                                 ``rresp[1:0]``, ``rlast``, ``rvalid``;
                                 ``rready`` is an output
=================  =====  =====  ==========================================

Every AXI port name carries the prefix ``axi_`` (for example ``axi_awvalid``).
Bursts are INCR, 32 bytes a beat, at most 16 beats, and never cross a 4 KB
boundary. ``awcache`` and ``arcache`` are ``0011`` and ``awprot`` and
``arprot`` are ``000``.

Inline build (``amv_inline_top``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The inline build adds a video input on the core clock and a video output on
the panel clock.

=================  =====  =====  ==========================================
Port               Dir    Width  Description
=================  =====  =====  ==========================================
``panel_clk``      in     1      Panel clock, 594 MHz
``panel_rst_n``    in     1      Panel reset, active low, asynchronous
``vin_tdata``      in     32     Pixel {2'b0, R[9:0], G[9:0], B[9:0]}
``vin_tuser``      in     1      Start of frame, on the first pixel
``vin_tlast``      in     1      End of line, on the last pixel of a line
``vin_tvalid``     in     1      Valid
``vin_tready``     out    1      Ready
``vout_tdata``     out    32     Panel pixel, same format
``vout_tuser``     out    1      Start of frame
``vout_tlast``     out    1      End of line
``vout_tvalid``    out    1      Valid
``vout_tready``    in     1      Ready
=================  =====  =====  ==========================================

The memory-to-memory build (``amv_m2m_top``) has the common ports only.

Clocks and resets
-----------------

Each clock has its own reset, released through a synchronizer inside the
block, so the first cycle after a reset is the clock
cycle that begins at the second rising edge after the reset input rises. The
power-on reset ``por_n`` takes effect at once. The core and panel resets are
sampled when they are asserted: each takes effect at the second rising edge of
its own clock after it falls (``clk`` for ``rst_n``, ``panel_clk`` for
``panel_rst_n``), and must be held low for at least two cycles of that clock,
running. A transfer that completes before that edge completes normally. No
port accepts a transfer while the logic behind it is in reset.

Core reset alone
  The block returns to its reset state: registers at their reset values,
  descriptor queue empty, no warp valid. ``apb_pready`` is low while the
  reset is in effect, and an APB access that was in progress when it took
  effect ends with ``apb_pready`` high in the first cycle after the reset
  ends, with read data zero and ``apb_pslverr`` high. An access set up before
  the first cycle after the reset is completed in the same way.
  ``vin_tready`` is low while the reset is in effect and in the first cycle
  after it, so a pixel offered in that cycle is taken in the second. The AXI
  port guard finishes the transactions already presented on the AXI port, as
  *AXI master and clock crossing* describes, and accepts no new request from
  the core until none is outstanding. An APB access in the first cycle after
  the reset ends is served normally. The output FIFO toward the panel clock is
  emptied, and the words that its panel side takes before the reset has
  crossed still leave (*Panel output*, Core reset alone).

Panel reset alone (inline build)
  The output FIFO is emptied on both sides. The core discards output until the
  next input start of frame and counts each discarded pixel in
  ``CNT_OUT_DISCARD``. Output resumes with the frame that starts at that input
  start of frame. ``vout_tvalid`` is low while the reset is in effect and
  until that frame's first pixel is available.

Power-on reset
  ``por_n`` resets the AXI port guard. It must be asserted together with
  ``rst_n`` at power-up and never while the AXI port has transactions
  outstanding. The core reset, and in the inline build the panel reset, take
  effect at once when ``por_n`` falls.
  While ``por_n`` is low, ``m_axi_rready`` and ``m_axi_bready`` are low as
  well as every valid output of the port.

Register map
------------

Registers are 32 bits wide and word aligned. A read of an unmapped address
returns zero with ``apb_pslverr`` high, and a write to an unmapped or read-only
address is ignored with ``apb_pslverr`` high. Byte strobes apply to writable
registers. Every access completes with ``apb_pready`` high in the second cycle
of its access phase (one wait state), except during a core reset. A write
takes effect, and a read samples its register, at the end of the first cycle of
the access phase. Address bits 1:0 are ignored. Bits outside the fields listed
below read as zero and ignore writes.

=========  ====================  ======  ===========  ==============================
Offset     Name                  Access  Reset        Description
=========  ====================  ======  ===========  ==============================
0x000      ``ID``                RO      0x414D5601   Block identifier and version
0x004      ``BUILD``             RO      build        Bit 0 set in the inline build
0x008      ``CTRL``              RW      0            Enable and stop
0x00C      ``COMMIT``            RW      0            Shadow commit request
0x010      ``STATUS``            RO      0x1          Idle, busy, queue, warp
0x014      ``IRQ_STATUS``        W1C     0            Event bits
0x018      ``IRQ_ENABLE``        RW      0            Interrupt enables
0x01C      ``ERROR_INFO``        RO      0            Last error details
0x020      ``SCRATCH_LO``        RW*     0            Scratch base, bits 31:12
0x024      ``SCRATCH_HI``        RW*     0            Scratch base, bits 39:32
0x028      ``WDOG_BUDGET``       RW      0            Solve cycle budget
0x040      ``DESC_IN_LO``        RW      0            Staged input address 31:0
0x044      ``DESC_IN_HI``        RW      0            Staged input address 39:32
0x048      ``DESC_IN_STRIDE``    RW      0            Staged input line stride
0x04C      ``DESC_OUT_LO``       RW      0            Staged output address 31:0
0x050      ``DESC_OUT_HI``       RW      0            Staged output address 39:32
0x054      ``DESC_OUT_STRIDE``   RW      0            Staged output line stride
0x058      ``DESC_PUSH``         WO      \-           Queue the staged descriptor
0x05C      ``DESC_STATUS``       RO      0            Queue level, done count
0x100      ``IN_SIZE``           SH      0            View size
0x104      ``IN_FORMAT``         SH      0            Packing
0x108      ``ANA_STEP``          SH      0            Analysis scale steps
0x10C      ``GRID_SIZE``         SH      0            Grid size
0x110      ``GRID_STEP``         SH      0            Grid cell size
0x114      ``GRID_RECIP``        SH      0            Grid cell reciprocal
0x118      ``FEAT_CFG``          SH      0            Corner threshold, tile cap
0x11C      ``MATCH_CFG``         SH      0            Match threshold, tolerance
0x120      ``MATCH_RANGE``       SH      0            Disparity range
0x124      ``LAMBDA_T``          SH      0x4000_0000  Temporal weight
0x128      ``LAMBDA_PT``         SH      0x4000_0000  Point weight
0x12C      ``LAMBDA_SAL``        SH      0x4000_0000  Saliency weight
0x130      ``LAMBDA_EDGE``       SH      0x4000_0000  Edge weight
0x134      ``ANCHOR``            SH      0x4000_0000  Anchor weight
0x138      ``SCENE_CUT``         SH      0            Scene-cut threshold
0x13C      ``VIEW_CFG``          SH      0            View count, baseline scale
0x140      ``VIEW_K0`` ..        SH      0            View positions 0 to 8
           ``VIEW_K8``
0x164      ``PANEL_SIZE``        SH      0            Panel size
0x168      ``PANEL_STEP``        SH      0            View to panel scale
0x16C      ``LATTICE``           SH      0            Lenticular lattice
0x170      ``SIGMA2_DISP``       SH      0            Display prefilter variance
0x174      ``OUT_DELAY``         SH      0            Output delay and margin
0x178      ``ZERO_CODE``         SH      0            Code for zero weight
0x200 ..   counters              RO      0            See *Counters*
0x1000 ..  program window        WO*     \-           Microcode program RAM
0x17FC
=========  ====================  ======  ===========  ==============================

Access RW* means writable only while the block is disabled and idle
(``CTRL.ENABLE`` clear and ``STATUS.IDLE`` set). A write at any other time is
ignored and answered with ``apb_pslverr``. SH marks a shadow register: software
writes and reads the shadow copy, and a frame uses the copy taken into its
context at its slot start (see *Shadow registers and commit*). The program
window and ``DESC_PUSH`` are write-only, and a read of either returns zero with
``apb_pslverr``.

Control and status fields
~~~~~~~~~~~~~~~~~~~~~~~~~

================  =======  ===========================================================
Register          Bits     Field
================  =======  ===========================================================
``CTRL``          0        ``ENABLE``: slots may start
``CTRL``          1        ``STOP``: finish the running slot and start no other
``COMMIT``        0        ``PENDING``: write 1 to request a commit. It reads 1 until
                           the commit is taken at a slot start. Writing 0 withdraws
                           it.
``STATUS``        0        ``IDLE``: no slot running, nothing outstanding on AXI
``STATUS``        1        ``BUSY``: a slot is running
``STATUS``        2        ``DESC_FULL``: descriptor queue full
``STATUS``        3        ``WARP_VALID``: a complete warp exists
``IRQ_*``         0        ``FRAME_DONE``: a slot has finished
``IRQ_*``         1        ``SOLVE_FAIL``: a solve failed (pivot or overflow)
``IRQ_*``         2        ``DEADLINE``: a solve was aborted at its deadline
``IRQ_*``         3        ``TRUNCATED``: an input frame was truncated
``IRQ_*``         4        ``CONFIG_ERROR``: a frame was not started
``IRQ_*``         5        ``AXI_ERROR``: an AXI response was SLVERR or DECERR
``IRQ_*``         6        ``LATE``: a contribution was dropped as late or early
``IRQ_*``         7        ``UNDERRUN``: the panel output ran dry inside a line
``IRQ_*``         8        ``SCENE_CUT``: a scene cut was detected
``IRQ_*``         9        ``STOPPED``: the block has stopped after ``CTRL.STOP``
``IRQ_*``         10       ``AXI_ILLEGAL``: a unit made an illegal AXI request
``ERROR_INFO``    3:0      Client number of the last AXI error
``ERROR_INFO``    4        0 for a read, 1 for a write
``ERROR_INFO``    6:5      Response code of the last AXI error
``ERROR_INFO``    15:8     Code of the last configuration error (table below)
``ERROR_INFO``    19:16    Client number of the last illegal AXI request
``ERROR_INFO``    20       0 for a read, 1 for a write request
``ERROR_INFO``    21       The request was not aligned to 32 bytes
``ERROR_INFO``    22       The request was longer than 16 beats
``ERROR_INFO``    23       The request crossed a 4 KB page
``DESC_STATUS``   2:0      Descriptors queued, 0 to 4
``DESC_STATUS``   15:8     Output frames completed, counting modulo 256
``DESC_STATUS``   23:16    Slots started, counting modulo 256
``DESC_PUSH``     0        ``FLUSH``: the descriptor carries no input frame
================  =======  ===========================================================

The client numbers in ``ERROR_INFO`` are the AXI IDs that the port gives each
client (``arid`` for a read, ``awid`` for a write):

======  ================  ================
Number  Read client       Write client
======  ================  ================
0       Warp fetch        Frame writer
1       Texture           Solver 0
2       Solver 0          Solver 1
3       Solver 1          Warp writer 0
4       Feeder bins       Warp writer 1
5       Feeder warp       Left binner
6       Analysis          Right binner
======  ================  ================

Shadow register fields
~~~~~~~~~~~~~~~~~~~~~~

Fixed-point fields are unsigned unless marked signed, written as integer and
fraction bits (u4.12 has 4 integer and 12 fraction bits).

===============  =======  ==========================================================
Register         Bits     Field
===============  =======  ==========================================================
``IN_SIZE``      10:0     View width in pixels as stored in the frame
``IN_SIZE``      26:16    View height in lines as stored in the frame
``IN_FORMAT``    0        1 for top/bottom packing, 0 for side-by-side
``IN_FORMAT``    1        Half resolution: each view is stored at half width
                          (side-by-side) or half height (top/bottom)
``IN_FORMAT``    2        Small analysis image, 256x144 instead of 512x288
``ANA_STEP``     15:0     View pixels per analysis pixel across, u4.12
``ANA_STEP``     31:16    View lines per analysis line, u4.12
``GRID_SIZE``    7:0      Grid columns (vertices), 2 to 192
``GRID_SIZE``    22:16    Grid rows (vertices) h, 2 to 108; the band is h + 1
``GRID_STEP``    15:0     View pixels per grid cell across, u8.8
``GRID_STEP``    31:16    View lines per grid cell, u8.8
``GRID_RECIP``   15:0     Grid cells per view pixel across, u0.16
``GRID_RECIP``   31:16    Grid cells per view line, u0.16
``FEAT_CFG``     15:0     Corner score threshold
``FEAT_CFG``     19:16    Features kept per 16x16 tile, 0 to 8
``MATCH_CFG``    8:0      Largest accepted Hamming distance, 0 to 256
``MATCH_CFG``    20:16    Vertical tolerance in analysis lines
``MATCH_CFG``    27:24    Confidence shift
``MATCH_RANGE``  9:0      Smallest disparity, signed, analysis pixels
``MATCH_RANGE``  25:16    Largest disparity, signed, analysis pixels
``LAMBDA_*``     31:0     Weight in the solver format
``ANCHOR``       31:0     Anchor weight in the solver format
``SCENE_CUT``    15:0     Mean absolute thumbnail difference threshold, u8.8
``VIEW_CFG``     3:0      Number of views, 1 to 9
``VIEW_CFG``     31:16    Baseline scale, u4.12
``VIEW_Kv``      15:0     View position, signed s3.12, 0 at the left camera and
                          1 at the right camera
``VIEW_Kv``      16       Source view: 0 left, 1 right
``PANEL_SIZE``   11:0     Panel width in pixels
``PANEL_SIZE``   27:16    Panel height in lines
``PANEL_STEP``   15:0     Panel pixels per view pixel across, u4.12
``PANEL_STEP``   31:16    Panel lines per view line, u4.12
``LATTICE``      3:0      A, the view step per subpixel column
``LATTICE``      7:4      B, the view step per panel row
``LATTICE``      11:8     C, the view offset
``LATTICE``      15:12    N, the number of views on the lattice, 1 to 9
``SIGMA2_DISP``  15:0     Display prefilter variance sigma^2_aa x abs(V_disp),
                          u8.8
``OUT_DELAY``    5:0      Inline output delay in input lines
``OUT_DELAY``    21:16    Vertical margin in panel rows, the reach of a source row
                          below its nominal panel row
``ZERO_CODE``    9:0      Subpixel code written where no weight arrived
===============  =======  ==========================================================

The view of subpixel column k in panel row l is (A k + B l + C) mod N.

Panel step limits
~~~~~~~~~~~~~~~~~

A splat's bounding box reaches about 3 sigma from its centre but is clipped at
23 subpixel columns and 7 rows on each side (doc/render.rst, Bounding box),
and the Jacobian of a splat job saturates at 8 (s3.12). Beyond the clip the
tails that fill the space between splats are missing, so the output misses the
float64 target. In both builds the configuration check refuses every panel
step at which the box cannot hold an unwarped splat, as configuration error 9.
Such a splat has the Jacobian diag(SX, SY), with SX = ``PANEL_STEP[15:0]`` and
SY = ``PANEL_STEP[31:16]``, and the box keeps its 3 sigma when::

   (623 x SX^2) >> 24 <= 27926
   (623 x SY^2) >> 24 <= 25600

These are the covariance terms C00 and C11 of doc/render.rst, Covariance, and
27,926 and 25,600 are the largest diagonals at which the box rule, counted
without its clip, gives at most 23 columns and 7 rows. The limits are ``PANEL_STEP[15:0]`` at most
0x6B1F (6.695 panel pixels per view pixel) and ``PANEL_STEP[31:16]`` at most
0x6690 (6.410 panel lines per view line), both below the saturation of the
Jacobian.

A warp stretches splats beyond the panel step, and the check cannot see that
at configuration time. The input must therefore keep every splat job inside
the same bounds, that is, the stretch of the warp times the panel step must
leave S00 at most 27,926 and S11 at most 25,600 for every source pixel and
view (doc/render.rst, Covariance, with the job's own Jacobian and the floor of
``SIGMA2_DISP``), and no Jacobian term may reach the limit of s3.12. The
floor alone stays inside the box for a ``SIGMA2_DISP`` of up to 1,600 (6.25).
A frame that breaks this condition is rendered with its boxes clipped and is
outside the range in which the output meets the float64 target.

Counters
~~~~~~~~

All counters are 32 bits, read-only, count modulo 2^32 and clear only at a core
reset. Weight sums are 48 bits, read as a low and a high word, and hold the
values of the last completed output frame. Read the low word first: the high
word is latched by that read.

=========  ======================  ===============================================
Offset     Name                    Counts
=========  ======================  ===============================================
0x200      ``CNT_FRAMES_IN``       Input frames accepted
0x204      ``CNT_FRAMES_OUT``      Output frames completed
0x208      ``CNT_TRUNCATED``       Truncated input frames
0x20C      ``CNT_DEADLINE``        Solves aborted at their deadline
0x210      ``CNT_SOLVE_FAIL``      Failed solves
0x214      ``CNT_SCENE_CUT``       Scene cuts
0x218      ``CNT_MATCHES``         Matches of the last analysed frame
0x21C      ``CNT_SOLVE_CYCLES``    Cycles of the last solve, last binned feature
                                   to last warp write response
0x220      ``CNT_OUT_DISCARD``     Output pixels discarded after a panel reset
0x224      ``CNT_UNDERRUN``        Panel cycles with the output FIFO empty inside
                                   a line
0x228      ``CNT_OUT_WAIT``        Core cycles in which a granted output row waits
                                   for the render units (inline build)
0x240      ``SUM_EMITTED``         Integer weight emitted by the rasterizers
0x248      ``SUM_RETIRED``         Weight retired from the window
0x250      ``SUM_LATE``            Weight dropped as late
0x258      ``SUM_EARLY``           Weight dropped as early
0x260      ``SUM_DISCARD``         Weight discarded at an early frame end
0x268      ``CNT_LATE``            Contributions dropped as late
0x26C      ``CNT_EARLY``           Contributions dropped as early
=========  ======================  ===============================================

In the inline build ``CNT_FRAMES_OUT`` and ``DESC_STATUS[15:8]`` count a frame
when its slot ends if its render started, also when it ended early.

For every frame, ``SUM_EMITTED`` equals the sum of the other four weight sums.

Program window
~~~~~~~~~~~~~~

The microcode program RAM holds 256 instructions of 64 bits. Instruction i is
written as two words: the low word at ``0x1000 + 8 i`` and the high word at
``0x1004 + 8 i``. The write of the high word stores the whole instruction into
the program RAM of both assembly cores. The instruction format is given in
*Constraint assembly microcode*.

Shadow registers and commit
---------------------------

A frame uses exactly one register set. You write the shadow registers, then
write 1 to ``COMMIT.PENDING``. At the next slot start the block copies the
whole shadow set into that frame's context and clears ``PENDING`` in the same
cycle. A slot that starts while ``PENDING`` is clear keeps the set of the
previous frame. After a reset, that set holds the reset value of every shadow
register.

A write to any shadow register while ``PENDING`` is set clears ``PENDING``, so a
set that is being changed is never taken half-written. You therefore write a
new set completely and commit it once more. A write to a shadow register and a
slot start in the same cycle are ordered as follows: the slot start takes the
set as it was before the write, and the write then clears ``PENDING`` only if
the slot start did not already take the commit. Every write access to a shadow
address counts as a write here, whatever its byte strobes.

The frame's context also holds its warp-slot number and its flags (scene cut,
truncated, solve failed). Analysis, solve and render of a frame read only its
context.

Frame flow
----------

Memory-to-memory build
~~~~~~~~~~~~~~~~~~~~~~

You place the scratch area (``SCRATCH_LO``, ``SCRATCH_HI``, 4 KB aligned, 40 MB
in size) and load the program while the block is disabled, write and commit the
shadow set, and set ``CTRL.ENABLE``. Each frame is then handed over as a
descriptor: write the six staging registers and then ``DESC_PUSH``. The staging
registers keep their values, so consecutive frames need only the changed
fields. Every write to ``DESC_PUSH`` queues the staged descriptor, and
``FLUSH`` is taken from byte 0 (it is clear when ``apb_pstrb[0]`` is clear). A
push into a full queue (four descriptors) is ignored and answered with
``apb_pslverr``, even when a slot start takes a descriptor in the same cycle. A
push and a slot start in the same cycle both take effect when the queue is not
full, so the level stays unchanged.

A slot starts when ``CTRL.ENABLE`` is set, ``CTRL.STOP`` is clear, a descriptor
is queued and the previous slot has finished. Slot n runs the analysis of frame
n, the solve of frame n-1 and the render of frame n-2, which is written to the
output address of frame n-2's descriptor. The first output frame therefore
completes in the third slot. A descriptor with ``FLUSH`` set carries no input,
and its slot runs only the solve and render stages, so two flush descriptors
after the last frame bring out the last two output frames. A slot finishes when
all of its stages have finished. ``IRQ_STATUS.FRAME_DONE`` is then set, and
``DESC_STATUS`` and ``CNT_FRAMES_OUT`` count the output frame if the slot
rendered one. ``CNT_FRAMES_IN`` counts the frames whose analysis was started.

Input frames are packed as 32-bit pixels {2'b0, R[9:0], G[9:0], B[9:0]} with
the programmed line stride in bytes. Side-by-side frames are two view widths
wide, top/bottom frames two view heights high. The output frame has the panel
size, one 32-bit pixel {2'b0, R, G, B} of three 10-bit subpixels per panel
pixel, at the programmed output stride.

Setting ``CTRL.STOP`` lets the running slot finish and starts no further slot.
``STATUS.IDLE`` is set when no slot runs and no AXI transaction is outstanding.
``IRQ_STATUS.STOPPED`` is set when the block is idle after a request to stop,
that is a write that changes ``STOP`` from 0 to 1 or ``ENABLE`` from 1 to 0.
Several requests before the block is idle set it once. A reset does not set
it. Clearing ``CTRL.STOP`` resumes with the queued descriptors. Clearing ``CTRL.ENABLE`` has the same
effect as ``STOP`` and in addition allows the RW* registers and the program
window to be written once the block is idle.

Inline build
~~~~~~~~~~~~

A slot starts at every input start of frame while ``CTRL.ENABLE`` is set and
``CTRL.STOP`` is clear. The inline build takes no descriptors, and you must not
write ``DESC_PUSH`` in it. Slot n runs the analysis and the render of frame n
and the solve of frame n-1, so the solve of one frame runs beside the analysis
of the next. The start of frame waits at the input until its slot has started and
taken its register set, which takes a few cycles once the previous slot has
finished. The previous slot normally finishes in the vertical blanking. It has
finished when its analysis and its solve have ended and the last row of its
output frame has been written into the output FIFO.

A solve that still runs when the next start of frame arrives has reached its
deadline. It is aborted and the new slot starts at once, while the aborted
solve's AXI transactions drain inside the solver. Two things wait for the
drain: the next solve, and the first write into the bin or map set that the
aborted solve was reading. The binners and the map sampler keep taking the new
frame's data meanwhile, so the wait does not reach the input. The aborted
solve's warp slot is not chosen for a later solve until the drain is over.
``vin_tready`` is then held low no longer than at a normal start of frame (see
*Input hold at a start of frame* below). ``CNT_SOLVE_CYCLES`` is loaded when a solve's last warp write response
returns, whether the solve failed or not, so an aborted solve leaves it
unchanged.

A start of frame that arrives while ``CTRL.ENABLE`` is clear or ``CTRL.STOP``
is set starts no slot. The frame is taken and dropped at the input, so the
input does not stall on a stopped block. A frame with a configuration error is
taken and dropped in the same way. A dropped frame is not checked, and a fault
in it flags nothing.

The inline build renders frame n itself, from the stream, with the newest
complete warp, which it latches at the frame's own start. The warp it latches
is normally frame n-2's, because the solve of frame n-1 completes during slot
n. Output start of frame follows input start of frame by ``OUT_DELAY`` input
lines. Only side-by-side input is accepted. The supported delay range for
1080p input is 10 to 16 lines, and a value outside the range for the
programmed vertical scale is a configuration error (code 5 below).

Supported range of the inline build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each render unit issues one EWA pass a cycle. With nine views the busiest unit
renders three of them, 5,760 splats in each 1080p input line of 8,889 cycles,
so the inline build keeps the line rate only while a splat takes one pass. A
splat whose covariance diagonal sits at the floor ``SIGMA2_DISP`` takes one
pass when its candidates pack into the 24 lanes (doc/render.rst, Lattice
enumeration). How many they are depends on ``SIGMA2_DISP``, on N and on the
lattice's row step s, the value in 0 to N-1 for which A s + B is a multiple
of N. From one panel row to the next, the first column of a view moves by s
subpixel columns modulo N. The configuration check refuses in the inline build
a ``SIGMA2_DISP`` above the largest value at which such a splat takes one pass
at every position (code 8). The limits follow from the box and lane rules and
are generated by ``scripts/gen_render_tables.py``:

===  ====================  ============================
N    Row step s            Largest ``SIGMA2_DISP``
===  ====================  ============================
1    0                     38 (0.148)
2    0, 1                  64 (0.250)
3    0                     95 (0.371)
3    1, 2                  133 (0.520)
4    0 to 3                177 (0.691)
5    0, 1, 4               177 (0.691)
5    2, 3                  228 (0.891)
6    0, 3                  228 (0.891)
6    1, 2, 4, 5            285 (1.113)
7    0 to 6                348 (1.359)
8    0 to 7                348 (1.359)
9    0                     348 (1.359)
9    1 to 8                417 (1.629)
===  ====================  ============================

At an accepted value a splat takes more than one pass only when its own
covariance exceeds the floor, that is when 0.1521 (s J)^2 exceeds
``SIGMA2_DISP`` / 256 for the panel step s and the warp's stretch J along an
axis. With the limits of N = 7 to 9 at a panel step of 2 that is a stretch of
more than about 1.5 (1.6 at the limit of 417). Such splats hold their unit for
a cycle a pass. The delay's slack absorbs them, and a render that still falls
behind makes the output wait, which ``CNT_OUT_WAIT`` counts. At N = 1 and a
panel step of 2 even an unwarped splat (0.608) lies above the limit of 38 and
takes 5 passes, so with 1920-pixel views the inline build cannot keep the
1080p60 line rate there.

The memory-to-memory build accepts every ``SIGMA2_DISP`` and renders wide
splats in extra passes at a lower frame rate. Its busiest unit issues V W H P
passes a frame, where V is the number of views it renders (three of nine),
W x H the view size and P the mean number of passes a splat. The L1 cache's
four records a cycle also limit the unit, to about 0.86 splats a cycle at the
default anti-aliasing, and fewer with wider splats. At 1080p with nine views
the passes alone take 6.22 M cycles at one pass a splat and 10.0 M cycles, the
60 Hz frame, at a mean of 1.6, and the frame measured at one pass takes
7.40 M cycles (``make unit-render_stage-full``).

The margin ``OUT_DELAY[21:16]`` must let the retire rule and the window
throttle progress (doc/render.rst, Retiring). In both builds the margin is at
most 23 rows, whatever the vertical step, and the last source row must lie
with its margin above the end of the window behind the last panel row::

   floor(PANEL_STEP[31:16] x (IN_SIZE[26:16] - 1) / 4096) + margin < PANEL_SIZE[27:16] + 48

because no row past the panel is retired and the throttle starts a source
row only below the retire row plus 48. In the inline build the first row is
also granted only once ``OUT_DELAY[5:0]`` lines have arrived. Until then the
throttle lets the render start only the source rows whose nominal row plus
the margin lies below 48, and the line buffer holds four lines of 1920-pixel
views behind them, so the delay D and the margin must also meet::

   PANEL_STEP[31:16] x (D - 5) < (48 - margin) x 4096

The check takes the buffer as four lines for every view width, although
narrower views leave room for more.

In the inline build the delay and the margin must also keep a render at full
rate from making a granted row wait. Such a render finishes each source row
within one input line period of its start, and starts it as soon as its line
has arrived unless the throttle holds it. The sink is paced at the panel rate,
so granted rows retire at most ``PANEL_STEP[31:16]`` / 4096 rows a line
period. Below, S stands for ``PANEL_STEP[31:16]``, D for ``OUT_DELAY[5:0]``
and M for the margin.

Token rule. Once input line y has arrived, every row R with
R x 4096 < (y - D + 2) x S has been granted (doc/panel_out.rst, Retire
pacing), and source rows 0 to y - 1 are finished, so the token row of every
unit is floor(S y / 4096). A granted row retires without waiting only when
R + M lies below that token row. Over all lines the closest row is the last
one granted at a line where (y - D + 2) x S lies g above a multiple of 4096,
which gives::

   4096 x (M + 1) - g <= (D - 2) x S

where g is the largest power of two that divides S, and 4096 when S is a
multiple of 4096 (a whole number of rows per line, as at a step of 2.0). The
rule takes every line offset, as a frame tall enough to reach them all would,
so at a step with few trailing zero bits it can refuse a pair that a short
frame would not make wait.

Throttle rule. The throttle holds source row y after its line has arrived
when floor(S y / 4096) + M is not below the retire row plus 48. When line y
arrives the rows granted with the earlier lines have retired, and the
tightest line is D - 1, the one that brings the first grant, so the throttle
holds a row exactly when::

   (D - 1) x S >= (48 - M) x 4096

A held row starts once the retire row reaches its nominal row plus M - 47,
and the first row that needs it finished, its nominal row minus M, is
47 - 2 M rows later. Those rows take (47 - 2 M) x 4096 / S line periods to
retire, which must cover the held row's render of one line period, so a pair
for which the throttle holds a row must also meet::

   S <= (47 - 2 M) x 4096

A pair that breaks one of these rules is configuration error 5. At a
vertical step of 2.0 the largest accepted margins are:

================  =====  =====  =====  =====  =====  =====  =====
Delay (lines)     10     11     12     13     14     15     16
================  =====  =====  =====  =====  =====  =====  =====
Margin (rows)     16     18     20     22     22     22     22
================  =====  =====  =====  =====  =====  =====  =====

No delay takes a margin of 23 rows at that step, because the token rule needs
a delay of 14 lines for it and from 14 lines the throttle holds rows with only
one row between a held row's start and the first row that needs it. At a step
of 1.0 the largest margin is D - 2 rows up to 23 rows at 25 lines, and the
line buffer rule lowers it to 22, 21 and 20 rows at 30, 31 and 32 lines.

The margin must cover the rows that a source row reaches above and below its
nominal row, so it limits the vertical displacement of the warp. Views at
twice the baseline (nine views from -0.5 to 1.5 at baseline scale 2, each
rendered from its nearer source) displace each view by up to the whole
vertical disparity, twice as far as views inside the baseline. At 1080p, a
``SIGMA2_DISP`` of 417 and a keystone of K pixels between the two cameras, the
model gives these margins under the warp that corrects the keystone, over the
first 96 lines of the frame, where the keystone is largest:

==========================  ==============
Keystone K                  Margin (rows)
==========================  ==============
11                          27
10                          25
9                           23
8                           21
==========================  ==============

The inline build therefore renders 1080p views at twice the baseline only for
a keystone of at most 8 pixels, at a delay of at least 13 lines. At a larger
keystone some splats reach rows that have already been retired, and those
contributions are dropped as late (``CNT_LATE``). Inside the baseline a
keystone of 11 pixels needs a margin of 16 rows, which every delay of the
supported range accepts. ``make inline-target`` prints the figures for
keystones 9 to 11.

The analysis of a frame sets the shortest frame period that the input can
keep. Its saliency takes 2 x 16 x 4 x 2 x 32 x Wa core cycles a frame, where
Wa is the analysis width (4.2 M cycles at 512 and 1.05 M at 256). A stream
that delivers frames faster than that is held with ``vin_tready`` low inside
its frames. At the 1080p60 rate (10.0 M core cycles a frame) the input is
never held.

Rows leave at the pace the output stream takes them, but a row is retired only
when every render unit has passed the last source row that can reach it, that
is, when the row plus the vertical margin ``OUT_DELAY[21:16]`` lies above the
nominal panel row of every unit's next source row. A render unit starts a
source row only when that row's reach fits in the 48-row window, as in the
memory-to-memory build. Each core cycle in which the output has been granted a
row and that row waits for a render unit counts once in ``CNT_OUT_WAIT``. With
a sink paced at the panel rate and a delay inside the supported range, a render
at full rate leaves ``CNT_OUT_WAIT``, ``CNT_LATE`` and ``CNT_EARLY`` at zero.
``vout_tvalid`` stays low while a row waits, so a sink that is always ready
cannot take a row before its last contributions have arrived.

An input frame that ends early (an early start of frame) ends its output frame
early too. The render units stop at a splat boundary, the rows of the window
that hold contributions are cleared into ``SUM_DISCARD``, and the output frame
carries no further rows. The ended frame is not padded. The analysis units drop
its partial state and its missing lines, finish or drop the AXI writes they
have in flight, and take the new frame at once. The ended frame is flagged
truncated and is not solved. The scene-cut thumbnail keeps the rows of the
ended frame that arrived, so the next frame is compared over the whole
thumbnail and a cut at a source switch is reported for that frame.

The pixel with ``vin_tuser`` that ends a frame early is the first pixel of the
next frame. The window keeps a written flag per row and clears only the rows
that hold contributions, so a frame that never rendered needs no clear, and
two early starts of frame in a row cost one clear at most. The next output
frame starts ``OUT_DELAY`` lines after that start of frame.

Input hold at a start of frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hold at a start of frame is counted in core cycles in which a pixel is
offered and ``vin_tready`` is low, from the cycle in which the start-of-frame
pixel is first offered until the first eight pixels of the frame have been
taken. Those eight fill the port register (two words) and the stream buffer
behind it (four words), so every later hold belongs to the frame itself. After
an early start of frame the hold is counted over the whole frame instead, up to
its last line, and two early starts of frame in a row count as one.

==================================================  ==================
Start of frame                                      Longest hold
==================================================  ==================
Normal                                              16 cycles
After a change of input size or a truncated frame   16 cycles
With a solve still running                          16 cycles
Early, also two in a row                            4,096 cycles in all
==================================================  ==================

The bounds follow from the slot start and the line buffer's capacity. The
16 cycles of the first three round the largest figure below, 13 cycles, up to
leave room for the first pixels' way into the analysis front end:

- Normal. The registered wait flag, the slot start, four cycles of
  configuration check, the issue and the allow take 8 cycles from the
  start-of-frame pixel reaching the port register to its take, and the
  analysis opens its gate 3 cycles after the issue while the stream buffer
  fills, so the input is held 8 + 3 = 11 cycles at most.
- After a change of input size or a truncated frame. The new size is sampled
  with the start of frame, and a truncated frame only leaves the next slot
  without a solve, so the slot starts as after a normal frame.
- With a solve still running. The solve is given up in the cycle after the
  wait flag and the slot ends one cycle later, which adds 2 cycles to the 11
  of a normal start of frame.
- Early. The analysis drops the ended frame once the bin writes it has issued
  have sent their data, which the write arbiter's order queue of 4 bursts of at
  most 16 beats keeps to 64 cycles with a memory that takes a beat every cycle,
  then resets its units and waits 6 cycles, and the slot starts 13 cycles
  later, so one early start of frame holds the input about 84 cycles and two
  in a row about 168. The window clear adds nothing, because the render waits
  for it while the 16,384-pixel source-line buffer takes the input: the buffer
  holds 4.27 lines of 3,840 pixels, 37.9 k cycles at the 1080p60 line period,
  against at most 17.3 k cycles for a clear of all 48 rows. The rest of the
  4,096 cycles, under half an input line period at 1080p60, is left for a
  memory that holds ``axi_wready`` low.

The first three bounds hold only when the previous slot has finished by the
start of frame. That needs a frame period no shorter than the analysis and a
vertical blanking of at least ``OUT_DELAY[5:0]`` - 1 line periods plus the time
in which the sink takes the panel rows below the image, that is the rows past
``PANEL_STEP[31:16]`` x ``IN_SIZE[26:16]`` / 4096, which are granted once the
last source row's nominal row is. A sink slower than the panel rate, or an
input without blanking, can hold a start of frame until the previous output
frame has left.

Bin and map sets
~~~~~~~~~~~~~~~~

Bins are kept in two sets in DRAM and the saliency and edge maps in two sets on
chip. A frame normally takes the set of its frame parity. A binner or the map
sampler starts writing a set only when the solve that reads it has ended, or
has been aborted and drained. A truncated frame is never solved, so the frame
after it takes the truncated frame's sets again once that frame's writes have
drained, and the set a running solve reads is left alone.

In the memory-to-memory build a truncated frame is still rendered in the slot
two frames later, with the newest complete warp, and its output frame is
written. Only its solve is skipped.

Warps
~~~~~

Warps live in three slots in the scratch area. A solve writes a slot that is
neither the newest complete one nor the one being rendered. When two slots
qualify, the lower-numbered one is taken. A slot becomes complete only when the
write responses of every vertex of all four problems have returned. A warp
whose grid or view size differs from the frame that would use it counts as
absent, and rendering then uses the identity warp.

The four problems of a frame are numbered 0 (left view, x), 1 (left view, y),
2 (right view, x) and 3 (right view, y). The solver works in displacements
from the regular grid, and warp words hold the displacement of each vertex as a
32-bit two's complement number in view pixels with 12 fraction bits.

Errors
------

==========================================  ====================================
Event                                       Action
==========================================  ====================================
Line longer or shorter than programmed,     Line cropped or padded, frame
early or late start of frame                flagged truncated and not solved,
                                            ``TRUNCATED`` and its counter. An
                                            early start of frame is taken at
                                            once (inline build).
                                            ``TRUNCATED`` and ``CNT_TRUNCATED``
                                            are set when the frame's analysis
                                            ends, which after an early start
                                            of frame is once the analysis has
                                            dropped the ended frame
Configuration out of range                  Frame not started, ``CONFIG_ERROR``
                                            with its code in ``ERROR_INFO``
Pivot not positive or exponent overflow     Solve failed, warp slot not made
in a solve                                  complete, ``SOLVE_FAIL``
Solve still running at its deadline         Solve aborted after its AXI
                                            transactions drain, last good warp
                                            kept, ``DEADLINE``
AXI SLVERR or DECERR                        ``AXI_ERROR`` with client and code;
                                            a solver client fails the solve,
                                            the frame reader truncates the
                                            frame
Illegal AXI request from a unit (not        Never issued on the port; answered
aligned, over 16 beats or across a          by the arbiter with SLVERR, so the
4 KB page)                                  client fails as on an error
                                            response, ``AXI_ILLEGAL`` with
                                            client and kind in ``ERROR_INFO``.
                                            ``AXI_ERROR`` is not set.
Contribution to a retired row, or beyond    Dropped, counted, ``LATE``
the window
Output FIFO empty inside a panel line       ``CNT_UNDERRUN``, ``UNDERRUN``
==========================================  ====================================

A solve's deadline is the start of the next solve, or ``WDOG_BUDGET`` cycles
after its own start when that register is not zero, whichever comes first. In
the memory-to-memory build the next slot waits for the solve, so only the budget
applies. In the inline build the next solve starts with the next input frame,
so the deadline is reached when the next start of frame arrives at the input,
also after ``CTRL.STOP`` has been set. The budget is sampled when the solve
starts.

A frame with a configuration error takes its slot (and its descriptor, in the
memory-to-memory build) but is never analysed, solved or rendered. The slot still runs the solve and the render
of the earlier frames. The set taken by a frame is checked at its slot start,
except for a flush descriptor, and when several checks fail the lowest code is
reported.

Configuration error codes:

====  =========================================================
Code  Meaning
====  =========================================================
1     View size above 1920x1080 or below 64x32
2     Grid size outside 2..192 by 2..108
3     ``LATTICE.N`` zero or above 9, or A not coprime to N
4     Top/bottom packing in the inline build
5     Either build: margin ``OUT_DELAY[21:16]`` above 23 rows, or the
      last source row too far below the panel for the margin. Inline
      build: ``OUT_DELAY[5:0]`` times the vertical panel step
      ``PANEL_STEP[31:16]`` outside 20 to 32 panel rows (10 to 16
      lines at a step of 2), a delay and margin that the line buffer
      cannot bridge, or a delay and margin that break the token or the
      throttle rule (*Supported range of the inline build*)
6     Panel size above 3840x2160
7     View count zero or above 9
8     Inline build: ``SIGMA2_DISP`` above the anti-aliasing limit of
      the lattice (*Supported range of the inline build*)
9     Either build: ``PANEL_STEP[15:0]`` above 0x6B1F or
      ``PANEL_STEP[31:16]`` above 0x6690 (*Panel step limits*)
====  =========================================================

Scratch layout
--------------

Offsets are from the scratch base. Every region is 4 KB aligned.

=============  ===============  ==================================================
Offset         Size             Contents
=============  ===============  ==================================================
0x000_0000     4 x 0xA_2000     Bins: set s, view v at ``0xA_2000 x (2s + v)``.
                                One 32-byte word per vertex, column-major with
                                the programmed grid height (vertex c h + r)
0x030_0000     4 x 0x8D_C000    L/y buffers: engine e, buffer b at
                                ``0x30_0000 + 0x8D_C000 x (2e + b)``. One
                                448-byte record per column
0x270_0000     3 x 0x5_4000     Warp slots: slot s, problem q at
                                ``0x270_0000 + 0x5_4000 s + 0x1_5000 q``. One
                                word per vertex at ``4 x (112 c + r)``
=============  ===============  ==================================================

A bin word holds four entries of 64 bits, entry i at bits ``64 i + 63 .. 64 i``.
An entry is {confidence[7:0], target y, target x, source y, source x}, each
coordinate in view pixels as u12.2 (14 bits) from bit 0 upward, and confidence
0 marks an empty entry. The source is the feature's position in the bin's own
view and the target is the matching position in the other view, so the data
term pulls the warp at the source toward the midpoint of the two.

An L/y record holds y_j in word 0 and L(j+1, j) .. L(j+p, j) in words 1 to p, in
the solver format, 32-bit words in ascending byte order. Words beyond p are
zero.

Meeting points
--------------

===========================================  ==========================================
Requests that meet                           Outcome
===========================================  ==========================================
Shadow write and slot start, same cycle      Slot takes the set before the write;
                                             ``PENDING`` handled as in *Shadow
                                             registers and commit*
``COMMIT`` write and slot start, same cycle  The slot start takes the commit only if
                                             ``PENDING`` was already set; the written
                                             value then sets ``PENDING`` for the next
                                             slot
Program window or RW* write while enabled    Ignored, ``apb_pslverr``
or busy
``DESC_PUSH`` into a full queue              Ignored, ``apb_pslverr``
``DESC_PUSH`` and slot start, same cycle     Both take effect
W1C of an ``IRQ_STATUS`` bit and a new       The bit stays set
event on it, same cycle
Illegal read and write requests taken in     ``AXI_ILLEGAL`` is set and
the same cycle                               ``ERROR_INFO`` bits 23:16 describe
                                             the write
Warp-slot choice with two free slots         Lower-numbered slot
AXI clients of equal readiness               Lower client number first (fixed
                                             priority, see *AXI master and
                                             clock crossing*)
===========================================  ==========================================
