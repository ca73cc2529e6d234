Verification plan
=================

Aude-MVS is verified at three levels. Unit testbenches drive one unit against
the reference model in ``dv/model`` or an independent implementation, with
bound SystemVerilog checkers asserting the handshakes and invariants of every
unit. The top-level testbench ``tb_m2m`` runs the memory-to-memory build
through its APB and AXI ports. Formal proofs cover, at small sizes, what
simulation misses most easily: ordering, exclusive ownership, nothing lost or
duplicated and progress within a bound. Line and branch coverage of the RTL is
measured in Verilator, because the simulator counts none.

You run the suites from the repository root:

==================================  ==============================================
Command                             Runs
==================================  ==============================================
``make ci``                         Lint, elab, test, coverage, formal and
                                    mutants at once, as CI runs them
``make test``                       Every unit test and every top-level test
                                    but the long tests
``make test-long``                  The long tests of ``dv/tests_long.txt``
``make model-test``                 The reference model's own tests
``make unit-<test>``                One unit test, output in ``build/unit/<test>``
``make top-<test>``                 One top-level test, output in
                                    ``build/top/<test>``
``make formal``                     Every formal proof, output in ``build/formal``
``make coverage``                   Unit tests and a register test of both
                                    shipped builds in Verilator with coverage,
                                    report in ``build/coverage/report.txt``
``make gate-<test>``                One top-level test on the synthesized
                                    netlist (see *Gate-level simulation*)
``make gate-reset``                 The reset from unknown state on the
                                    synthesized netlist
==================================  ==============================================

Model tests
-----------

The tests in ``dv/model/tests`` check the reference model
(``dv/model/README.rst``) against float64 references, NumPy and exact
arithmetic. One of them checks a limit on the data instead.
``test_saliency_clips.py`` runs the bit-accurate saliency model on the test
clips at both analysis sizes and fails when more saliency samples clip than
the saliency specification allows (*Grid sampling* in ``doc/saliency.rst``).
It prints the share of clipped samples of each clip source and size.

``test_config.py`` checks the model's configuration check, which returns the
lowest code of the checks that a register set fails (doc/interface.rst,
Errors). The model finds the anti-aliasing limit of each lattice from the box
and lane rules of its own EWA path, never from a table: for a splat whose
covariance diagonal sits at the floor it counts the candidates inside the box
for every first residue of the top row, and the limit is the largest
``SIGMA2_DISP`` at which every count fits the 24 lanes. The tests check that:

* the limit equals the table of doc/interface.rst (Supported range of the
  inline build) for every N and row step s, with the table's values typed into
  the test;
* a splat at the limit takes one pass at every first residue and a splat one
  above it takes two at some residue, both counted by ``render.ewa_passes``;
* no value above the limit packs, up to the box of 7 rows and 23 columns;
* each code comes from one out-of-range field, top/bottom input, the delay and
  code 8 only in the inline build, a margin of 24 rows in both builds (23 rows
  are accepted at a step of 1 and 25 lines), and the lowest code when several
  checks fail;
* the last-row rule refuses, in both builds, a panel height at which the last
  nominal row plus the margin reaches PH + 48 and accepts one row more;
* the line buffer rule refuses only in the inline build, and accepts a margin
  of 20 rows at a step of 1 and a delay of 32 lines (21 refused), 22 rows at a
  step of 2 and 16 lines, 18 rows at a step of 0.5 and 63 lines (19 refused),
  and, taken alone, every margin up to 23 rows at delays of 2 to 5 lines and at
  every delay of 10 to 16 lines at a step of 2;
* the panel step limits are 0x6B1F across and 0x6690 down in both builds, one
  step above either is code 9, and so is a step of 10 across.

An identity warp of 64x32 views of random colours, four views, N = 3 and a
``SIGMA2_DISP`` of 95, rendered by the model's integer rules into a panel 24
rows high and as wide as the image at 2.0 down, must have at least 99 % of its
subpixels within 2 codes of the model's float64 EWA at the largest accepted
horizontal step, and fewer at the refused steps of 10 and 15.

``test_inline.py`` runs ``inline.rules_progress``, the token rule and the
window throttle alone, at vertical steps of 0.5, 1, 1.5, 2 and 3 on a
320x180 and a 1080p view. Every margin from 0 to 23 rows lets the frame
finish, and a margin of 24 rows stops it before the last row retires. At a
step of 1 with 1080 lines, every margin finishes at the smallest panel height
that the last-row rule accepts and stops one row below it, and at a step of
2.25 no panel of 2160 rows lets the last source row start at margins of 0, 16
and 23 rows.

``inline.inline_progress`` adds the inline grants and the line buffer to the
two rules. The input takes a line of 2 x W pixels while the 16,384-pixel
buffer has room for it behind the render, the render starts source row y once
line y has arrived and the throttle lets it, and a row retires once
``inline.grant_line`` has granted it and the token rule lets it. A frame ends
when every panel row has retired and every source row has started. The test
sweeps the vertical steps 0.5, 0.667, 0.75, 1, 1.25, 1.5 and 2, every delay
whose rows lie in 20 to 32, every margin from 0 to 23 rows and view widths of
1920 and 960, with 1080 lines and a panel of the step times 1080 rows, at most
2160. Every set that the model's check accepts ends. At a width of 1920 every
set that the line buffer rule refuses stops before its first retire, among them a margin
of 21 rows at a step of 1 and a delay of 32 lines, and 19 rows at a step of 0.5
and 63 lines. At 960 pixels the buffer holds eight lines, so some refused sets
end as well.

``inline.full_rate_progress`` times the same rules under a render at full
rate, in input lines from the start of frame as exact fractions. Line y
arrives at time y + 1, the render starts source row y once its line has
arrived, the row before it has ended and the throttle lets it, and ends it
one line later. Rows are granted by ``inline.grant_line`` and no faster than a
panel-rate sink takes them, and row R retires, in order, once it is granted
and the source rows that the token rule needs have ended.
``inline.granted_waits`` gives the rows that retire after their grant. The
sweep of the vertical steps above and 3, every delay whose rows lie in 20 to
32 and every margin from 0 to 23 rows, at 1920x1080, checks that no set that
the check accepts makes a granted row wait. At each delay the margin one above
the largest accepted one, where only the token or the throttle rule of
doc/interface.rst refuses it, must make a row wait: at once where the token
rule refuses it (42 pairs), and where the throttle rule does (11 pairs) once
the render takes 65/64 of a line period. At those pairs the held source row
ends in the very line period in which the first row that needs it is granted,
so the throttle rule keeps one line period of render time more than the token
rule, which accepts a row that retires in the line period of its grant. At a
step of 2 with 256x32 views and a 38-row panel, 10 lines and 23 rows make
every row wait, the first one 3 lines, 11 lines and 19 rows make every other
row wait half a line, and 10 lines and 16 rows make none.

Every test generator refuses a margin above the model's largest, 23 rows, and
the inline generator also one that makes a granted row wait at its delay.
``test_generator_sets.py`` puts the register sets of ``gen_e2e.py`` and
``gen_inline.py`` through the model's check. The memory-to-memory sets pass
at their own margins. The inline generator takes its margin from the reach of
the rendered frames, so its sets, and those of the full-width stream, must
pass at every margin from 0 to 23 rows that makes no granted row wait at
their delay.

Unit tests
----------

Each unit test lives in ``dv/unit/<test>`` and is described in the table
below. Expected values come from the model or an independent implementation
written in the testbench or in its ``gen.py``.

Every unit testbench that answers AXI traffic uses the DRAM model
``amv_axi_dram`` of ``dv/bfm``. Where the unit is a client of the arbiters
(``asm_feeder``, ``asm_feed_cap``, ``frame_reader``, ``frame_writer``,
``render_stage``, ``render_stage_inline``, ``solve_stage`` and
``solver_mem``), the testbench connects it to ``amv_unit_memory``, which holds
both arbiters and the model. ``analysis_stage`` connects its read client to the
model directly and its writers through the write arbiter, and ``warp_interp``
connects its read port directly. The arbiter and port guard tests place the
model behind the unit under test, and both arbiter tests draw their legal and
illegal requests and check the illegal-request reports with the include
``dv/bfm/amv_arb_requests.svh``. ``asm_feeder`` and ``asm_feed_cap`` take the
feeder, map store and memory wiring from ``dv/bfm/amv_feeder_wiring.svh`` and
load their cases with ``dv/bfm/amv_feeder_cases.svh``. Tests whose memory
behaves differently on purpose set the model's options (*AXI4 DRAM* in
``dv/README.rst``):

=======================  ==========================================================
Test                     Model settings beyond latency and backpressure
=======================  ==========================================================
``asm_feeder``,          A read of a word the case did not load fails the test
``asm_feed_cap``
``warp_interp``          One ID, so reads return in order. Unloaded words read as
                         ``0x7FF00001`` XOR their byte address, and the error beats
                         of each case are armed as range rules
``axi_rd_arb``           Data and beat responses follow from the address, and
                         bursts do not interleave
``axi_wr_arb``           Responses follow from the address, every write beat is
                         checked with its strobes, and ``wready`` waits for an
                         accepted address
``axi_guard``            Read data follows from the address, every write beat is
                         checked with its strobes, bursts do not interleave, and
                         only ``por_n`` resets the model
=======================  ==========================================================

=======================  ========================================================
Test                     Covers
=======================  ========================================================
``analysis_stage``       Three clip frames with known disparity through the
                         analysis stage, every bin word against the model, match
                         counts and scene cuts. Inline build: the clips through
                         the stream input at one pixel a cycle with gaps, a
                         frame dropped at the input, a frame cut short by an
                         early start of frame and the frame after it in the
                         same sets, each against the model
``asm_core``             Constraint assembly against the model: random problems,
                         no matches, a scene cut, a tall grid, the four-point cap,
                         the overflow flag, and matrix loads right behind stores
                         from a program of their own (``forward.asm``)
``asm_feed_cap``         Feeder and both assembly cores at the four-point cap,
                         cycles per vertex
``asm_feeder``           Feeder records for both cores against the model
``async_fifo``           Clock crossing at several clock ratios, a reset of each
                         side alone in mid-traffic and a write in the first cycle
                         after each reset. An edge checker flags any change of
                         ``wr_ready`` between write clock edges, and of
                         ``rd_valid`` between read clock edges, while that side
                         is out of reset
``axi_guard``            Port guard across a core reset with reads and writes
                         open, write filling up to WLAST, reopening when idle.
                         ``rst_n`` falls between edges, and an edge checker
                         flags any change between ``clk`` edges of the inputs
                         of the registers that only ``por_n`` resets (accept
                         strobes, the words the slices and the length queue
                         take, the counters' next values)
``axi_rd_arb``           Read arbiter priority and routing by ID. Illegal
                         requests of every kind from one client while the others
                         run, taken with and without earlier bursts of that
                         client open: the SLVERR beats, their count and their
                         order against a per-client model, and the report
``axi_wr_arb``           Write arbiter priority, data order behind the address
                         order and response routing. Illegal requests of every
                         kind as for reads: their data taken and kept off the
                         port, the SLVERR response after the data and behind
                         the client's earlier responses, and the report
``back_sub``             Backward substitution at bands 3, 19 and 109 with gaps,
                         stalls, a reset and an abort
``bfm``                  The bus-functional models against each other
``binner``               Bins of four by confidence, row flushes, backpressure.
                         Two matches into one cell at every distance from 1 to
                         20 cycles, with the stream idle or carrying matches of
                         other cells between them, and full cells whose fifth
                         and sixth matches arrive back to back, against the
                         model
``box_filter``           Box filter bit for bit against the saliency model
``config_check``         Configuration check of both builds against the error
                         table of the interface specification: both sides of
                         every range limit, every lattice A, B and N with
                         ``SIGMA2_DISP`` on both sides of its anti-aliasing
                         limit, margins and delays at several vertical steps,
                         both sides of the last-row and line buffer margin
                         rules, the largest margin and the next one under the
                         token and throttle rules at steps of 1.0, 1.5, 2.0
                         and 3.0, both sides of the panel step limits across
                         and down, 4,000 random sets, 2,000 more around the
                         margin rules, 2,000 around the token and throttle
                         rules and a reset, with every code expected at least
                         once
``ctrl_regs``            Register block: access rules, interrupts, error
                         details with the illegal-request fields, shadow commit
                         at slot start, withdrawal and the meeting points
``ewa_lattice``          Lattice tables of the render unit against the lattice
                         enumeration of the render specification for every A
                         and B at N from 1 to 9, N of zero, and a frame start
                         during the table fill
``ewa_unit``             EWA render unit against the render model, multi-pass
                         splats, backpressure, a reset in mid-stream
``features``             Corner features and descriptors against the analysis
                         model, with the records of the first frame held off
                         until the tile-row buffers fill and the pipeline
                         stalls its pixel input
``fft``                  FFT core bit for bit against the model and within bounds
                         of NumPy
``fp_fixed``             Solver number conversions to and from fixed point
``fp_mul``               Solver multiply against the format rules
``fp_recip``             Solver reciprocal against the format rules
``frame_reader``         Frame reader bursts, half resolution, odd widths,
                         unaligned bases, backpressure, error responses, and
                         the flag of each done pulse when the next frame
                         starts at the take of the last pixel or while it
                         waits
``frame_sched``          Slot scheduling, truncated frames, bin-set reuse, a
                         solve at a new view size right behind a truncated frame
                         (old warp absent, bin set reused), the watchdog
                         budget, a shadow write during a frame and a shadow
                         write that withdraws a commit
``frame_sched_inline``   Inline slot flow: a slot per start of frame, the solve
                         beside the analysis, abort and drain at the next start
                         of frame, warp latch and identity warp after a grid
                         or view size change, a truncated frame and its bin
                         set, frames dropped while stopped or misconfigured, a
                         shadow write during a frame and a shadow write that
                         withdraws a commit
``frame_writer``         Frame writer bursts once all beats are buffered
``grid_sample``          Grid sampler against the saliency model, clamped edges,
                         a reset in mid-frame
``l1_cache``             L1 cache against per-subpixel sums between tokens,
                         full-size rate, backpressure, a reset in mid-traffic
``ldlt_engine``          LDLT engine at bands 3, 19, 40 and 109, gaps,
                         backpressure, a reset and a pivot failure
``matcher``              Hamming matcher against the analysis model
``normalize``            Normalizer against the render model
``panel_out``            Panel output pacing, discard after a panel reset, the
                         clock crossing and the underrun count. Each reset falls
                         at an edge of its own clock, between edges of the
                         other, and edge checkers flag any change of
                         ``po_in_ready`` between ``clk`` edges, and of the FIFO
                         output or the underrun step between ``panel_clk``
                         edges, while that side runs. Frames of
                         2 lines on a 16-row panel, whose last row must be
                         granted by line step 3 plus 36 cycles (a row of 24
                         pixels and 12 more) for each row below the image:
                         682 cycles into the frame against a bound of 762,
                         where the earlier pacing gave 1,018
``pcs_dot``              Scalar product against the format rules
``ram_tiling``           RAM wrapper tiling onto macros
``ram_tree``             Staged RAM at 0 to 3 levels against a reference array:
                         read latency, visibility of writes, held data, a
                         reset with reads in flight
``regs_header``          Register block against the software header, and the
                         ``ERROR_INFO`` fields and AXI client numbers of the
                         header against the RTL includes and the specification
``render_stage``         Three frames into a nine-view panel with random, absent
                         and twice-baseline warps, a reset in mid-frame, a
                         fourth frame at a margin of zero with late and early
                         drops, and a fifth whose image reaches 4 rows below
                         the panel at a margin of 1 row, so that its last
                         source rows are dropped as late on the last panel
                         rows, with its sums against the model
``render_stage_inline``  Inline render from the frame stream through the panel
                         output: delays of 10 and 16 lines, an early end in line
                         98 at the first pixel boundary at which every L1 holds
                         entries (seen through the hierarchy), a reset in
                         mid-frame. Then two frames of 64x40 views whose image
                         reaches 80 rows on a 48-row panel: the first is ended
                         by a start of frame 200 cycles after all 48 rows have
                         left (after 33 or 34 input lines), and both frames
                         must match the model bit for bit with balanced sums
``saliency``             Saliency maps of both views against the model and NumPy
``scene_cut``            Scene-cut detector, no comparison across a change of
                         view or grid size
``sobel``                Sobel magnitude bit for bit
``solve_stage``          Solve stage against the assembly and LDLT models: two
                         grids, no correspondences, a pivot failure, aborts and a
                         reset in mid-solve. ``make unit-solve_stage-full``
                         solves a 192x108 grid at the four-point cap, with the
                         assembly records against the model and at least 99.9%
                         of vertices within 0.5 pixel of a float64 solution of
                         the assembled system
``solver_mem``           Solver memory bursts, reverse prefetch, warp writes,
                         back-to-back starts
``stream_in``            Video input crop and pad, early and late start of frame,
                         the abort pulse, a ready that changes only at the clock
                         edge, frames dropped at the port, a reset in mid-frame
                         with a start of frame in the first cycle after it
``sync_fifo``            Synchronous FIFO, with and without ``LATE_POP``, and
                         register slice at every level
``unpack_scaler``        Unpacker and scaler against an independent model at
                         several sizes, a reset in mid-frame
``warp_interp``          Warp interpolation: valid, absent and other-grid warps,
                         twice the baseline, read errors, a core reset in mid-row
``watchdog``             Solve deadline watchdog
``window``               Window: four units in groups of four records on crowded
                         and on free banks, tokens behind full queues, retire in
                         both builds with the output-wait count, early and late
                         drops, an early end with records in flight, a reset in
                         mid-traffic, the rates and the weight sums. A frame
                         whose tokens run 5 rows below the panel, with late
                         records on every cycle from the retire of the last
                         row until 20 cycles after ``win_frame_done``, the
                         sums checked at ``win_frame_closed``
``window_hazard``        Window read-modify-write order at the ports, one unit
                         into one bank of an otherwise idle window: two records
                         into one word at every distance from 0 to 20 cycles, a
                         record swept across the retire of its word, and the
                         retire of a word swept across the record of its next
                         occupant 48 rows on, each with 24 cases or more on both
                         sides of the change of order. Early ends with records
                         on 1 to 16 consecutive cycles up to the frame-end
                         tokens, each cycle's records the first of their row,
                         then the next frame. Resets in mid-traffic, during a
                         retire and during an early-end clear, each followed by
                         a full frame. Every frame's sums against a reference
=======================  ========================================================

The full-size render rate of ``make unit-render_stage-full`` (see the render
unit's description, *Full-size rate*) was measured again after the window banks
were built on staged RAMs with a read-modify-write loop of 7 cycles. The unit
with three views still took 6,720 cycles per input line against 8,889, the
bank load was still 0.435, and the band took 305,208 cycles against 305,212
before, with every pixel and the emitted weight matching the model.

``make unit-solve_stage-full`` runs outside ``make test`` and
``make test-long`` (see *Solve stage* in ``doc/solver.rst``). It was last run on
commit 2df22a5 and passed. The four solves took 5,345,592 cycles against 7.0 M, all
82,944 assembly records matched the model, and 82,944 of 82,944 vertices lay
within 0.5 pixel of the float64 solution of the assembled system. The run took
376 s of wall time and 540 s of processor time, generation included, at a load
average of about 9 to 11 on 8 cores. On a copy of its vectors with 83 reference
vertices moved by one pixel and one record bit flipped, the run reported the
record and failed with 83 misses against the 82 that 99.9% allows, and with 82
vertices moved it passed.

A copy of the window bank whose forwarding dropped the oldest kept write, run
without the bank checker, failed ``make unit-window_hazard`` in 44 of its 359
cases, so the test's own reference catches a forwarding fault of the staged
bank. The copy is not part of the mutant table.

Top-level tests
---------------

The top-level tests are tasks of ``tb_m2m``, listed in ``dv/tb/tests.txt`` and
described in ``dv/README.rst``. They cover the register map (``reg_reset``,
``reg_rw``, ``prog_window``, ``scratch_lock``), interrupts (``irq``),
configuration errors (``config_error``), shadow registers (``commit``), the
descriptor queue (``desc_queue``), resets (``core_reset``, ``core_reset_desc``,
``por``, ``por_traffic``) and the end-to-end runs against the model
(``e2e_bins``, ``e2e_warp``, ``e2e_nomatch``, ``e2e_frames``, ``e2e_baseline2``,
``e2e_axi_error``, ``e2e_short_band``, ``e2e_deadline``, ``e2e_scene_cut``,
``e2e_trunc_resize``, ``e2e_shadow``, ``e2e_margin``) and illegal AXI
requests (``illegal_axi``, see *Illegal AXI requests* below).

``config_error`` refuses one out-of-range field at a time, a margin of 24 rows
among them (code 5), and then starts a slot with ``SIGMA2_DISP`` at 0xFFFF and
a margin of 23 rows, which the memory-to-memory build must accept, and one at
the largest horizontal panel step (0x6B1F). Last, a horizontal step one above
the limit and a step of 10 must each be refused with code 9, each after a core
reset and after the AXI port has drained.
``e2e_margin`` (``make top-e2e_margin``) sends a frame whose set holds a
margin of 24 rows, which is refused with the model's code (5) and not
counted in ``CNT_FRAMES_IN``, then a frame at the largest margin, 23 rows at a
vertical step of 2, and a flush that solves it. The fourth descriptor is a
frame refused again for its margin, and its slot renders the frame of the
second. The warp and the output frame are compared with the model, with
balanced weight sums.

Both top-level file lists, ``dv/tb/tb_m2m.f`` and ``dv/tb/tb_inline.f``, bind
the checker of every unit that their build instantiates, so every unit
assertion also runs in the top-level tests.

The end-to-end tests of the corner cases each run the whole block against the
model:

=====================  ============================================================
Test                   Stimulus and checks
=====================  ============================================================
``e2e_short_band``     One frame on a 32x4 grid, so the band (5) is shorter than
                       the 14-cycle scalar product. Bins, the warp slot and the
                       output frame bit for bit, and the weight sums.
``e2e_deadline``       Three frames and a flush. ``WDOG_BUDGET`` is set to a
                       quarter of the first solve's ``CNT_SOLVE_CYCLES``, at most
                       20,000 cycles, for the solve of frame 1. Checks
                       ``DEADLINE``, ``irq``, ``CNT_DEADLINE``, no ``SOLVE_FAIL``,
                       ``WARP_VALID`` still set, frame 1 rendered with the warp of
                       frame 0, and the next solve's warp, whose temporal target is
                       the warp of frame 0.
``e2e_scene_cut``      Frame 0 from ``testsrc2``, frames 1 and 2 from
                       ``mandelbrot`` and frame 3 from ``testsrc2`` at 256x144
                       views. Checks ``SCENE_CUT``, ``irq`` and ``CNT_SCENE_CUT``
                       at frame 1 only, the warp of frame 1 without the temporal
                       term and that of frame 2 with it, and no cut at frame 3,
                       which would be one if compared.
``e2e_trunc_resize``   Frame 0, then frame 1 truncated by SLVERR on its first
                       input read while a 256x144 set is written and committed,
                       then frame 2 at that size and two flushes. Checks
                       ``TRUNCATED``, ``PENDING`` held until the next slot start,
                       the truncated frame's bin set taken again, the warp of
                       frame 2 toward the regular grid (the warp of frame 0 has
                       another view size) and its output frame.
``e2e_shadow``         A second set written and committed during frame 0 and
                       taken by frame 1 only. During frame 1 a third set is
                       begun, committed and written once more, so ``PENDING``
                       reads 0 and frame 2 keeps the second set. Bins and warps
                       bit for bit against the model of the set in use.
=====================  ============================================================

Each of the five has passed once with seed 1 (``make top-<test>``). Every bin
word, warp word and output pixel they compare matched the model, every warp
vertex lay within 0.5 pixel of float64, and the output frames had 99.95% or
more of their subpixels within 2 codes of float64 with balanced weight sums.
The solve of frame 1 in ``e2e_deadline`` was aborted at a budget of 20,000
cycles, where the solve of frame 0 had counted 91,455 in
``CNT_SOLVE_CYCLES``.

``por_traffic`` asserts ``por_n`` with ``rst_n`` while AXI bursts are
outstanding and a slot runs, with the DRAM model reset by ``por_n`` too, then
checks that ``rready`` and ``bready`` stay low during the reset, makes an APB
write in the first cycle after the reset, checks every register against its
reset value and runs one frame's analysis to its end. The block
masters the AXI port and is unconfigured after the reset, so its first AXI
transfer comes only with the restarted slot.

Inline tests
~~~~~~~~~~~~

The inline build has its own testbench, ``tb_inline``, with its tests listed
in ``dv/tb/tests_inline.txt``. You run one with ``make inline-<test>``, which
first writes the expected files with ``dv/tb/gen_inline.py``. The generator
keeps its renders in ``build/inline/model_cache``, because one clip frame
takes about two minutes in the render model on an idle machine, so the first
test after a change of the model takes longest. A render is found again by the
frame's pixels, the registers that the render reads, its warp and the source
of the render and warp interpolation models, so an edit elsewhere in the
generators keeps the renders.

The video tests stream 320x180 side-by-side clip frames of ``testsrc2`` with
the known disparity and keystone of ``amv_model.clips`` (11 pixels scaled to
the clip) into a 640x360 panel with nine views and a 32x18 grid. The input is
paced at the frame period that the analysis of a 256x144 image needs (its
saliency takes 1,048,576 cycles a frame), which is 5,200 core cycles a line
with 24 blank lines a frame, unless a test says otherwise. A frame of another
height h keeps the frame rate, as a real source would send it. Its line period
is 5,200 x 180 / h cycles and its blanking 24 x h / 180 lines, both rounded up
(6,500 cycles and 20 lines for the 256x144 frames of ``trunc_resize``), so that
its active lines and its whole frame take at least as long as those of a
320x180 frame. The panel-rate sink takes a panel row in 2,573 panel cycles, the
1080p60 ratio of panel line to input line. The expected frames come from
``amv_model.inline.schedule``, which gives each frame its warp (the identity
for the first two frames, then the warp of the frame two before), and from the
bit-accurate warp interpolation and render models. The margin
``OUT_DELAY[21:16]`` is set to the largest row reach of the rendered
footprints (plus one row below), so no contribution can be late or early by
construction of the retire rule and the window throttle.

Every complete output frame is checked as follows:

* every pixel against the bit-accurate model, and every ``tlast`` in place;
* at least 99% of 10-bit subpixels within 2 codes of the float64 EWA model,
  with the first 20 misses listed in the log;
* ``SUM_EMITTED`` against the model and equal to ``SUM_RETIRED``, with no late,
  early or discarded weight, and no change of ``CNT_LATE`` or ``CNT_EARLY``.

In ``frames``, ``delay_min``, ``delay_max``, ``input_gaps``, ``early_sof``,
``early_end``, ``cut_resize`` and the ``recovery_`` tests no input line after
line 0 of a frame may be held past its period, because the input must not stall a stream at the
1080p rate. Line 0 may wait for its slot to start.

A monitor in every inline test samples ``vin_tready`` in each core cycle in
which a pixel is offered. Its account of a frame opens in the cycle in which
the pixel with ``vin_tuser`` is first offered and closes when the frame has all
its lines, at the next start of frame or at a reset. The log gives, per frame,
the cycles with ``vin_tready`` low in all, the longest run of them, and those
before the end of line 0. A start of frame that comes before the frame in
progress has all its lines is early, and its account must stay within 4,096
cycles. An early start of frame that follows another with no complete line in
between adds to the same account, so two in a row share the bound.

The monitor also counts the hold at every start of frame as the interface
specification defines it (Input hold at a start of frame), up to the take of
the frame's eighth pixel, and logs it with the kind of the start of frame,
which it knows from the test's own stimulus: early, with a solve still running
(``deadline_sof`` and ``recovery_late_solve`` name that frame), after a change
of view size or a frame flagged truncated, or normal. Every start of frame
that is not early must be held at most 16 cycles, in every inline test and at
once when the bound is passed. Starts of frame in ``full_rate``, whose input
has no blanking, and in ``sink_random``, whose sink is slower than the panel,
are logged and not checked, because the specification's bound needs the
previous output frame to have left.

A truncated output frame may deliver any number of complete rows up to the
bound of ``truncated_rows``, each equal to the model, and its weight sums must
add up. The sums are read after each output frame, when they hold that frame's
values.

=====================  ============================================================
Test                   Stimulus and checks beyond the above
=====================  ============================================================
``frames``             Four frames at a delay of 12 lines, the last two rendered
                       with the solved warps of the first two, always-ready sink
``sink_random``        Three frames into a sink with 70% random ``tready``, panel
                       clock at 400 MHz (core 600 MHz)
``delay_min``,         Two frames at 10 and 16 lines into a sink paced at the
``delay_max``          panel rate (640 pixels in every 733 panel cycles). The
                       delay is measured at the ports from the input start of frame
                       to the output start of frame, and the input lines received
                       by then must equal ``OUT_DELAY[5:0]``. ``CNT_OUT_WAIT``
                       must not rise.
``input_gaps``         Two frames with random gaps in the input (60% valid, up to
                       3 idle cycles)
``full_rate``          Two frames at one pixel a cycle with no blanking, at a
                       delay of 16 lines, so that the window throttle holds the
                       render (no early splat, R13)
``early_sof``          A start of frame in line 90 at pixel 300, then a complete
                       frame, at 10 lines into a panel-rate sink. Weight sums of
                       both frames, ``TRUNCATED`` and ``CNT_TRUNCATED``, and no
                       output wait in the second frame (R12, R14).
``early_end``          A start of frame right after the end of line 19, then a
                       complete frame, at 10 lines into a panel-rate sink. The
                       second frame must start with 10 input lines received,
                       measured as in ``delay_min``, and ``CNT_OUT_WAIT`` must
                       not rise.
``core_reset_video``   A core reset in mid-frame with the output flowing, an APB
                       read and an input pixel in the first cycle after it, then
                       the next frame rendered with no warp
``panel_reset_video``  A panel reset in mid-frame with the output flowing, no
                       panel pixel until the next frame, ``CNT_OUT_DISCARD``
                       counting, then the next frame checked
``config_error``       Delays of 9 and 17 lines, a margin of 24 rows, the
                       smallest margin that the token rule refuses at the
                       delay of 12 lines (21 rows), a horizontal panel step of
                       0x6B20, top/bottom input, ``SIGMA2_DISP`` one above the
                       limit of the test lattice (418 at N = 9, s = 6), and
                       that value with a margin of 24 rows: each frame is
                       refused with its code in ``ERROR_INFO`` (5, 5, 5, 5, 9,
                       4, 8 and 5), no panel pixel and no change of
                       ``CNT_FRAMES_IN``
``limits``             Four frames into an always-ready sink, at the test
                       lattice's limit of 417 and a delay of 16 lines with a
                       margin of 22 rows, the largest that the delay and
                       margin rules accept at a step of 2. Frame 0
                       carries a margin of 24 rows and frame 2 a
                       ``SIGMA2_DISP`` of 418, and each is refused as in
                       ``config_error``, sent at one pixel a cycle. After each
                       of them the set is committed again and the test waits
                       for ``STATUS.IDLE``, so the solve of frame 1 ends in the
                       slot of frame 2. Frames 1 and 3 are checked against the
                       model, frame 3 with the warp of frame 1, with no
                       ``CONFIG_ERROR`` after them, ``CNT_FRAMES_IN`` of 2 and
                       no deadline or failed solve.
``inline_errors``      Five frames: line 40 nine pixels long, line 60 cut to 400
                       pixels, line 100 without ``tlast`` (so the next line is
                       dropped and the next start of frame comes early), then a
                       complete frame with one extra line, which makes the start
                       of the fifth frame late. The model renders the frame
                       stream that the input forms (the short line padded with
                       zero, the lines after the lost one moved up), and the
                       schedule solves none of the flagged frames, so a solved
                       one would change a later frame's warp. ``CNT_TRUNCATED``
                       is read after every output frame, the early-ended frame
                       must discard weight, and ``TRUNCATED`` is set.
``deadline``           Four frames with ``WDOG_BUDGET`` at 2,000 cycles for the
                       solve of frame 1 and back at zero for the next. Frame 3
                       renders with the warp of frame 0, the solve of frame 2
                       is compared word by word in the DRAM model once the block
                       is idle, and ``DEADLINE`` and ``CNT_DEADLINE`` show one
                       abort.
``deadline_sof``       Four frames with ``WDOG_BUDGET`` at twice the frame
                       period, so that it cannot end a solve first. From the
                       start of frame 2 until frame 3 is let in, the DRAM model
                       answers reads as a memory busy with another master
                       would: after 2,000 to 4,000 cycles, with a read beat in
                       1 % of cycles and a read address taken in 10 %. The
                       solve of frame 1 therefore still runs at the start of
                       frame 3. The port may take that start of frame and one
                       more pixel before ``vin_tready`` falls, and must hold it
                       low for at most 16 cycles there, whether or not the
                       solver transactions on the port (read IDs 2 to 5, write
                       IDs 1 to 4) have closed. ``irq``, with only
                       ``DEADLINE`` enabled, must rise after the start of frame
                       and after that drain, and ``DESC_STATUS`` must count the
                       slot of frame 3 by then. Frame 3 renders with the warp of
                       frame 0, the solve of frame 2 is compared in the DRAM
                       model, and ``DEADLINE`` and ``CNT_DEADLINE`` show one
                       abort.
``scene_cut``          A ``testsrc2`` frame, then three ``mandelbrot`` frames.
                       The warps of frame 1 (the cut, no temporal term) and frame
                       2 (term back) are compared in the DRAM model. The
                       generator solves the cut frame with the term as well and
                       stops if the two warps agree. ``CNT_SCENE_CUT`` and
                       ``SCENE_CUT`` against the model's cut count.
``shadow``             ``LATTICE`` written and committed at line 60 of frame 0,
                       which frame 1 takes and frame 0 does not. At line 60 of
                       frame 1 a new ``LATTICE``, a commit and a ``ZERO_CODE``
                       write, which withdraws the commit, so frame 2 keeps the
                       set of frame 1. ``COMMIT`` and the shadow copies are read
                       back at set lines, and each frame is checked against a
                       model render of its own set.
``trunc_resize``       A complete frame, then an early start of frame at line 90
                       pixel 300 of the next, with a 256x144 view size (analysis
                       step, grid step and reciprocal to match) written and
                       committed at line 40 of that frame. Two 256x144 frames
                       follow, both rendered with no warp because the only warp
                       is of the old size. The solve of the first of them, whose
                       temporal term must then pull toward the regular grid, is
                       compared in the DRAM model.
``cut_resize``         The first frame ended at line 2 pixel 0, within the
                       window's clear after reset, with a 256x144 view size
                       written and committed at line 1, so that frame is never
                       solved. A 256x144 frame follows at the clip frame rate
                       (6,500 cycles a line, 20 blank lines) into an
                       always-ready sink, and its output frame, whose 72 rows
                       below the image lie past every source row, is checked
                       against the model. The start of frame after it must be
                       held at most 16 cycles, and a core reset ends the test
                       after two lines of that frame.
``por``                A complete frame, then a power-on reset (all three reset
                       inputs) in the next frame, whose lines after line 32 are
                       sent without gaps, in the first cycle with an AXI
                       transaction open and an input pixel offered. A read and an input pixel in the first
                       cycle after it, every register at reset, and a frame
                       without a warp after the block is configured again.
                       The DRAM model is reset with it, as the rest of the
                       system is at power-up, because ``por_n`` may not be
                       asserted alone while AXI transactions are outstanding.
``short_band``         Three frames on a 32x4 grid, so the band (5) is shorter
                       than the 14-cycle scalar product. The warps of frames 0
                       and 1 are compared in the DRAM model, and frame 2 renders
                       with the warp of frame 0.
``nomatch``            A clip frame, a cut to a flat grey frame without
                       features, then another clip frame. ``CNT_MATCHES`` is
                       read when each frame after the first is let in, and
                       again at the end, and must hold the model's match count
                       of the frame before (zero after the flat one). The warp
                       of the flat frame, solved without the temporal term, is
                       compared in the DRAM model, and every vertex must lie
                       within 0.5 pixel of the regular grid. ``CNT_SCENE_CUT``
                       against the model's cut count.
``baseline2``          Three frames with nine views from -0.5 to 1.5 at twice
                       the baseline (``VIEW_CFG[31:16]`` of 2.0). Frame 2
                       renders with the warp of frame 0, and the warps of frames
                       0 and 1 are compared in the DRAM model.
=====================  ============================================================

The ``recovery_`` tests cover the inline input after an early start of frame
and after a solve that runs into the next start of frame (review findings R12,
R14 and R16 to R18 in ``doc/design_review.rst``). Their cuts come after the solve running in the slot has
ended, which ``CNT_DEADLINE`` at zero confirms, except in
``recovery_late_solve``. Every output frame is checked as above, a frame ended
early must discard weight, and ``CNT_TRUNCATED``, ``TRUNCATED`` and
``CNT_FRAMES_IN`` are read once the block is idle.

=======================  ==========================================================
Test                     Stimulus and checks beyond the above
=======================  ==========================================================
``recovery_midline``     A complete frame, then a start of frame at line 40 pixel
                         470 (in the right view), then a complete frame, at 10
                         lines into a panel-rate sink. The third frame renders
                         with the warp of the first, starts with 10 input lines
                         received and makes the output wait in no cycle.
``recovery_midframe``    A complete frame, a start of frame right after line 89,
                         then two complete frames at 10 lines into a panel-rate
                         sink. The warp of the first frame after the early end,
                         whose analysis starts at that start of frame, is
                         compared in the DRAM model, with the warp slots filled
                         with a pattern beforehand.
``recovery_double``      A complete frame, a start of frame at line 60 pixel 200,
                         and another six pixels into the frame that it starts
                         (R17), then a complete frame, at 10 lines into a
                         panel-rate sink. The frame of six pixels has no output
                         frame. Both early starts of frame share one
                         ``vin_tready`` account, and the last frame must match
                         the model with no output wait.
``recovery_cut``         A ``testsrc2`` frame, a ``mandelbrot`` frame ended at line
                         90 pixel 300, and another ``mandelbrot`` frame (R18). The
                         model keeps the thumbnail rows that the ended frame
                         delivered (vertex rows 0 to 8, whose analysis lines need
                         input lines up to 84) and the first frame's for the
                         rest, and flags the cut at the third frame only.
                         ``CNT_SCENE_CUT`` must read 0 at line 5 of the third
                         frame and 1 at the end, with ``SCENE_CUT`` set.
``recovery_late_solve``  Four frames with no ``WDOG_BUDGET``. From the start of
                         frame 2 until frame 3 is taken, reads are answered as in
                         ``deadline_sof`` and write responses after 2,000 to
                         4,000 cycles, so the solve of frame 1 still has
                         transactions open at the start of frame 3 (R16).
                         ``vin_tready`` may be low for at most 16 cycles at that
                         start of frame, and ``DESC_STATUS`` must count its slot
                         300 cycles after it is taken. At the port, the next
                         solve's first bin read (read ID 4 in the bin set of
                         frame 2) must follow the drain of every solver
                         transaction, and so must the first write into the bin
                         set of frame 1, which frame 3 takes. ``CNT_SOLVE_CYCLES``
                         must keep the figure of the solve of frame 0. The warp of
                         frame 2 is compared in the DRAM model in the slot that
                         the model chooses, with the slots filled with a pattern
                         beforehand, and ``DEADLINE`` and ``CNT_DEADLINE`` show
                         one abort. The solver-memory checker, bound in every
                         inline test, asserts that no L/y read passes the
                         written-through point and that a warp slot completes
                         only after its last write response.
=======================  ==========================================================

In ``short_band``, ``nomatch`` and ``baseline2`` the three warp slots are
filled with a pattern before the first frame, so a warp word that the solve
never wrote differs from the model.

The frames of ``inline_errors``, ``deadline``, ``scene_cut``, ``shadow`` and
``trunc_resize`` are listed in ``dv/tb/gen_inline.py`` with their faults and the
register accesses made during them. The testbench makes each access when the
input has received the given number of lines of the given frame.

Six tests use small frames of random 10-bit colours with register sets of
their own, an identity warp (no frame of theirs is solved before it renders),
the view positions of the clip tests and an always-ready sink. Their expected files come from the same generator.
The 64x32 frames use the small analysis image at a step of 1/4 across
(``ANA_STEP`` 0xFFFF_0400), at which the analysis takes an input pixel in
about four cycles, so their lines carry a pixel every five cycles in a line
period of 1,000 cycles, which the input never holds. Each output frame of an
early-ended frame is checked once the next output frame has started, because
the next render starts only when the ended one is done. Its rows must number
exactly those that had left, and its ``SUM_RETIRED`` must equal the model's
weight of those rows. A whole frame's ``SUM_RETIRED`` must equal the model's
emitted weight.

============================  ========================================================
Test                          Stimulus and checks beyond the above
============================  ========================================================
``early_end_all_rows``        64x32 views into a 64x24 panel at 1.0 across and 2.0 down
                              (the image reaches row 62), four views, ``LATTICE`` A 1
                              B 1 C 0 N 9, ``SIGMA2_DISP`` 100, ``ZERO_CODE`` 0x155, 10
                              lines and a margin of 8 rows. Frame 0 stops after 21 of
                              its 32 lines, and once its 24 output rows have left,
                              frame 1 follows 200 cycles later and is sent whole. Both
                              output frames against the model, with balanced sums.
``early_end_all_rows_twice``  As above, with frame 1 also ended after 21 lines once its
                              24 rows have left, then a whole frame 2. Output frame 2
                              must start within 400,000 cycles of the early end of
                              frame 1 and be complete within 200,000 cycles of its
                              start of frame.
``early_end_few_rows``        As above, with frame 0 ended once 2 rows have left
                              (after 10 lines) and frame 1 once 6 rows have left (after
                              12 lines), then a whole frame 2.
``late_below_panel``          64x40 views into a 71x40 panel at 1.69 across and 2.0
                              down (the image reaches row 78), eight views,
                              ``LATTICE`` A 1 B 0 C 15 N 7, ``SIGMA2_DISP`` 348, 10
                              lines and a margin of one row, below the splat reach of
                              3 rows. One whole frame offered at one pixel a cycle,
                              which the analysis takes at about one in four. Which
                              contributions are late depends on the render's progress,
                              so every subpixel must lie within one code of the range
                              of the codes of the contributions that reach it (or carry
                              the zero code). ``SUM_EMITTED`` against the model, the
                              sums must balance and some weight must be late.
                              The window checker's ``a_sums_balance`` runs on it.
``delay_margin_limit``        256x32 views into a 256x38 panel at 1.0 across and 2.0
                              down, four views, ``LATTICE`` A 1 B 1 C 0 N 9,
                              ``SIGMA2_DISP`` 300, lines of 512 pixels at a pixel
                              every two cycles on average (50 % valid, gaps of 1 to
                              3 cycles) with 100 idle cycles after each. A frame at
                              10 lines and a margin of 23 rows and one at 11 lines
                              and 19 rows, sent at one pixel a cycle, must each be
                              refused with the model's code (5) as in
                              ``config_error``. Then, once the window's clear after
                              reset is over, a frame at 10 lines and the largest
                              margin that the model accepts there (16 rows) against
                              the model, with ``CNT_OUT_WAIT``, ``CNT_LATE`` and
                              ``CNT_EARLY`` unchanged and the output start of frame
                              within one line period (the mean over the frame) of
                              the arrival of line 10.
``panel_step_limit``          64x32 views at 2.0 down, a panel 24 rows high and as
                              wide as the image at the largest horizontal step that
                              the model accepts, four views, ``LATTICE`` A 1 B 1 C 0
                              N 3, ``SIGMA2_DISP`` 95, 10 lines and a margin of 8
                              rows. A frame at a step of 10 and one at one step
                              (1/4096) above the limit must be refused with the
                              model's code (9), then a frame at the limit (0x6B1F,
                              a panel 428 pixels wide) is checked against the model
                              and float64 EWA.
============================  ========================================================

The model shows a limit of the zero-wait rule. Once the last input line of a
frame has arrived, every remaining row may be granted, and the last rows wait
for the render of the last source rows. With an always-ready sink any render
lag at the end of a frame therefore counts in ``CNT_OUT_WAIT``. A sink paced at
the panel rate takes those rows one at a time, which leaves at least 1.5 lines
of slack at a delay of 10 lines and a margin of 15 rows (``make model-test``,
``test_inline.py``). The tests that require no output wait use that sink.

``make inline-target`` runs outside the regular suite. Every line is sent at
the 1080p60 line period of 8,889 core cycles (1,125 lines a frame at 60 Hz and
600 MHz), at one pixel a cycle inside the line, as a live source sends it, and
the test fails if the input holds any line past its period. The first frame is
a complete 1080p side-by-side frame (1920-pixel views, keystone of 11 pixels)
with one view and 45 blank lines, so that its solve gives a 192x108 warp with
vertical displacements of up to 5.5 source pixels. It also shows whether the
analysis takes 1080p input at that line period. The next frame is refused for a
delay of 17 lines (code 5 in ``ERROR_INFO`` is checked), so that its slot runs
the solve with no analysis or render and the frame is dropped at the port after
one line. Once ``STATUS.WARP_VALID`` is set, the test sends the first 96 lines
of two more frames with nine views into a 3840x2160 panel and a sink paced at
the panel rate (3,840 pixels in every 4,400 panel cycles), at delays of 10 and
16 lines, or 16 and 10 with ``TARGET_PLUSARGS=+target_largest_first``. The
first of them starts 20,000 cycles after the warp is complete, sooner than a
frame period after the dropped frame, because nothing is analysed or rendered
in that gap. Both take the newest complete warp, which is the solved one,
although the test does not read which warp the render took.

The two measured frames take the anti-aliasing limit of the lattice, a
``SIGMA2_DISP`` of 417 at N = 9 and a row step of 6 (doc/interface.rst,
Supported range of the inline build), and baseline scale 1 with the nine views
from 0 to 1, each rendered from its nearer source. The generator checks with
the model's lane rule that a splat at that floor takes one pass at every
subpixel column and row residue, and two at 418. It then counts the passes of
every splat of the band under the warp that the known shift implies. At a panel
step of 2 the Jacobian's own covariance stays below the floor, and none of the
552,280 splats of unit 0 inside the panel takes more than one pass, nor any of
the 1,657,736 of the four units. Unit 0 therefore needs 5,760 cycles of EWA
passes for each line of 8,889 cycles. The reach is 15 rows above and below the
nominal row, so the margin is 16 rows, and the model's render slack at the
panel rate is 1 line at a delay of 10 lines and 7 lines at 16.

The generator also gives the margin that views at twice the baseline need at
this keystone and anti-aliasing. It is 27 rows, above the 23 that the
configuration check accepts, so baseline scale 2 is not measured here. The
largest keystone whose margin stays within 23 rows is 9 pixels
(doc/interface.rst, Supported range of the inline build).

For each of the two frames the test reports the output delay and the late,
early and output-wait counts over its 96 lines, and requires the delay to equal
the programmed one and the three counts to stay at zero. The start of frame of
each next frame ends the one before it early, so the counts of the second frame
also cover the early end of the first. The weight sums of each measured frame,
read once it has ended, are reported and must balance with no late or early
weight. A fifth frame of one line ends the fourth, and a core reset ends the
fifth. The test does not compare pixels. The ``vin_tready`` monitor checks the
bound of 4,096 cycles after each early start of frame.

A band replaces whole measured frames because of the simulation time. The run
simulates the first frame, its blanking and the solve (about 15.4 M cycles)
before the band.

``make inline-stream-full`` also runs outside the regular suite, and streams
at the 1080p60 line timing throughout: 1,920 pixels a line (half-resolution
side-by-side, 960x1080 views), a line every 8,889 core cycles and 45 blank
lines a frame, with the known shift (disparity of 36 to 12 pixels before
halving, keystone of 11 pixels), a 192x108 grid, nine views and a 3840x2160
panel behind a panel-rate sink. ``SIGMA2_DISP`` is the lattice's anti-aliasing
limit of 417, checked against the model's lane rule as in ``make
inline-target``. Frames 0 and 1 are sent whole at delays of 10 and 16 lines and
render with no warp, while the slot of frame 1 solves frame 0. Once
``STATUS.WARP_VALID`` is set, the first 64 lines of frames 2 and 3 are sent at
delays of 10 and 16 lines and render with that warp. For each of the four
frames the test reports the output delay, the late and early splats and
``CNT_OUT_WAIT`` over the lines sent, and requires the delay to equal the
programmed one and the three counts to stay at zero. The ``vin_tready``
monitor reports the cycles low and the longest run per frame, and checks the
bound after frame 3's early start of frame. Frame 2's weight sums must balance.
Frame 3's start of frame comes 64 lines into the slot of frame 2, long before
that slot's solve of frame 1 can end, so the generator expects one solve
aborted at its deadline and the test reads ``CNT_DEADLINE`` against it. A core
reset ends frame 3. Output frame 1 is written to
``out_stream_1.hex``, and after the simulation ``dv/tb/compare_stream.py``
renders input frame 1 with the bit-accurate and float64 models and requires
every pixel to match and 99 % of subpixels to lie within 2 codes of float64.
The run simulates about 21 M core cycles.

The margin comes from the reach under the warp that the known shift implies,
15 rows above and below the nominal row, so it is 16 rows. At four panel
pixels per view pixel across, the Jacobian's own covariance is above the floor
horizontally, and the generator finds every splat of unit 0 in the counted
lines taking two EWA passes (2,876 of them in each line, 5,752 cycles of the
8,889 of a line). These lines are rows of wide splats throughout, the case of
review finding R11, and the generator stops if none is found.

Inline results
~~~~~~~~~~~~~~

On the integrated inline build every video test has passed once: each output
frame matches the bit-accurate model in every pixel, with at least 99.95 % of
subpixels within 2 codes of float64 and zero late, early and output-wait
counts, and the weight sums balance in every frame.

Earlier forms of ``make inline-target`` measured the first 64 lines of each
frame at the default anti-aliasing. They found a row grant that an early end
left behind, which made the frame after it start after 9 input lines and wait
on the render. The render stage now drops the grants from an early end up to
the next input start of frame, and ``inline-early_end`` measures that delay.
The form before the current one measured its band at a ``SIGMA2_DISP`` of
0xFFFF, where every splat takes 4 EWA passes (23,040 cycles of passes a line
for unit 0), and failed in both orders on commit 5be565d: the input was held
past 4,096 cycles about six lines into the first measured frame. That setting
is now refused in the inline build (code 8).

The current form passed in both orders on commit fca87fe, on seed 1, with the
two runs started together beside the stream run and other work (load 5 to 20
on the 8 cores). The default run measured a delay of 10 lines and then 16,
the swapped one (``TARGET_PLUSARGS=+target_largest_first``) 16 and then 10. In both the
warp of the first frame was complete at cycle 15,380,013. The counts cover the
96 lines of each frame, and those of the second frame of each run also the
early end of the frame before it.

==========  ======  ===================================  =====  =====  ==============
Run         Delay   Output start, input lines received   Late   Early  Output waits
                    at the ports                                       (``CNT_OUT_WAIT``)
==========  ======  ===================================  =====  =====  ==============
Default     10      10 (9.44 line periods)               0      0      0
Default     16      16 (15.45 line periods)              0      0      0
Swapped     16      16 (15.45 line periods)              0      0      0
Swapped     10      10 (9.44 line periods)               0      0      0
==========  ======  ===================================  =====  =====  ==============

Each measured frame ends early at the next start of frame, and its weight sums
balance with no late or early weight. The emitted weight is the same in both
orders, and the retired and discarded shares follow the delay.

==========  =====  ================  ================  ===============
Run         Delay  Emitted           Retired           Discarded
==========  =====  ================  ================  ===============
Default     10     13,955,269,277    12,736,052,304    1,219,216,973
Default     16     13,956,557,275    11,857,917,085    2,098,640,190
Swapped     16     13,955,269,277    11,857,917,085    2,097,352,192
Swapped     10     13,956,557,275    12,736,052,304    1,220,504,971
==========  =====  ================  ================  ===============

``vin_tready`` was low 9 cycles in all at the first measured frame's early
start of frame and 19 cycles (longest run 17) at each of the next two, within
the bound of 4,096. The default order simulated 17,124,041 cycles in 2,547 s of
processor time and 3,518 s of wall clock, the swapped one 17,120,025 cycles in
2,473 s and 3,356 s, each in about 2.8 GB. These runs used the RTL of commit
46f59f3. Both orders were run again in a clean clone of commit 5e0b0bf, which
holds the final configuration check, and passed with the same delays, counts,
weight sums and cycle counts, in 3,031 s of processor time and 3,241 s of wall
clock (default order) and 2,485 s and 2,756 s (swapped), at most 3.2 GB.

``make inline-stream-full`` was first run to its end on commit 51fefcf, on
seed 1, and failed on one check of the test. Every frame's delay equals the
programmed one, and the late, early and output-wait counts stay at zero.

=====  ======  ===============================  =====  =====  ============  =====================
Frame  Delay   Output start, input lines        Late   Early  Output waits  ``vin_tready`` low,
               received at the ports                                        in all and longest
=====  ======  ===============================  =====  =====  ============  =====================
0      10      10 (9.23 line periods)           0      0      0             9 and 7 cycles
1      16      16 (15.23 line periods)          0      0      0             9 and 7 cycles
2      10      10 (9.23 line periods)           0      0      0             9 and 7 cycles
3      16      16 (15.23 line periods)          0      0      0             19 and 17 cycles
=====  ======  ===============================  =====  =====  ============  =====================

The counts of frames 2 and 3 cover their 64 lines, and those of frame 3 also
the early end of frame 2. Frame 2's weight sums balance: 9,317,104,543 emitted,
8,037,239,876 retired and 1,279,864,667 discarded, with no late or early
weight. The warp of frame 0 was complete when the test first polled for it, at
cycle 20,002,685 at the end of frame 1's blanking. Output frame 1, all 2,160
rows, matches the bit-accurate model in every pixel, with 100 % of subpixels
within 2 codes of float64 (``dv/tb/compare_stream.py`` on the run's output,
1,368 s of processor time and 930 s of wall clock on two processes, 6.5 GB).
The comparison was added to the make target during the run and was run on its
output with the same command.

The run failed because the test required ``CNT_DEADLINE`` to stay at 0, and it
read 1. The slot of frame 2 solves frame 1, and frame 3's start of frame aborts
that solve 64 lines later (doc/interface.rst, Inline build), so 1 is the
correct count. The test now takes the count from the generator. The run
simulated 21,140,795 cycles in 4,147 s of processor time and 5,540 s of wall
clock, mostly at a load of 10 to 20.

The second run, on commit be9686b with the comparison script of commit dfe1681,
passed. Its figures equal those of the first run in every row of the table and
in frame 2's sums, it reads the expected ``CNT_DEADLINE`` of 1, and its output
frame 1 is the same file and again matches the model in every pixel
(about 12 minutes of wall clock for the comparison). The whole make target, generator,
simulation and comparison, took 5,524 s of processor time and 5,110 s of wall
clock.

Both runs used the RTL of commit 46f59f3, before the last-row and line buffer
rules of the configuration check. The test was run a third time, in a clean
clone of commit 5a156ce, which holds the final configuration check and the
test of commit dfe1681, and passed. Every row of the table, frame 2's sums,
the ``CNT_DEADLINE`` of 1 and the 21,140,795 cycles equal those of the first
two runs, and output frame 1 again matches the bit-accurate model in every
pixel with 100 % of subpixels within 2 codes of float64. The make target took
5,661 s of processor time and 5,783 s of wall clock, at most 6.4 GB.


``make inline-inline_errors`` passes. The frames with a long and a short line
and the frame after the late start of frame are complete and match the model
of the frame stream that the input forms. The frame that lost its end of line
delivers 336 rows, the bound of ``truncated_rows``, discards 262,663,984 of its
4,365,156,458 emitted weight and balances its sums. The output waits 7,693
cycles in that frame, which the test allows because the frame ends early.
``CNT_TRUNCATED`` counts a frame once its slot has finished, which can be after
its output has closed, so the test reads it again once the block is idle and
finds all four. ``make inline-deadline`` passes: the third and fourth frames
render with the warp of the first (the fourth because the solve of the second
was aborted), and the solve after the aborted one writes its slot bit for bit
as the model. ``make inline-trunc_resize`` passes: the frame ended early
delivers 158 rows, the bound of ``truncated_rows``, and both 256x144 frames and
the warp of the first of them match the model. ``make inline-shadow`` passes:
frame 0 matches the model of the set it started with, frame 1 that of the set
committed during frame 0, and frame 2, after the withdrawn commit, that of
frame 1. ``make inline-scene_cut`` passes: the warps of the cut frame, solved
without the temporal term, and of the frame after it, solved with the term,
match the model bit for bit, every output frame matches the model, and
``CNT_SCENE_CUT`` counts the one cut.

``make inline-deadline_sof`` passes. At the start of frame 3 the solve of
frame 1 had 30 transactions open on the port. The port took the start of frame
and one more pixel and then held the input for 45,906 cycles (8.8 line
periods), which a source must be able to wait. ``irq`` rose 12 cycles after the
last response of the aborted solve, and the input took pixels again 6 cycles
later. Frame 3 matches the model of the warp of frame 0, and the warp of frame
2 matches the model in memory. Frame 2, rendered while the memory was busy,
made its output wait 50,035 cycles (``CNT_OUT_WAIT``), which this test allows,
and matches the model in every pixel. That run checked the hold that the
specification then required. The test now allows at most 16 cycles at that
start of frame, which the hold of 45,906 cycles would fail.

``make inline-reg_reset``, ``inline-core_reset``, ``inline-panel_reset`` and
``inline-por`` pass. In ``inline-por`` the reset comes with an AXI write address
valid and a pixel offered, the read and the pixel in the first cycle after it
are served, and the frames before and after the reset match the model.

``make inline-nomatch`` passes. ``CNT_MATCHES`` read 38 when the flat frame
was let in and 0 when the frame after it was, as the model counts, and 49 at
the end. The warp of the flat frame matches the model in every word and lies
exactly on the regular grid, every output frame matches the model, and
``CNT_SCENE_CUT`` counts the two cuts, into and out of the flat frame.

``make inline-baseline2`` passes. The frame rendered with the solved warp at
twice the baseline matches the model in every pixel, with 99.965 % of
subpixels within 2 codes of float64, and the weight sums balance. Both warps
match the model in memory. ``make inline-short_band`` passes. Both warps on
the 32x4 grid match the model in memory, and every output frame matches the
model, the last with 99.950 % of subpixels within 2 codes of float64. Each of
the three tests simulates 3.18 M core cycles.

Each test was run once on seed 1.

Recovery results
~~~~~~~~~~~~~~~~

The ``recovery_`` tests, the ``vin_tready`` monitor and the changed check of
``deadline_sof`` were written from the specification while the design still
padded an ended frame and held the input until an aborted solve had drained.
Against that design the monitor failed the bound in ``early_sof``,
``recovery_midline``, ``recovery_cut`` and ``recovery_double``, with holds of
525,731 to 1,598,098 cycles, and ``recovery_cut`` counted the padded ended
frame as a scene cut.

With the frame abort, the written flag per window row and the slot start
beside a draining solve, the tests gave the results below, each on seed 1 with
the design started from a random state.

=========================  ============================================  =========
Test                       Result                                        Outcome
=========================  ============================================  =========
``recovery_midline``       ``vin_tready`` low 17 cycles in all after     Passed
                           the early start of frame (bound 4,096), the
                           next output frame started with 10 lines
                           received at a delay of 10, every frame
                           against the model
``recovery_midframe``      17 cycles after the early start of frame,     Passed
                           every frame against the model, weight sums
                           balanced, 3,652,718 cycles
``recovery_cut``           17 cycles after the early start of frame,     Passed
                           ``CNT_SCENE_CUT`` as the model gives it, the
                           next output frame started with 12 lines
                           received at a delay of 12, 2,592,218 cycles
``recovery_late_solve``    ``vin_tready`` low 9 cycles at the start of   Passed
                           frame behind the late solve (bound 256), the
                           next solve's warp equal to the model in all
                           2,304 words, 4,245,521 cycles
``recovery_double``        32 cycles in all over the two early starts    Passed
                           of frame, the truncated frame of 102 rows
                           against the model with its sums balanced,
                           2,436,131 cycles
=========================  ============================================  =========

The figures above are from the first runs after the change. All five
``recovery_`` tests passed again on the tree of commit 4f9cb6d (Last run of
the long tests). ``early_sof`` and ``unit-frame_sched_inline`` (seeds 1 to 8)
pass as well. Of the other long tests whose frames end early or meet a late
solve, ``deadline_sof`` and ``inline_errors`` pass on that tree, and
``trunc_resize`` passes after the change of its pacing, as described there.

Start of frame after a resized frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``inline-trunc_resize`` held the start of its frame 3, a normal 256x144 frame
after the first 256x144 frame, for 170,851 cycles. ``cut_resize`` reproduces
the case with the fewest frames, and a scratch run of it with the earlier panel
output and the scheduler's state displayed at every change gave the cause. The
analysis of frame 1 had ended 57,600 cycles before frame 2's start of frame
arrived, and no solve ran, but the render stage was busy, because a slot ends
only once the last row of its output frame has left. The panel output had
granted 264 rows when frame 1's last line arrived. With ``PANEL_STEP[31:16]`` of
2.0 the 144 lines reach row 288 of the 360-row panel, and the pacing went on
granting two rows a line period up to step 191, 47 line periods
after the last line (306 k cycles in the run), against 20 blank lines. The input was held 170,848
cycles until the eighth pixel of frame 2 was taken (170,851 up to the end of
its line 0), the figure of ``inline-trunc_resize``. The panel output now allows
every row at step 155, when the rows down to the last source row's nominal row
are allowed, and the 72 rows below the image leave as fast as the sink takes
them.

The first run of ``cut_resize`` found a second hold. Its first frame, ended at
line 2, ended inside the window's clear after reset, which took the discard
only while running, so that frame never ended and the next render stayed
pending. The source-line buffer filled at line 32 of frame 1 and the input was
held for good. The window now keeps a discard that comes during that clear. The
same run showed the line buffer's output handshake check firing in the cycle
after a stop, when the warp interpolation was not ready at the stop, and the
check now exempts that cycle as well.

With both changes ``make inline-cut_resize`` passes on seed 1 in 1,093,715
cycles and 349 s of processor time with the model renders cached: frame 1's
output frame matches the model (360 rows, no output wait, weight sums
balanced), the early start of frame 1 holds the input 15 cycles up to its
eighth pixel and 18 in all, and the start of frame 2 is held 5 cycles up to its
eighth pixel (8 up to the end of its line 0). The test takes about six minutes
of processor time, and its model renders about two more in a fresh build
folder, so it runs with the long tests.

The new check of the hold at every start of frame passed, on seed 1 and on the
tree of the change, in ``make inline-early_end`` (494 s of processor time,
normal start of frame 5 cycles, early one 15), ``inline-delay_min`` (726 s,
5 and 5), ``inline-recovery_midline`` (1,107 s, 5 and 5, early one 15 and 17
in all), ``inline-config_error`` (107 s, refused frames sent without blanking,
logged at 5 cycles each and not checked) and ``inline-trunc_resize`` (above).
The times include the model renders of an empty build folder. The other inline
tests have not been run with it. On the same tree ``make unit-panel_out``,
``unit-window``, ``unit-render_stage_inline`` (911 s of processor time, every
case against the model with no late, early or waiting row), the four proofs of
``amv_window`` in ``make formal`` (186 s) and ``make lint`` pass.

Illegal AXI requests
~~~~~~~~~~~~~~~~~~~~

No register setting makes a unit issue an illegal AXI request, so the test
``illegal_axi`` of each testbench makes one. It waits for a new request of the
chosen client, forces the core's net that carries that client's address into
the arbiter until the arbiter takes the request, and then releases it. The
client keeps its own length, so the local answer gives it exactly the beats it
asked for. A request over 16 beats is therefore left to the unit tests
``axi_rd_arb`` and ``axi_wr_arb``.

Both testbenches take the injection from one include,
``dv/tb/amv_illegal_axi.svh``: the injection record of each direction, the
address function, the monitor of the client ports and of the AXI port, the
force blocks, the wait for the local answer and the check of ``ERROR_INFO``.
Each testbench keeps its own test task, which chooses the clients and requests.

Both tests check the following for every forced request:

* the bound checkers and the DRAM model see only legal bursts at the AXI port,
  and no request with the forced address and length reaches it;
* a read client gets ``len`` + 1 SLVERR beats with one ``rlast``, and a write
  client one SLVERR response;
* ``irq`` rises with only ``AXI_ILLEGAL`` enabled and falls when the bit is
  cleared, and ``AXI_ERROR`` stays clear;
* ``ERROR_INFO`` holds the client, the direction and exactly the failed checks
  in bits 23:16, and zero in the fields of AXI and configuration errors.

===========================  =======================================================
Test                         Stimulus and checks beyond the above
===========================  =======================================================
``make top-illegal_axi``     Read 41 of the frame reader (client 6) in frame 0 is
                             moved 16 bytes, so it fails the alignment check alone.
                             The frame is truncated (``TRUNCATED``,
                             ``CNT_TRUNCATED``), and frame 1 takes its bin set again
                             with bins equal to the model and no solve. In the solve
                             of frame 1, record write 3 of engine 0 (client 1) is
                             moved so that its 16 beats cross a 4 KB page. The solve
                             fails (``SOLVE_FAIL``, ``CNT_SOLVE_FAIL``, no
                             ``WARP_VALID``), frame 2's bins match the model, and a
                             flush solves frame 2, with no complete warp before it,
                             bit for bit as the model.
``make inline-illegal_axi``  Five frames. The solve of frame 0 completes. In the
                             solve of frame 1 the first bin read of the feeder
                             (client 4) after the start of frame 2 is moved across
                             a 4 KB page, and in the solve of frame 2 record write 3
                             of engine 1 (client 2) is moved to 16 bytes past a
                             beat and across a page. Both solves fail
                             (``CNT_SOLVE_FAIL`` is 2), frames 2 to 4 render with
                             the warp of frame 0, every output frame matches the
                             model, and the warp of frame 0 and that of the solve of
                             frame 3 toward it match the model in memory.
===========================  =======================================================

``make top-illegal_axi`` passes on seed 1 in 2,882,406 cycles, also with the
shared include. The forced read (16 beats at
0x01_0000_4D80, taken at 0x01_0000_4D90) was answered with 16 SLVERR beats and
reported as 0x0026_0000 in ``ERROR_INFO``, and the forced write (16 beats at
0x00_4030_0400, taken at 0x00_4030_0E20) with one SLVERR response, reported as
0x0091_0000. The bins of frames 1 and 2 and every word of the warp of frame 2
matched the model.

``make inline-illegal_axi`` passes on seed 1 in 5,306,313 cycles, also with
the shared include. The forced
read (16 beats at 0x00_401E_6000, taken at 0x00_401E_6E20) was answered with 16
SLVERR beats, one of them with RLAST, and reported as 0x0084_0000. The forced
write (16 beats at 0x00_414B_8400, taken at 0x00_414B_8E30) was answered with one
SLVERR response and reported as 0x00B2_0000. Every output frame and both
checked warps matched the model.

Configuration limits
~~~~~~~~~~~~~~~~~~~~

The limit of the test lattice (A = 1, B = 3, N = 9, so s = 6) is 417 by the
model and by the table of doc/interface.rst. The runs below used seed 1 on
commit e6bff14, one or two at a time on a shared machine, with the model
renders already in the cache unless the table says otherwise. The processor
time is the runner's, generator included.

============================  ================================================  ==============
Target                        Result                                            Processor time
============================  ================================================  ==============
``make model-test``           400 tests pass, ``test_config.py`` and the        49 s for all
                              margin test of ``test_inline.py`` in about 2 s
``make inline-config_error``  Passes with codes 5, 5, 5, 4, 8 and 5, as the     42 s (41 s
                              model gives them                                  before)
``make top-config_error``     Passes, margin 24 refused with code 5, 0xFFFF     23 s
                              with a margin of 23 rows accepted
``make inline-limits``        Passes. Frame 1 at 417 and 23 rows matches the    487 s, about
                              model in every pixel (100 % within 2 codes of     250 s more
                              float64), frame 3 with the warp of frame 1 too    with both
                              (99.97 %), the weight sums balance and no weight  renders made
                              is late or early. Codes 5 and 8 in the refused    anew
                              frames. ``CNT_OUT_WAIT`` rises by 651,208 in
                              each frame, because the always-ready sink is
                              granted rows that the margin of 23 rows holds
                              back.
``make top-e2e_margin``       Passes. Code 5 in slots 0 and 3, and the warp     153 s, 198 s
                              and the frame rendered in slot 3 match the        with the
                              model (99.962 % within 2 codes of float64),       render made
                              with balanced weight sums                         anew
``make top-e2e_frames``       Passes, its frame 0 render read from the cache    305 s
                              that ``top-e2e_margin`` left
============================  ================================================  ==============

With the last-row and line buffer rules, ``make model-test`` and
``make unit-config_check`` were run again on commit e2827d4:

=============================  ===============================================  ==============
Target                         Result                                           Processor time
=============================  ===============================================  ==============
``make model-test``            407 tests pass, the inline sweep of              52 s for all
                               ``test_inline.py`` in 1.6 s and the other
                               margin tests in under 0.1 s each
``make unit-config_check``     Passes, 15,042 checks without a mismatch         0.4 s
=============================  ===============================================  ==============

The top-level tests were not run again. Their sets pass the new rules in
``test_generator_sets.py``.

Frame end and limit results
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The small inline tests, ``make top-config_error``, ``make model-test`` and the
two inline tests whose sets the new rules touch were run with seed 1 on the tree before the repairs of the render stage's frame
end, the window's sum assertion and the configuration check, one or two at a
time. The wall times include the generator.

========================================  ==================================================  ==========
Target                                    Result                                              Wall time
========================================  ==================================================  ==========
``make inline-early_end_all_rows``        Fails. Output frame 0 matches the model. Output     12 s
                                          frame 1 has its 24 rows, and all 1,024 pixels are
                                          0x1555_5555, the zero code
``make inline-early_end_all_rows_twice``  Fails. Output frame 1 at the zero code as above,    30 s
                                          and no output frame 2 starts within 400,000 cycles
                                          of frame 1's early end, although the input takes
                                          frame 2
``make inline-early_end_few_rows``        Passes. 2 and 6 rows and then 24 rows match the     58 s
                                          model, and the retired weights are those of the
                                          rows (1,072,976, 3,216,395 and 12,906,795)
``make inline-late_below_panel``          Fails. ``a_sums_balance`` fires at the frame end    54 s
                                          with 53,780,750 of weight taken. The registers
                                          balance (53,805,793 emitted, 51,637,979 retired
                                          and 2,167,814 late in 4,961 contributions), no
                                          subpixel lies outside its range, and 10 carry the
                                          zero code
``make inline-delay_margin_limit``        Fails. The set of 10 lines and 23 rows is accepted  34 s
                                          (code 0) and rendered
``make inline-panel_step_limit``          Fails. The step of 10 is accepted (code 0) and      18 s
                                          rendered
``make top-config_error``                 Fails on both steps above the limit, which start    13 s
                                          their slots. Every other case passes
``make model-test``                       Passes, 411 tests, the full-rate sweep of           70 s
                                          ``test_inline.py`` in about 14 s
``make inline-limits``                    Passes at 16 lines and 22 rows, its frames 1 and 3  367 s
                                          against the model with no output wait, codes 5
                                          and 8 in the refused frames
``make inline-config_error``              Passes, its codes unchanged                         36 s
========================================  ==================================================  ==========

The accepted frames of the last two inline tests were also run on their own,
from the same expected files with the refused sets left out. At 10 lines and
16 rows the output matches the model in every pixel, ``CNT_OUT_WAIT``,
``CNT_LATE`` and ``CNT_EARLY`` stay at zero, and the output start of frame
comes 0.03 line periods after line 10 (10 lines received). Without the wait
for the window's clear after reset, the same frame started its output 7.5 line
periods late with 4,606 cycles of output wait. At 0x6B1F across the output
matches the model in every pixel, with 99.792 % of subpixels within 2 codes of
float64. The late-drop set was also sent with its eight views spread evenly
over the baseline instead, at one pixel a cycle and at a pixel every five
cycles. Both dropped weight as late (2,609,015 and 1,180,839), and neither
fired the assertion, so the test keeps the view positions of the clip tests.

With the render stage's frame end, the window's frame close and the new
configuration rules merged (commit e1e1531), every test of the table above
passes on seed 1: ``inline-early_end_all_rows``,
``inline-early_end_all_rows_twice``, ``inline-late_below_panel``,
``inline-delay_margin_limit``, ``inline-panel_step_limit``,
``inline-early_end_few_rows``, ``inline-config_error``, ``top-config_error``
and ``make model-test``, in 5 s to 82 s of wall clock each. ``make test`` then
passed 79 of 79 on commit 4cc9cc1, with the reset and clock crossing changes
merged as well, in 625 s of wall clock and 50 processor-minutes at four tests
at a time.

With the token, throttle and panel step rules in the check, these ran on the
tree of commit d8e96c4, seed 1, one or two at a time. Times that were not
recorded are left out:

================================  ============================================  ==============
Target                            Result                                        Processor time
================================  ============================================  ==============
``make unit-config_check``        Passes, 17,210 checks without a mismatch,     under 1 s
                                  code 9 expected in 278 memory-to-memory and
                                  140 inline sets. On the check before the
                                  rules the same testbench finds 853
                                  mismatches
``make unit-frame_sched``         Passes                                        \-
``make unit-frame_sched_inline``  Passes, 7 refused limit sets                  \-
``make inline-config_error``      Passes with codes 5, 5, 5, 5, 9, 4, 8 and 5   \-
``make top-config_error``         Passes, code 9 for the step 0x6B20 across     \-
================================  ============================================  ==============

Long tests
----------

``make test`` runs in CI and must fit its share of the CI time. A top-level
test that streams clip frames simulates about 1.1 M core cycles a frame,
because the input is paced at the frame period that the analysis needs, and
its generator spends about two minutes of processor time in the render model
for each new clip frame. Such a test takes 7 to 30 minutes of processor time.
``make test`` keeps these of them:

* ``inline-delay_min`` and ``inline-early_end``, which render output frames of
  the inline build against the model and measure the output delay at the
  ports, after a complete frame and after an early end. They share their two
  model renders.
* ``inline-recovery_midline``, which checks the input after an early start of
  frame in mid-line and the frame after it against the model.
* ``top-e2e_frames``, which renders two frames of the memory-to-memory build
  against the model and float64 EWA, with their bins and warps.
* ``top-e2e_bins`` and ``top-e2e_nomatch``, which take side-by-side,
  top/bottom and flat frames through the analysis and solve of the
  memory-to-memory build.
* the unit test ``render_stage``.

``inline-config_error``, ``top-e2e_axi_error`` and ``top-por_traffic`` stay
in ``make test`` too, because they take five minutes of processor time or
less and render nothing. Every frame that the first sends is refused, in the
second, error responses fail a solve and truncate a frame, and the third runs
the analysis of one frame after a power-on reset.

``top-e2e_margin`` stays in ``make test`` as well. It simulates one frame's
analysis, solve and render, and its model render is the one that
``top-e2e_frames`` makes of its first frame, because the render cache leaves
out ``OUT_DELAY``, which the render never reads. ``inline-limits`` renders
two frames of the inline build at the anti-aliasing limit and is a long test.

Every other test that simulates clip frames is listed in ``dv/tests_long.txt``
with what it checks beyond ``make test``, and runs with ``make test-long``,
outside CI. The long tests must pass before every release. ``make test-long``
uses the same runner and list of known failures as ``make test``, and
``TEST_JOBS`` sets how many tests run at once (the number of cores by
default). Each long test still runs alone with its own target, for example
``make inline-frames``.

No test was changed to save time, and no check was taken out. In the tests
kept in ``make test`` the frame counts are the fewest that their checks need
(a frame's warp is solved in the next frame's slot and rendered two frames
later). The line period of the inline tests is set by
the analysis of a 256x144 image, and the panel size does not set the length of
a run, because the render is paced by the input lines.

Test times
~~~~~~~~~~

The runner prints the wall time and the processor time of each test and of the
whole run. The processor time is the user and system time of every process of
the test: make, the generator with its render workers, and the simulator. The
figures below are those of the test part of the ``make ci`` run on commit
4f9cb6d given under Continuous integration, where the tests shared 8 cores
with the other parts. The checker counterparts bound since then make the
top-level tests slower (same section).

======================================  ===============  ===============
Tests                                   Processor time   Wall time
======================================  ===============  ===============
``make test`` without the ten below     688 s            714 s, summed
(58 tests: short top-level tests,                        over the tests
unit tests and the model tests)
``inline-recovery_midline``             1,254 s          1,054 s
``top-e2e_frames``                      986 s            858 s
``inline-delay_min``                    791 s            827 s
``unit-render_stage``                   704 s            691 s
``inline-early_end``                    385 s            391 s
``top-e2e_nomatch``                     307 s            308 s
``top-e2e_axi_error``                   260 s            250 s
``top-e2e_bins``                        155 s            157 s
``inline-config_error``                 123 s            122 s
``top-por_traffic``                     81 s             83 s
``make test``, 68 tests                 5,737 s          1,389 s
                                        (96 minutes)
======================================  ===============  ===============

The tests that share a model render wait for the first of them to make it, so
the render falls to whichever test starts first (``top-e2e_frames`` before
``top-e2e_axi_error``, ``inline-delay_min`` before ``inline-early_end``). The
runner starts the tests in the order of their recorded processor times, longest
first (Continuous integration), so that the short ones fill the gaps. In that
run the longest test, ``inline-recovery_midline``, set the end of the part.

Top-level tests without the bank checker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window bank checker left the top-level file lists with commit 42a947a
(Checker counterparts). The table gives one run of each make target on the
tree of commit e89f678, before that change, and on the tree of commit 396dd9d,
after it. The processor time is that of every process of the target, the
generator included, and the inline model render came from the cache in both
runs. The machine was shared with other jobs at a load average of 20 to 40 on
8 cores for most of the runs, and up to five of these runs went at once under
``nice``, so the wall times are far from those of an idle machine. The
simulator runs on several threads, and its processor time also rises with the
load: ``top-por_traffic`` before the change took 169 s of processor time and
98 s of wall clock at a load average of 3 to 7, and 223 s and 807 s at a load
average of 28. The load given in the table is that at the start of the run.

=============================  ========================  ========================
Make target                    Before, commit e89f678    After, commit 396dd9d
=============================  ========================  ========================
``top-e2e_frames``             1,033 s processor,        658 s processor,
                               4,446 s wall              3,374 s wall
``inline-recovery_midline``    743 s processor,          737 s processor,
                               3,696 s wall              3,662 s wall
``top-por_traffic``            223 s processor, 807 s    159 s processor, 430 s
                               wall (load 28); 168 s,    wall (load 25); 85 s,
                               382 s wall (load 24)      248 s wall (load 23)
``unit-render_stage``          not run                   734 s processor,
                                                         3,508 s wall
=============================  ========================  ========================

Every run passed. ``top-e2e_frames`` took about a third less processor time
without the bank checker, and its simulation reached the end of its first
slot (922,288 cycles) after 175 s to 190 s of the simulator's processor time
before the change and 76 s to 85 s after it, read once a minute.
``inline-recovery_midline`` took the same processor time in both runs.
``unit-render_stage`` binds the bank checker since the change and was run only
after it. Its 734 s include the generator's bit-accurate model of the four
cases. In the two ``make ci`` runs on the idle machine (Continuous
integration, Measured times) every test of ``make test`` kept within a third
of the 30 minutes: ``inline-delay_min`` took 467 s of wall clock,
``unit-render_stage`` 409 s, ``top-e2e_frames`` 345 s and
``inline-recovery_midline`` 290 s in the first run, so none of them was
split.

Last run of the long tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

The last run of the long tests was made on the tree of commit 4cc9cc1, with
the render stage's frame end, the new configuration rules and the reset and
clock crossing changes, with ``make test-long TEST_JOBS=4``, four tests at a
time, with seed 1, the default of ``SEED``. Every design module of each
testbench started from a random state drawn from the seed, and every checker
of the top-level file lists was bound. The machine also ran synthesis, layout
and the inline target at the same time. The run took 3,936 s of wall time and
16,893 s (282 minutes) of processor time, and all 34 tests passed. The tree
after commit 4cc9cc1 changes the clock-crossing FIFO's read pointer reset and
adds assertions to its checker. On the tree of commit 166d704, which holds
both, ``inline-por``, ``inline-sink_random``, ``inline-core_reset_video`` and
``unit-render_stage_inline`` passed again, and ``inline-frames``,
``inline-panel_reset_video`` and the FIFO and panel output unit tests passed
on the same RTL before the merge.

The times in the table below are those of the run before, on the tree of
commit 5a14b6e with ``make test-long TEST_JOBS=5`` (2,931 s of wall time and
259 processor-minutes, all 34 tests passed).

==============================  ==============================================  ========================
Test                            Checks beyond make test                         Last run
==============================  ==============================================  ========================
``inline-frames``               Four frames at a delay of 12 lines into an      Passed, 503 s processor,
                                always-ready sink, the last two rendered with   539 s wall
                                the solved warps of the first two
``inline-sink_random``          A sink with random tready and a panel clock of  Passed, 680 s processor,
                                400 MHz                                         653 s wall
``inline-delay_max``            The output delay at 16 lines at the ports       Passed, 228 s processor,
                                                                                270 s wall
``inline-input_gaps``           Random gaps in the input stream                 Passed, 445 s processor,
                                                                                364 s wall
``inline-full_rate``            Input at one pixel a cycle with no blanking,    Passed, 322 s processor,
                                held by the window throttle without an early    331 s wall
                                splat
``inline-early_sof``            An early start of frame in mid-row, its weight  Passed, 192 s processor,
                                sums and the next frame without an output wait  178 s wall
``inline-core_reset_video``     A core reset in mid-frame with video flowing    Passed, 438 s processor,
                                and the frame after it                          345 s wall
``inline-panel_reset_video``    A panel reset in mid-frame with video flowing   Passed, 245 s processor,
                                and the frame after it                          233 s wall
``inline-inline_errors``        Long, short and unterminated lines and an       Passed, 762 s processor,
                                extra line, each frame against the model of     662 s wall
                                the stream that the input forms
``inline-deadline``             A solve aborted by WDOG_BUDGET and the render   Passed, 627 s processor,
                                with the last good warp                         564 s wall
``inline-scene_cut``            A scene cut, the warps with and without the     Passed, 641 s processor,
                                temporal term in memory                         583 s wall
``inline-shadow``               Shadow writes and commits in mid-frame, each    Passed, 468 s processor,
                                frame against the model of its own set          409 s wall
``inline-trunc_resize``         An early start of frame with a view size        Passed, 433 s processor,
                                committed during it, then frames at the new     387 s wall
                                size
``inline-por``                  A power-on reset in mid-frame with an AXI       Passed, 333 s processor,
                                transaction open and an input pixel offered     318 s wall
``inline-deadline_sof``         A solve still running at the next start of      Passed, 700 s processor,
                                frame, the input held until it has drained      606 s wall
``inline-illegal_axi``          An illegal bin read and record write forced in  Passed, 644 s processor,
                                the inline build, five frames against the       616 s wall
                                model
``inline-short_band``           A 32x4 grid, whose band is shorter than the     Passed, 508 s processor,
                                scalar product, in the inline build             428 s wall
``inline-nomatch``              A frame without correspondences and             Passed, 601 s processor,
                                CNT_MATCHES at every start of frame in the      504 s wall
                                inline build
``inline-baseline2``            Nine views from -0.5 to 1.5 at twice the        Passed, 703 s processor,
                                baseline in the inline build, warps in memory   560 s wall
                                and a frame rendered with a solved warp
``top-e2e_warp``                Warp slots of two solves against the model and  Passed, 151 s processor,
                                float64                                         124 s wall
``top-e2e_baseline2``           A frame rendered at twice the baseline in the   Passed, 204 s processor,
                                memory-to-memory build                          187 s wall
``top-e2e_short_band``          A 32x4 grid, whose band is shorter than the     Passed, 194 s processor,
                                scalar product, in the memory-to-memory build   178 s wall
``top-e2e_deadline``            A solve aborted by WDOG_BUDGET and the frame    Passed, 344 s processor,
                                rendered with the last good warp                323 s wall
``top-e2e_scene_cut``           A scene cut between two sources and no cut      Passed, 329 s processor,
                                across a change of view size                    309 s wall
``top-e2e_trunc_resize``        A truncated frame followed by a view size       Passed, 403 s processor,
                                change, rendered against the model              372 s wall
``top-e2e_shadow``              Shadow sets committed during frames, bins and   Passed, 223 s processor,
                                warps against the model of the set in use       196 s wall
``top-illegal_axi``             An unaligned frame read and a page-crossing     Passed, 259 s processor,
                                record write forced in the memory-to-memory     235 s wall
                                build
``unit-render_stage_inline``    The inline render stage alone through the       Passed, 821 s processor,
                                panel output at delays of 10 and 16 lines, an   785 s wall
                                early end with every L1 holding entries, and a
                                reset in mid-frame
``inline-recovery_midframe``    An early start of frame in mid-frame followed   Passed, 667 s processor,
                                by full frames, the vin_tready bound and the    588 s wall
                                frames after it against the model
``inline-recovery_double``      Two early starts of frame a few pixels apart,   Passed, 532 s processor,
                                one window clear at most, the vin_tready bound  446 s wall
                                and the frame after them against the model
``inline-recovery_cut``         An early start of frame at a cut between two    Passed, 510 s processor,
                                sources, the cut reported for the next          444 s wall
                                complete frame
``inline-recovery_late_solve``  A solve still running at a start of frame with  Passed, 749 s processor,
                                slow memory, the 16-cycle bound, the next       680 s wall
                                solve's warp against the model and the solver-
                                memory checker
``inline-cut_resize``           An early end inside the window's clear after    Passed, 305 s processor,
                                reset and a resized frame without a solve       271 s wall
                                before it, the hold at the start of frame
                                after the resized frame
``inline-limits``               A frame at the test lattice's anti-aliasing     Passed, 368 s processor,
                                limit and a margin of 23 rows against the       316 s wall
                                model, refused frames one step above each, and
                                a frame with a solved warp after them
==============================  ==============================================  ========================

The run before it, on commit 46f59f3 (the anti-aliasing limit and the margin
of 23 rows, before the last-row and line buffer rules of the configuration
check), passed all 33 long tests of that tree in 3,858 s of wall time and
14,665 s of processor time with four tests at a time. The last run before
these, on commit 4f9cb6d, failed ``inline-trunc_resize`` on its stimulus, as
described below, and passed the other 31.

``inline-trunc_resize`` failed on the bound of 4,096 cycles with ``vin_tready``
low after an early start of frame. Input frame 2, the first 256x144 frame,
starts early at line 90 pixel 300 of frame 1. Its account shows 18 cycles low
at its start of frame, but 58,899 cycles in all with a longest run of 14,726,
and the bound was passed near cycle 2,127,200, between input lines 90 and 135.
Frame 3, also at 256x144 and started on time, had ``vin_tready`` low for 58,883
cycles after the end of its line 0 as well. Every output frame, its weight
sums, ``CNT_TRUNCATED`` and the warp of frame 2 matched the model, so the bound
was the only error.

The cause was the stimulus. The generator sent the 144-line frames at the
line period of the 180-line clip frames, so a frame took (144 + 24) x 5,200
= 873,600 cycles, faster than the 1,048,576 cycles of the analysis, and the
block held the input inside the frame as doc/interface.rst specifies for such
a stream. The early start of frame account counted that hold. Frames of
another height are now sent at the clip frame rate (Inline tests), and
``make inline-trunc_resize`` passed after that change in 2,135 s of processor
time and 2,238 s of wall clock, with ``vin_tready`` low 18 cycles in all after
the early start of frame. The start of the next frame (frame 3) was still
held 170,851 cycles. After the change of the panel output's row grants (Start
of frame after a resized frame), ``make inline-trunc_resize`` passes on seed 1
in 3,663,410 cycles and 939 s of processor time, with its four starts of frame
held 5, 5, 15 (the early one, 18 in all) and 5 cycles up to the eighth pixel,
and every output frame, its sums and the warp of frame 2 against the model.


Corner cases
------------

The requirements name six corner cases. The table gives the tests that reach
each one today. Each is also counted by a cover property in ``make coverage``
(*Cover points* under *Coverage*).

=============================================  ==========================================
Corner case                                    Covered by
=============================================  ==========================================
A grid whose band is shorter than the solver   ``ldlt_engine`` (band 3), ``back_sub``
pipeline                                       (band 3) and ``e2e_short_band`` (32x4
                                               grid, band 5), and ``inline-short_band``
                                               in the inline build
A frame with no correspondences at all         ``asm_core``, ``solve_stage`` and
                                               ``e2e_nomatch``, and ``inline-nomatch``
                                               in the inline build
A scene cut                                    ``scene_cut``, ``analysis_stage``,
                                               ``asm_core``, ``e2e_nomatch`` and
                                               ``e2e_scene_cut``, and ``inline-scene_cut``
                                               in the inline build
A missed solve deadline                        ``watchdog``, ``frame_sched``,
                                               ``frame_sched_inline`` and
                                               ``e2e_deadline``, and ``inline-deadline``
                                               (budget abort) and
                                               ``inline-deadline_sof`` (abort at the
                                               next start of frame) in the inline
                                               build
A truncated frame followed by a resolution     ``frame_sched``, ``warp_interp`` and
change                                         ``e2e_trunc_resize``, and
                                               ``inline-trunc_resize`` in the inline
                                               build
Views extrapolated to twice the baseline       ``warp_interp``, ``ewa_unit``,
                                               ``render_stage`` and ``e2e_baseline2``,
                                               and ``inline-baseline2`` in the inline
                                               build
=============================================  ==========================================

Random initial state
--------------------

Every simulation starts the design from a random state drawn from the test's
seed. In ``make test`` the simulator runs the design modules of each test in
two states and gives every register and memory word of them, and of every
instance below them, a random value at time zero. A variable with an
initializer keeps its value. The testbench, its bus-functional models and its
expected values keep the four-state start. The design modules are
``amv_m2m_top`` in ``tb_m2m``, ``amv_inline_top`` in ``tb_inline`` and, in a
unit test, the modules listed in its ``dut.txt``. Each of those names must be
a module of ``rtl/``, or the make target stops before the run. The bound
checkers sit inside the design modules, so they start from a random state too.
``dv/unit/bfm`` has no design module and keeps the four-state start.

``make coverage`` builds its models with ``--x-assign unique --x-initial
unique`` and runs them with ``+verilator+rand+reset+2`` and the seed, so
Verilator gives every variable without an initializer a random value, the
testbench's included.

An asynchronous reset that is low from time zero has no falling edge, so a
flop behind it would keep its random value until the first clock edge, where
silicon holds it in reset from power-up. The testbenches therefore start every
reset high and pull it low before the first clock edge: the unit testbenches
at time zero behind the design's processes (``#0``), the top-level testbenches
0.4 ns after time zero. A reset synchronizer inside the design may itself start
low, and then gives the flops behind it no falling edge either. The top-level
testbenches and the unit testbenches of every unit with a reset synchronizer
inside (``analysis_stage``, ``async_fifo``, ``axi_guard``, ``panel_out``,
``render_stage_inline`` and ``solve_stage``) therefore hold every assertion off
(``$assertoff``) until the first edge of each clock has passed, and that edge
resets those flops. With two clocks the hold ends 0.4 ns after the later of the
two first edges, before the second edge of either clock. Every one of these
testbenches takes the hold from the macro ``AMV_FIRST_EDGE_HOLD`` of
``dv/amv_first_edge_hold.svh``, and the top-level testbenches pass it their
reset steps. Except in ``tb_solve_stage``, the hold is the last process of the
unit testbench, so that the processes above it keep their random seeds. No
assertion checks the design at the first clock edge, while the testbenches' own
checks run there.

The random start found faults in the testbenches and none in the RTL:

=============================  ===============================================
Case                           Fault and fix
=============================  ===============================================
``unit-asm_core``,             The testbench declared the reset low, or left it
``unit-asm_feeder``,           unknown and set it low in the first time step,
``unit-asm_feed_cap``,         so the design saw no falling edge and ran to the
``unit-ldlt_engine``,          first clock edge from its random state. The
``unit-frame_sched``,          checkers reported a transfer offered in reset
``unit-frame_sched_inline``    there (``a_reset_quiet`` of the assembly core,
                               feeder and map store, the LDLT engine's
                               handshake check, ``a_pready_in_reset`` of the
                               registers). Every unit testbench with such a
                               reset now starts it high and pulls it low at
                               ``#0``.
``inline-reg_reset``,          ``tb_inline`` started with its resets released
``inline-core_reset``,         and asserted them only after the first clock
``inline-panel_reset``         edge, so the port guard answered an AXI transfer
                               from its random state (``a_reset_closed``). The
                               resets now fall 0.4 ns after time zero.
``top-reg_reset`` with every   Behind the core reset synchronizer, which may
unit checker bound,            start low, the solve stage offered transfers at
``unit-solve_stage``           the first clock edge (back substitution, LDLT
                               engine, assembly cores). The top-level
                               testbenches and ``tb_solve_stage`` hold the
                               assertions off up to that edge.
=============================  ===============================================

No register was read before its reset and no RAM word read before it was
written in a way that changed a result: every test run from the random start
that passed before passes with it in the runs below.

Random start runs
~~~~~~~~~~~~~~~~~

These runs used seed 1 with every unit checker bound in the top-level file
lists, on a machine loaded well past its core count.

===================================  ==============================================
Runs                                 Result
===================================  ==============================================
Every unit test of ``dv/unit``       Passed, after the testbench fixes above,
except the one below                 with the make target of each
``unit-render_stage_inline``         Stopped in its first case after 1,000,000
                                     cycles with no error. It passed later on
                                     the tree of commit 04a6ab9 (*Last run of
                                     the long tests*)
``top-reg_reset``, ``top-reg_rw``,   Passed
``top-core_reset``, ``top-por``,
``top-por_traffic``
``inline-reg_reset``,                Passed
``inline-core_reset``,
``inline-panel_reset``,
``inline-por``
``inline-frames``,                   Passed
``inline-early_sof``
``inline-early_end``,                Not run with every checker bound
``inline-full_rate``,
``inline-delay_max``
===================================  ==============================================

The design runs in two states, so an unknown value can no longer reach a
check. The checks for unknown values in the checkers (``$isunknown`` in the
valid-ready, binner and EWA unit checkers) and the testbench's comparisons
with ``!==`` see only zeros and ones. Only the netlist runs (see *Gate-level
simulation*) run the design in four states.

Gate-level simulation
---------------------

The synthesized netlist of the memory-to-memory build, which ``make synth``
writes to ``build/synth/amv_m2m_top/amv_m2m_top.v``, is simulated with the
standard-cell models of the ASAP7 platform of the OpenROAD flow scripts, read
where they lie under ``FLOW_HOME``, and with the macro models of
``dv/macros``. The cells' specify blocks are left out, so the netlist runs
with zero delay and no timing check, which static timing covers. Every flop,
macro word and cell output starts at X, with no random start. Set ``NETLIST``
to simulate another netlist of the same build.

==============================  ==============================================
Command                         Runs
==============================  ==============================================
``make gate-<test>``            One test of ``tb_m2m`` on the netlist, output
                                in ``build/gate/<test>``
``make gate-reset``             The reset from unknown state, output in
                                ``build/gate/reset``
``make gate-reset-probe``       The reset test on a copy of the netlist with
                                the flop behind ``GATE_PORT`` left unreset,
                                output in ``build/gate/reset_probe``
==============================  ==============================================

None of them runs in ``make ci``, because each needs a netlist from ``make
synth``.

Netlist runs of tb_m2m
~~~~~~~~~~~~~~~~~~~~~~

With ``AMV_NETLIST`` defined (file list ``dv/tb/tb_m2m_netlist.f``),
``tb_m2m`` reads the netlist in place of the RTL and keeps every check that it
makes at the ports: register values over APB, the AXI rules and write order of
the DRAM model, the reset behaviour of ``apb_pready`` and of new AXI requests,
and the bins, warp slots and output frames in the DRAM model against the files
that ``dv/tb/gen_e2e.py`` writes from the model. It leaves out:

* the unit checkers of ``dv/checkers/amv_checkers.f``, because the units are
  no longer modules of the netlist,
* the test ``illegal_axi``, which forces nets inside the core and stops with
  an error in a netlist run,
* timing, since the cells run with zero delay.

The run prints the cycle count every 10,000 cycles, or every N cycles with
``GATE_PLUSARGS=+progress=N``.

The test chosen for the netlist is ``e2e_short_band``, the shortest test that
takes a frame through analysis, solve and render and compares bins, warp and
output frame with the model. It simulates 1,193,840 cycles in the RTL
(``make top-e2e_short_band``).

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``tb_m2m_reset`` (file list ``dv/tb/tb_m2m_reset.f``) powers the netlist up
with the clock stopped and every state bit unknown, and drives the AXI
subordinate inputs idle (every valid and ready low). It then runs three steps:

#. Both resets are asserted together. 0.2 ns later, before any clock edge, the
   outputs are checked, so only the asynchronous action of the reset counts.
#. The clock runs for 8 edges in reset, and the outputs are checked at every
   falling edge.
#. Both resets are released together, and the outputs are checked at every
   falling edge for 400 cycles. After 200 cycles the test reads ``ID``,
   ``BUILD``, ``STATUS`` and the unmapped address 0x030, writes ``ID`` (refused),
   reads ``ID`` again and writes ones to ``IRQ_ENABLE``. Each access must end
   after exactly one wait state with the read data and ``apb_pslverr`` that
   *Aude-MVS interface specification* (Register map) gives, and its read data
   must be known.

=========================  ================  ================================
Output                     In reset          After reset
=========================  ================  ================================
``apb_pready``             Known, low        Known, one wait state
``apb_pslverr``            Known             Known, as the register map gives
``apb_prdata``             Not checked       Known at the end of every read
``irq``                    Known, low        Known, low
``axi_awvalid``            Known, low        Known, low
``axi_wvalid``             Known, low        Known, low
``axi_arvalid``            Known, low        Known, low
``axi_bready``             Known, low        Known
``axi_rready``             Known, low        Known
``axi_wlast``              Known             Known
Fixed AXI attributes       Known             Known
=========================  ================  ================================

The fixed attributes are ``axi_awcache``, ``axi_arcache``, ``axi_awprot`` and
``axi_arprot``. The block is unconfigured after the reset, so it must make no
AXI request and raise no interrupt. An output that is X or Z at a check fails
the test, and every failing check is reported with its time.

``make gate-reset-probe`` is a deliberate test bug. ``dv/tb/netlist_unreset.py``
follows ``GATE_PORT`` (``axi_arvalid`` unless set) back through buffers and
inverters to its flop and writes a copy of the netlist in which that flop is a
plain flop without asynchronous set and reset. The target passes only when
the reset test fails on that copy and reports ``GATE_PORT`` unknown.

``apb_pready`` and ``apb_pslverr`` leave the netlist through logic gates, so
the script stops on them. ``axi_arvalid``, ``axi_awvalid`` and ``irq`` each
come from a flop behind one inverter.

Gate-level results
~~~~~~~~~~~~~~~~~~

On the netlist of ``make synth`` on commit 332badb (5,158,475 cells, 867,375
registers, 12,863 macros), with the frame reader's error flag mended, on seed
1, one run at a time beside other work:

=================================  ============================================
Run                                Result
=================================  ============================================
``make gate-reset``                Passes, 408 cycles checked in and after
                                   reset, no error. 33 s
``make gate-reset-probe``          Fails the reset test on an unknown
                                   ``axi_arvalid``, as it must. 66 s
``make gate-core_reset``           Passes, 299 APB accesses in 2,633 cycles.
                                   115 s
``make gate-reg_reset``            Passes, 72 APB accesses in 308 cycles. 30 s
=================================  ============================================

On the netlist of ``make synth`` on commit 4cc9cc1 (5,172,335 cells, 867,373
registers, 12,863 macros), in which the core reset passes through the AXI port
guard, on seed 1, one run at a time beside other work:

=================================  ============================================
Run                                Result
=================================  ============================================
``make gate-reset``                Passes, 408 cycles checked in and after
                                   reset, no error. 83 s
``make gate-reset-probe``          Fails the reset test on an unknown
                                   ``axi_arvalid``, as it must. 108 s
``make gate-core_reset``           Passes. 253 s
``make gate-reg_reset``            Passes, 72 APB accesses in 308 cycles. 138 s
=================================  ============================================

The other gate-level runs of the next table were made on the netlist of commit
bc1bc26 and not repeated.

On the netlist of ``make synth`` on commit bc1bc26 (5,174,233 cells, 867,869
registers, 12,863 macros, with the fakeregfile_64x64 register files and the
staged RAMs), on seed 1 and a quiet machine, two or three runs at a time:

=================================  ============================================
Run                                Result
=================================  ============================================
``make gate-reset``                Passes, 408 cycles checked in and after
                                   reset, no error. 46 s
``make gate-reset-probe``          Fails the reset test on an unknown
                                   ``axi_arvalid``, as it must. 64 s
``make gate-reg_reset``            Passes, 72 APB accesses in 308 cycles. 43 s
``make gate-core_reset``           Passes, 275 APB accesses and the AXI reads
                                   in 2,877 cycles. 130 s
``make gate-<test>``               Passes for ``por`` (333 cycles), ``irq``
                                   (312), ``desc_queue`` (403), ``commit``
                                   (772), ``core_reset_desc`` (1,455),
                                   ``prog_window`` (2,320), ``config_error``
                                   (2,996) and ``scratch_lock`` (288). 35 s
                                   to 173 s each
``make gate-reg_rw``               Passes, 1,435 APB accesses in 5,760 cycles.
                                   284 s
=================================  ============================================

A netlist run takes about 7 GB, and three at once ran out of the machine's
24 GB, so ``por``, ``desc_queue`` and ``prog_window`` were run again. The
table after this one gives the runs on the netlists before the change.

The reset runs used the netlist of the last ``make synth`` run of this tree
(4,678,922 cells, 741,697 registers, 6,825 macros), on a quiet machine. The
other runs used the netlist of an earlier run (4,672,721 cells), made before
the port guard's ``axi_wlast`` was gated with its valid and the window and
assembly core timing changes, on a machine loaded well past its core count.
All runs used seed 1.

=================================  ============================================
Run                                Result
=================================  ============================================
``make gate-reset``                Passes. Every output of the table above is
                                   known at every check and at the level
                                   given, and the seven APB accesses return
                                   the values of the register map. On the
                                   earlier netlist it failed on ``axi_wlast``
                                   (see below)
``make gate-reset-probe``          Passes. The copy with
                                   ``u_core.u_axi_guard.u_ar_slice.main_valid``
                                   unreset gives ``axi_arvalid`` X before the
                                   first clock edge, in reset and after it, and
                                   the reset test fails. 489 s, 6.3 GB
``make gate-reg_reset``            Passes, 72 APB accesses in 308 cycles, as
                                   in the RTL. 197 s
``make gate-core_reset``           Passes, 275 APB accesses and 12 AXI reads
                                   of 192 beats in 2,877 cycles, as in the
                                   RTL. 526 s
``make gate-reg_rw``               Passes, 1,435 APB accesses in 5,760 cycles,
                                   as in the RTL. 989 s
``make gate-<test>``               Passes for ``por`` (333 cycles), ``irq``
                                   (312), ``desc_queue`` (403), ``commit``
                                   (772), ``core_reset_desc`` (1,455),
                                   ``prog_window`` (2,320), ``config_error``
                                   (2,996) and ``scratch_lock`` (288). 121 s
                                   to 401 s each
``make gate-e2e_short_band``       Not run to its end. It was stopped at cycle
                                   41,000, in the analysis of frame 0, with no
                                   error up to there, after 81 minutes of wall
                                   clock and 43 minutes of processor time. At
                                   7 to 12 cycles a second its 1,193,840 cycles
                                   would take 28 to 47 hours on this machine,
                                   and at 16 cycles per processor second about
                                   21 hours on an idle core
=================================  ============================================

On the earlier netlist ``axi_wlast`` was X from the assertion of the reset
through all 400 cycles after it, because it came from bit 0 of the data
register of the write channel's register slice in the AXI port guard, which has
no reset. The port guard now drives ``axi_wlast`` low while the slice holds no
beat, and the RTL run of the same test in four states and the netlist run both
pass with it.

Formal proofs
-------------

Each proof target has a harness ``dv/formal/<unit>_formal.sv`` and a property
file ``dv/formal/<unit>.sby``. The harness instantiates the unit at a small
size, constrains its inputs with assumptions and states the properties as
immediate assertions, because the proof tool takes no sequences. A reference
model in the harness supplies the expected order and contents wherever the
property concerns data. The properties and the strengthening invariants are
also written as concurrent SVA in the bound checkers in ``dv/checkers`` and run
in simulation, as listed at the end of this section. The harnesses start in
reset through the macros of ``dv/formal/amv_formal_reset.svh``. Those of the
arbiters let the reset come again at any later cycle, and the others keep it
released after the first cycle. The port guard harness, which also powers on,
and the window bank harness state their own reset.

Three kinds of proof are used:

* A full proof (PDR) holds for every depth.
* A k-induction proof of depth k also holds for every depth. It checks the
  first k cycles from reset and shows that any k cycles in which the
  assertions hold are followed by a cycle in which they hold. Where the
  properties alone are not inductive, the harness adds strengthening
  invariants on the unit's own state (open counts, held requests, answer
  counters). These are assertions like the others and are proved with them.
* A bounded proof (BMC) holds up to the stated number of clock cycles from
  reset. Its depth is given below, with the reason why it reaches the case
  the property is for, or the statement that this has not been worked out.

Where a property needs the environment to make progress (a memory that takes
requests, a client that sends its data), it sits in a separate ``progress``
task whose assumptions are listed below, so that the safety properties are
proved without them.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs ``dv/formal/run.py``, which runs every task of every
property file (24 proofs in nine files, as ``--list`` below prints them),
three at a time (``FORMAL_JOBS``), in ``build/formal``, starting
the bounded ones first because they take longest. Each proof has a
wall-clock limit of 600 s (``--timeout``), after which the prover and all its
processes are stopped. The script prints each result as it arrives, with its
wall-clock and processor time, and ends with a table of every proof with its
kind, engine, result and times, followed by the wall-clock and processor time
of the whole run. The processor time of a proof is that of sby and the tools
it waited for, plus that of the provers still running when it is stopped at
the limit. The script exits with 1 when any proof fails, stays undecided, runs
into the limit or cannot be built. ``--jobs`` sets the number of proofs run at
a time.

A proof that fails on the design as it stands can be listed in
``dv/formal/known_failures.txt`` with its reason, as ``dv/known_failures.txt``
does for tests. It still runs and is reported as ``KNOWN FAIL`` without
failing the run. Only a proof with a counterexample can be excused this way,
never an undecided one or a time-out. The file is empty.

To run a single property file or task, name it, for example
``python3 dv/formal/run.py amv_axi_rd_arb`` or
``python3 dv/formal/run.py amv_window:sums``. ``--list`` prints the proofs
with their kind and engine.

Two harness rules keep the proofs sound and short. A value that the prover
chooses once and then keeps, such as the watched bank address of the window's
ownership task, is a free input with an assumption that it never changes,
because a register that only loads itself has no initial value and becomes a
free value in every cycle. An immediate assertion in a clocked block checks
the values of the cycle before, so an invariant that a k-induction proof needs
is best written outside clocked blocks, where the induction assumes it from
its first cycle.

L1 cache
~~~~~~~~

The harness runs the cache at 8 entries with ``RESERVE`` 3 and ``MERGE_MAX``
2, so that eviction ahead of need and full entries are reached within the
depth. The cache needs ``ENTRY_W`` of at least 3, so 8 entries is the smallest
size that builds. It is built with four lanes (``LANES``) ranked in two blocks
of two (``BLOCK_LANES``), where the shipped cache has 24 lanes in blocks of
six. The harness drives three of the lanes, so a group spans both blocks, over
four subpixels with 4-bit weights and values, and token row 3 stands for the
frame end. The harness checks the output against the specification, not
against a model of the eviction rules. It keeps the weight and value still
owed to every subpixel, for the row segment at the output and the one behind
it, and it assumes that a token is offered only when no other token is inside
the cache. The compare registers load from the input, the skid buffer, the
compare stage or the waiting group, so the harness needs no change for them.

=====================  ========================================================
Property               Meaning
=====================  ========================================================
``p_unique``           No two valid entries that are not full hold one subpixel
``p_merge_limit``      Every valid entry holds 1 to ``MERGE_MAX`` contributions
``p_prefix``           The output mask is a prefix
``p_token_last``       A token is the last record of its output group
``p_tag``              Every record carries the number of frame-end tokens
                       already out, modulo 2
``p_address``          Every record is for a subpixel that was sent
``p_sums``             No output group gives a subpixel more weight than it is
                       owed, and a token leaves only when the records of its
                       group pay every subpixel's weight and value in full
``p_token_row``        A token leaves with the row it came in with
=====================  ========================================================

The first two properties are the ``unique`` task and the others the ``model``
task. Both are bounded, ``unique`` at 12 cycles and ``model`` at 10. A
contribution takes at least six cycles from the input to the output (input
buffer, merge stage, entry, evict and read stages, output buffer), so the
``model`` task at depth 10 sees only a few row segments leave. A run of the
``model`` task to depth 12 on an earlier 4-entry harness had not finished
cycle 10 after 30 minutes. With a planted fault that let the group behind a
token hit the entries flushed with it, the ``model`` task failed at cycle 9,
so depth 10 reaches that case. Whether 12 cycles reach every way of breaking
``p_unique`` and ``p_merge_limit`` has not been worked out.

With all 24 lanes built, the ``unique`` task spent 2 to 5 minutes converting
the cache for the prover, depending on the load, and ran into the 600 s limit
with 9 to 11 of its 12 cycles checked. At four lanes it passes in about
1.5 minutes of processor time (*Results* below). A full proof of the
``unique`` task by PDR at four lanes had proved one of its two properties when
it was stopped after 11 minutes on a machine with a load of about 20.

Window
~~~~~~

The window is proved in parts. The bank harness runs ``amv_window_bank`` with
4 addresses against reference sums applied in arrival order. Its staged RAM has
two register levels (``LEVELS``, as at full size) and two groups of two words,
so the loop from a read to its write is 7 cycles, as at full size. The
``reach`` task covers two operations on one word at every distance from 1 to
7, a record or a clear in either place, the second on a word cleared before,
and reaches all 28 cases within 14 cycles. Records go only to words that have
been cleared since reset, as in the window. The queue harness
runs one bank queue of 4 entries against a reference queue, with up to four
pushes placed as the port places them and a pop in every cycle.

The window harness builds ``amv_window`` at the smallest size at which records
of several units meet on one bank: two units (``UNITS``) of two records a
group (``RECORDS``), four banks (``BANKS``, of which a pixel's three subpixels
take three), two rows (``ROWS``) of three words a bank (``PANEL_W_MAX`` 4),
two-entry bank queues (``QUEUE_DEPTH``) and two-entry retire queues. The
clearing sweep is then 6 addresses long instead of 2,880 a bank. Panels are 1
to 4 pixels wide and up to 7 rows high, records carry rows 0 to 6 or the
frame-end row and weights of up to 2 bits, and a unit sends records only
inside a frame, whose configuration holds, so every column lies inside the
frame's panel. The bank RAM returns free data, which is sound for these
properties because none of them depends on stored sums. The retire queues are
replaced by the FIFO model of *Synchronous FIFO* below.

=====================  ========================================================
Property               Meaning
=====================  ========================================================
``p_old_sums``         A clear returns the sums of every operation on that
                       address before it, in arrival order, including those
                       still in the read-modify-write pipeline (bank)
``p_clear_output``     Old sums leave for every clear and only then (bank)
``p_sweep_flag``       The sweep flag of a clear leaves with its old sums
                       (bank)
``p_count``            The queue level and empty flag match the reference
                       (queue)
``p_space``            The space flags give the free entries (queue)
``p_order``            The head is the oldest record not yet popped (queue)
``p_live_row_kept``    Between two clears a bank address takes contributions
                       of one row only, so a live row is never reassigned
                       (``ownership``)
``p_records_kept``     Every record taken from a unit is in a bank queue or has
                       been selected by its bank, once (``records``)
``p_one_outcome``      A selected record is late, early or accumulated, exactly
                       one of them (``records``)
``p_sum_in``           ``win_sum_in`` is the weight of every record taken, nine
                       cycles later (``sums``)
``p_sum_late``         ``win_sum_late`` is the weight of every late record,
                       nine cycles later (``sums``)
``p_bank_order``       The records of one unit reach each bank in the order the
                       unit sent them (``order``)
``p_token_behind``     A row or frame-end token is applied only when every
                       earlier record of its unit has been selected by its bank
                       (``records``)
=====================  ========================================================

With ``p_old_sums``, every accumulated weight leaves by exactly one retire or
discard read, which completes in = retired + late + early + discarded.

``p_bank_order`` watches one unit and one bank, both chosen by the prover, and
one record among those the unit sends that bank, which carries a mark in the
lowest value bit. The harness numbers the records of that pair as the unit
hands them over and asserts that the marked one reaches the bank's select
stage after exactly the records numbered before it. Because the pair and the
record are free, this covers every record of every unit and bank.
``p_token_behind`` compares the records each unit has handed to the bank
queues with those its banks have selected.

The ``records`` task (``p_records_kept``, ``p_one_outcome`` and
``p_token_behind``) and the ``sums`` task are k-induction proofs. They add
invariants on the window's own state: every bank queue's level, flags and
pointers agree (``p_queue_kept``), a group in a unit's input slice carries the
queue places the port counted for it (``p_slice_places``), and each unit's
records handed over and not yet selected are those in its queues
(``p_unit_queued``). Bitwuzla decides the ``records`` task in about a minute,
where Yices had not finished after five.

The ``ownership`` and ``order`` tasks are bounded at 20 cycles. With the
early-row check removed from a copy of the window, so that a row two above the
oldest live row is accumulated, the ``ownership`` task fails at cycle 16. With the queue
place of each record of a group ignored in a copy of the bank queue, the
``order`` task fails at cycle 14. The bound therefore reaches the first reuse
of an address and the first group of two records for one bank. It does not
reach a discard and the sweep after it, nor a second frame. Full proofs of
both by PDR ran for several minutes without an answer, and a k-induction proof of
``order`` with invariants on the input slice and the watched pair's places
still found an induction counterexample when it was stopped.

The bank task is a full proof by k-induction of depth 2. Its invariants say
that, for every address cleared since reset, the stored word gives the
reference sums once the operations in the stages are applied to it, oldest
first (``p_sums_kept``). The stored word of an address is that of the write
stage when it is for that address, else that of the youngest write still in
the staged RAM's register levels, else the RAM word. Each stage's forwarding
flags name exactly the older operations in flight for its address, and the
select stages hold the youngest of them (``p_forward_kept``). The staged RAM's
write registers hold the bank's last two writes with their kept words, and
each kept word of a write that has landed is the RAM word unless a younger
landed write replaced it (``p_writes_kept``). The RAM's read registers follow
the bank's first stages, and read data in flight with no forwarding selected
is the RAM word, as is the base taken into the add stage when the operation
just ahead is for another address (``p_reads_kept``). The harness's expected
sums and flags follow the stages (``p_stages_kept``, ``p_expect_kept``).

AXI arbiters
~~~~~~~~~~~~

The read arbiter runs with three clients and the write arbiter with two
(``CLIENTS``), the smallest number at which requests meet, and the clients may
ask for illegal bursts. The harness checks every request itself (aligned to
32 bytes, ``len`` of at most 15, inside its 4 KB page) and follows each
client's open bursts, from the grant to the last read beat or to the write
response, and its illegal request until the answer. Memory returns read beats
and write responses only for bursts that it has taken, and holds a beat or
response while ready is low. A client keeps at most 64 bursts open, 63 in
the port guard and one in the arbiter's output register. In the read harness ``len`` stays below 32 and memory data
has 8 free bits, the other bits being zero, so that the answer counters and
the data path stay small. In the write harness ``len`` is 0 to 3 or 16 to 19,
so a burst over 16 beats can still be asked for, and the order queue has two
entries (``ORDER_DEPTH``). The write arbiter's order queue is replaced by the
FIFO model of *Synchronous FIFO* below. The write harness keeps a queue of every
granted burst for the client data and one of the legal bursts for the port,
and each client tags its data with its own number. At the top level
``illegal_axi`` makes a unit issue illegal requests in each build (*Illegal
AXI requests* above).

=======================  ======================================================
Property                 Meaning
=======================  ======================================================
``p_one_grant``          At most one request is taken in a cycle
``p_held_refused``       A client with an illegal request is not granted again
                         before its answer has reached it
``p_report``             ``illegal_valid`` is high in exactly the cycle after an
                         illegal request is taken, with its client and failed
                         checks
``p_issue_matches``,     The issued read is the last legal request granted,
``p_issue_fields``       with its ID, address and length (read)
``p_issue_legal``,       Only legal bursts reach the port
``p_aw_legal``
``p_aw_order``           Addresses leave in the grant order of legal bursts
                         (write)
``p_data_owner``         Data is taken only from the client at the head of the
                         grant queue, illegal bursts included (write)
``p_w_order``,           Port data leaves in the order of legal bursts, one
``p_w_granted``,         burst at a time, with WLAST on its last beat, so the
``p_w_last``             data of an illegal burst is dropped (write)
``p_r_route``,           A beat or response from memory reaches the client of
``p_b_route``,           its ID in the next cycle with its payload
``p_rdata_route``,
``p_bresp_route``
``p_r_local``            Every other read beat is an answer to the client's
                         illegal request, sent when the client has no open
                         burst, with zero data and SLVERR, and RLAST on beat
                         ``len`` + 1, so exactly ``len`` + 1 beats are sent
``p_b_local``            Every other write response is the one answer to the
                         client's illegal request, SLVERR, sent after its last
                         data beat was taken and when the client has no open
                         burst
``p_one_reader``,        At most one client gets a beat or response in a cycle
``p_one_response``
``p_rready``,            ``m_rready`` and ``m_bready`` are low in exactly the
``p_bready``             cycles before a local beat or response
``p_grant_bound``        A request with no lower-numbered request that is not
                         held is granted within 4 cycles (read) or 64 cycles
                         (write)
``p_answer_bound``       An answer that is due, with no lower-numbered client
                         owed one, waits at most 2 cycles in which no local
                         beat is sent (read), or gets its response within 3
                         cycles (write)
=======================  ======================================================

Each arbiter has three tasks, and the write arbiter a fourth. ``safety`` holds
the grant, issue and report properties, ``order`` the write arbiter's address
and data order, ``answer`` the response path, and ``progress`` the two bounds.
The ``progress`` tasks assume that memory takes an address or a write beat
after at most two cycles of waiting, and that a client with a granted burst
presents its data without a pause, as the client rules require. The read
arbiter's ``answer`` and ``progress`` tasks are k-induction proofs with
invariants that tie the harness to the arbiter's open counts, held requests
and answer counter (``p_open_kept``, ``p_issued_kept``, ``p_held_kept``,
``p_local_source``, ``p_left_waiting``, ``p_left_answering``, ``p_left_last``
and ``p_answer_owner``). The write arbiter's ``order`` and ``answer`` tasks are
k-induction proofs too. Their invariants tie the order queue's words to the
harness's queue of granted bursts (``p_fifo_count``, ``p_fifo_head``,
``p_fifo_second``, ``p_fifo_ids``, ``p_beat_kept``, ``p_legal_len``), the
legal ones among them to the bursts on the port (``p_aw_kept``, ``p_w_kept``,
``p_head_ref``, ``p_second_ref``, ``p_beat_open``, ``p_beat_idle``,
``p_beat_next``, ``p_b_kept``), and the answer state to the open, held and
answered requests (``p_open_kept``, ``p_held_kept``, ``p_data_kept``,
``p_local_source``, ``p_answer_kept``, ``p_pending_data``, ``p_local_once``,
``p_answered_empty``, ``p_local_last``, ``p_answer_owner``, ``p_ref_ids``).

The write arbiter's ``progress`` task is a k-induction proof of depth 4 too.
It adds the ``order`` and ``answer`` invariants and five of its own.
``p_stall_kept`` keeps the harness's stall counters within ``STALL_MAX`` and
ties them to the port valids, ``p_room_kept`` ties the order queue's room flag
to its level, and ``p_len_kept`` keeps the queued lengths to those the harness
allows. ``p_wait_left`` states that a client's grant wait plus ``closed_left``
stays below 64, where ``closed_left`` bounds the cycles for which the address
channel can stay closed from the current cycle on. It is the largest of one
cycle just after reset, the rest of an address stall, and, while the order
queue is full, the rest of its head's hiding plus one cycle a beat for a local
burst or three cycles a beat for a legal one, less the write stall already
served. ``p_answer_left`` states that an answer wait of one cycle has the
answer started or sent and one of two cycles has it sent, so the wait never
reaches 3 cycles.

With the harness's lengths, ``closed_left`` is at most 23 cycles, for a local
burst of 20 beats behind three cycles of hiding. In a copy of the arbiter that
kept the address channel closed while client 1 alone requested, the proof
found an induction counterexample to ``p_wait_left`` and did not pass. The
earlier form of the task, bounded at 72 cycles, had checked 15 of them in 10
minutes. By the same count, the 64-cycle bound holds at full size only while a
local burst at the head of a full order queue has fewer than about 60 beats,
because its beats are taken one a cycle. An illegal request of 256 beats keeps
the queue full and every other client waiting for 256 cycles. This follows
from the design and has not been run.

AXI port guard
~~~~~~~~~~~~~~

The guard runs with 2-bit burst counters and a two-entry length queue. The
core drives 4-bit addresses and data, and the harness counts open bursts and
owed write beats itself.

===================  ==========================================================
Property             Meaning
===================  ==========================================================
``p_closed``         From a core reset until nothing is open and no write beat
                     is owed, no request is taken and no response reaches the
                     core
``p_ar_held``,       Port valids never drop before ready, and their payload
``p_aw_held``,       holds, across core resets too
``p_w_held``
``p_w_after_aw``     No write beat leaves ahead of its address
``p_w_owed``         No write beat leaves that no burst owes
``p_wlast``          WLAST sits on the last beat of every burst, filled or not
``p_idle``           ``axi_idle`` is high only when nothing was open in the
                     cycle before
``p_fill_progress``  After a core reset, owed write beats leave with gaps of
                     fewer than 8 cycles (``progress`` task, the memory taking
                     an address or a beat after at most two cycles of waiting)
===================  ==========================================================

Both guard tasks are bounded at 16 cycles, because full proofs of them did not
finish within 30 minutes. Whether 16 cycles cover the longest sequence that
``p_closed`` and ``p_fill_progress`` need, a core reset in mid-burst followed by
the fill of every owed beat, has not been worked out.

Synchronous FIFO
~~~~~~~~~~~~~~~~

``amv_sync_fifo`` is proved against a model of its timing,
``dv/formal/amv_sync_fifo_model.sv``, which the window and write arbiter
harnesses then use in its place. The model keeps its words oldest first in a
plain array, takes a word whenever its registered ready is high, shows the
oldest word when the prover chooses, at the latest after two cycles, keeps it
until it is taken, and shows free data while no word is shown. The proof runs
the FIFO with 4-bit words, because it never looks at them, at depths 2 and 4,
against a reference queue. The ``late2`` and ``late4`` tasks prove the same
properties with ``LATE_POP`` set.

===================  ==========================================================
Property             Meaning
===================  ==========================================================
``p_ready``          ``in_ready`` is the model's registered room flag
``p_level``          ``level`` is the number of words held
``p_shown``          A shown word is the oldest one held
``p_kept``           A shown word stays until it is taken
``p_prompt``         The oldest word is not hidden for more than two cycles
===================  ==========================================================

Together these say that every behaviour of the FIFO at its ports is one that
the model allows, so a property proved with the model holds with the FIFO.

Clock-crossing FIFO
~~~~~~~~~~~~~~~~~~~

The FIFO runs with 4 words (``ADDR_W`` 2, the smallest that builds) of 4 bits
and two free clocks. Each reset input asserts at any time and releases two
edges of its own clock later, as through ``amv_reset_sync``. Words carry a
sequence number that never resets and wraps at 16. A write reset drops the
words held, so 16 words can be written between two reads, and the distance
from the last word read, taken modulo 16, would then wrap. The harness
therefore marks the last word read stale when a read edge sees 8 or more words
written after it, and ``p_in_order`` compares only with a last word that is
not stale.

===================  ==========================================================
Property             Meaning
===================  ==========================================================
``p_written``        Every word read was written, at most 6 writes earlier
``p_in_order``       Words are read in the order written, none twice
``p_held``           A word on ``rd_valid`` holds until it is taken
``p_rd_closed``,     Neither side offers or takes a word in its own reset
``p_wr_closed``
===================  ==========================================================

The ``resets`` task is a full proof by k-induction of depth 2, with free
resets on both sides. Because either clock may stay still for any number of
steps, the invariants must hold from one step to the next on their own, and
they describe the FIFO in each phase of its handshake:

=====================  ========================================================
Invariant              Meaning
=====================  ========================================================
``p_sync_kept``        The reset synchronizers hold 00, 01 or 11, and the link
                       synchronizers are high only while both resets are
                       released
``p_gray_kept``        Each Gray pointer is the Gray code of its binary pointer
``p_ack_order``        The write side is open only behind the acknowledge, the
                       acknowledge only behind the read side's clear, and each
                       only outside its own link reset
``p_closed_write``     Before the write side opens, nothing has been written
                       and every copy of the write pointer is zero
``p_closed_read``      Once the read side has cleared and before the write side
                       opens, the read pointer is zero and no word is presented
``p_closed_copies``    The copies of the read pointer that the acknowledge has
                       passed are zero
``p_open_pointers``    While open, at most 4 words are held, and the pointer
                       copies of each side lie in order between the two
                       pointers
``p_open_words``       While open, the words held are the last ones written,
                       numbered in order
``p_open_held``        While open, a presented word is one the read side has
                       seen written
``p_held_recent``      A word presented across a write reset was written at
                       most 4 writes before, since nothing is written until it
                       is taken
``p_held_kept``        After a cycle of ``rd_valid`` without ``rd_ready``, the
                       word is still presented
``p_last_near``,       The last word read, while not stale, is within 8 words
``p_last_older``       of the writes and older than every word still to read
``p_own_seen``         A side's link is up only once its own synchronizer has
                       seen its hold released, and the hold stays low until
                       the link has closed after a reset
``p_asked_empty``,     While the write side is still open after a read reset,
``p_asked_copies``,    no word is presented, at most 4 words are held, the
``p_asked_words``      pointer copies lie in order and the words held are the
                       last ones written
``p_ask_closed``       While the read side asks and the write side has not yet
                       seen it, nothing has been written, and an acknowledge
                       on its way follows a cleared read pointer
``p_wait_closed``      While the read side waits for the acknowledge to fall,
                       the write side is closed and has written nothing
``p_run_closed``,      A read side that has not cleared yet has sent no
``p_cleared_empty``    acknowledge, and one that has cleared reads nothing
                       before the write side opens
=====================  ========================================================

The write side may hold an acknowledge that the read side sent before its own
reset closed its link, until the close request has crossed. The matched state
that ``p_ack_order`` and ``p_closed_write`` need therefore excludes a read side
that asks while the write side is still up.

The ``reach`` task covers a second word read at step 47 and a word read after
both sides were reset at step 90, so its depth is 96 steps. An earlier version of the FIFO failed
``p_held`` in 10 s of a bounded run: a second reset of one side before the
handshake of the first had finished let the read side take the stale
acknowledge and present a word that the write side then dropped. The FIFO now
resets the handshake of both sides from the combined, synchronized reset.

Three faults were planted in copies of the FIFO: a full flag that never rises,
a write side that opens on the first flop of the acknowledge synchronizer, and
a read pointer cleared under a presented word. The proof did not pass on any
of them, each time with an induction counterexample (to ``p_open_pointers``
twice and to ``p_held_kept`` and ``p_held_recent``). The earlier form of the
task, bounded at 56 steps, had checked 41 to 42 of them in 10 minutes, and PDR
had proved two of the five properties without finishing.

Results
~~~~~~~

The table gives the result of each proof in the formal part of the ``make ci``
run on commit 4f9cb6d given under Continuous integration, where ``dv/formal/run.py`` took its
proofs from the 8 job slots that it shared with the other parts. It gives the
wall-clock and processor time that the script printed and the reason for the
depth of each bounded proof. The two ``amv_async_fifo`` rows come instead from a run of
those two proofs alone, with two job slots.

============================  ==========  ===============  =========  ======  =========  ============================================
Proof                         Kind        Engine           Result     Wall    Processor  Reason for the bound
============================  ==========  ===============  =========  ======  =========  ============================================
``amv_async_fifo:resets``     k-ind 2     smtbmc yices     pass       4 s     4 s        Full proof
``amv_async_fifo:reach``      cover 96    smtbmc yices     pass       18 s    19 s       The read after both resets is reached at step 90
``amv_axi_guard:safety``      BMC 16      abc bmc3         pass       20 s    16 s       Not worked out
``amv_axi_guard:progress``    BMC 16      abc bmc3         pass       18 s    15 s       Not worked out
``amv_axi_rd_arb:safety``     full        abc pdr          pass       6 s     4 s        Full proof
``amv_axi_rd_arb:answer``     k-ind 8     smtbmc yices     pass       3 s     3 s        Full proof
``amv_axi_rd_arb:progress``   k-ind 8     smtbmc yices     pass       4 s     3 s        Full proof
``amv_axi_wr_arb:safety``     full        abc pdr          pass       3 s     2 s        Full proof
``amv_axi_wr_arb:order``      k-ind 4     smtbmc yices     pass       11 s    10 s       Full proof
``amv_axi_wr_arb:answer``     k-ind 4     smtbmc yices     pass       9 s     7 s        Full proof
``amv_axi_wr_arb:progress``   k-ind 4     smtbmc yices     pass       14 s    13 s       Full proof
``amv_l1_cache:unique``       BMC 12      abc bmc3         pass       85 s    79 s       Not worked out
``amv_l1_cache:model``        BMC 10      abc bmc3         pass       30 s    29 s       A planted flush fault fails at cycle 9
``amv_sync_fifo:depth2``      full        abc pdr          pass       2 s     1 s        Full proof
``amv_sync_fifo:depth4``      full        abc pdr          pass       4 s     3 s        Full proof
``amv_sync_fifo:late2``       full        abc pdr          pass       2 s     1 s        Full proof
``amv_sync_fifo:late4``       full        abc pdr          pass       6 s     5 s        Full proof
``amv_window:ownership``      BMC 20      abc bmc3         pass       78 s    55 s       A planted early-row fault fails at cycle 16
``amv_window:records``        k-ind 2     smtbmc bitwuzla  pass       22 s    20 s       Full proof
``amv_window:sums``           k-ind 12    smtbmc bitwuzla  pass       47 s    48 s       Full proof
``amv_window:order``          BMC 20      abc bmc3         pass       207 s   128 s      A planted queue-place fault fails at cycle 14
``amv_window_bank:prove``     k-ind 2     smtbmc bitwuzla  pass       17 s    16 s       Full proof
``amv_window_queue:prove``    full        abc pdr          pass       8 s     6 s        Full proof
============================  ==========  ===============  =========  ======  =========  ============================================

That run took 589 s of wall clock and 470 s of processor time, and every
proof passed. The two arbiter harnesses have since allowed 64 open bursts a
client instead of 63, and their seven proofs passed again in 48 s of wall
clock (``python3 dv/formal/run.py amv_axi_rd_arb amv_axi_wr_arb``). The window
bank has since been built on the staged RAM. Its harness was rewritten for the
7-cycle loop, and ``python3 dv/formal/run.py amv_window_bank`` then proved
``amv_window_bank:prove`` in 166 s of wall clock (87 s of processor time) and
reached every cover of ``amv_window_bank:reach`` in 14 s. With the forwarding
of the oldest kept word removed from a copy of the bank, a bounded run of the
same harness without the invariants failed ``p_old_sums`` at step 17. The window's ``order`` task and the L1 ``unique`` task take the
longest. In an earlier ``make formal`` run, three proofs at a time on 8 cores
shared with other jobs at a load of 19 to 24, they took 394 s and 324 s of
wall clock, and in a run at a similar load with further proof jobs beside it
the ``order`` task ran into the limit at cycle 19 of 20 after 103 s of
processor time, so the bounded tasks are the ones that a loaded machine can
push past the limit.

When the proofs were first run on the committed harnesses, the L1 cache and
window bank harnesses did not build. The L1 harness used 4 entries, below the
3-bit entry index that the ranked miss blocks of the cache now need, and the
bank harness lacked the include that the bank now reads its port widths from.
Both run again after those harness changes and pass.


Checker counterparts
~~~~~~~~~~~~~~~~~~~~

Every property and every strengthening invariant above is also a concurrent
assertion in a bound checker in ``dv/checkers``, run by the unit tests and the
top-level tests in the simulator. Where an invariant ties the unit's state to
the harness's own model, the checker keeps a model of the same thing, built
from the unit's ports and from the internal signals that the harness reads,
and the assertion states the same relation against it.

* The window bank checker keeps every word that the bank writes to its staged
  RAM, taken from the bank's write stage, and takes the first word read from
  an address that has not been written as the RAM's power-up contents. A reset
  drops the writes still in the RAM's register levels, so the checker forgets
  the words of the writes of the last few cycles at a reset and learns them
  again from the next read. The stored word of an address and its reference
  sums change only while the address is in one of the stages, so
  ``a_sums_kept`` checks those addresses in every cycle, which covers every
  address. The checker does not look at the registers inside the staged RAM,
  which only the proof checks.
  This copy of every RAM word made the top-level tests about twice as slow,
  so the bank checker is bound only in the unit tests ``window``,
  ``window_hazard``, ``render_stage`` and ``render_stage_inline``, and
  ``dv/checkers/amv_checkers.f``, which the top-level tests read, leaves it
  out. The top-level tests still bind the checkers of the window, its port and
  its queue.
* The window port checker reads the port's input slice and bank queue levels,
  and the queue checker the queue's pointers.
* The write arbiter checker keeps the granted bursts as the clients see them,
  the order queue's words as the queue's ports show them, and the legal bursts
  until their address and last beat have both left the port. It compares every
  word of the order queue, where the harness compares the two it holds.
* The clock-crossing FIFO checker numbers the words written as the harness
  does, and keeps the number of the word last written to each memory slot, so
  that words are told apart when their data repeats. It marks the last word
  read stale after 2 × depth writes, as the harness does after 8 writes at a
  depth of 4.

Some parts of the invariants are the harness's assumptions on its environment,
not facts of the unit, and are left out of the counterparts:

* ``p_sync_kept`` states of the harness's reset synchronizers, which stand for
  those driving the FIFO's resets, that they hold 00, 01 or 11. The checker
  bound to every ``amv_reset_sync`` of the design states the same of it, and
  the FIFO checker states the rest of ``p_sync_kept`` of its link
  synchronizers.
* ``p_own_seen`` also states that a side's synchronizer of its own hold is
  low once its reset has been released and while its hold synchronizers fill.
  That holds only for a reset held over at least two edges of the side's own
  clock, as the harness's reset synchronizers give it, and the unit test holds
  a reset over one edge. ``a_own_seen_wr`` and ``a_own_seen_rd`` check the
  parts that hold for a reset of any length.
* ``p_kept`` ties the harness's kept write pointer to the write pointer. The
  FIFO checker keeps its own copy of that pointer for ``a_down_pointers``,
  ``a_down_words``, ``a_wait_closed`` and ``a_run_clean``.
* ``p_stall_kept`` keeps the harness's stall counters within ``STALL_MAX``,
  which memory is assumed to keep. ``a_stall_kept`` checks the part that the
  unit owns, which is that a stall is counted only while its channel is valid.
* ``p_len_kept`` keeps the queued lengths to the set that the harness lets
  clients ask for. ``a_fifo_words`` checks every queued length against the one
  granted.
* ``p_issued_kept`` (read) and ``p_open_kept`` (write) bound each client's
  open bursts by 64, the number that the harness's clients keep to. At the
  top level a client's count in the arbiter reaches 64, with a burst in the
  arbiter's output register behind 63 in the port guard (``top-e2e_bins``
  reached it for a client of the write arbiter). The bound belongs to the
  port guard, not to the arbiter, so the counterparts leave it out, and
  ``a_open_count`` checks the counter against the model.
* The bound of ``p_ref_room`` is the size of the harness's arrays.
  ``a_ref_room`` checks the bound that the arbiter itself keeps. A legal burst
  waits in the order queue, in the address or data register, or one cycle
  behind the port, so at most ``ORDER_DEPTH`` + 3 of them wait.

The twin of ``p_wait_left`` is checked only while the order queue shows its
head, since the queue does not show the head's length before. Where a proof
assumes the environment, the checker counts the bound only while the
environment keeps that rule: the arbiters' and the guard's bounds restart when
memory holds an address or a beat for more than two cycles or when a client
owing write data does not present it. The clock-crossing FIFO checker checks
its pointers and words only once both sides have been reset, because they
start unknown.

The unit tests ``unit-window``, ``unit-axi_rd_arb``, ``unit-axi_wr_arb``,
``unit-async_fifo`` and ``unit-panel_out`` and the top-level tests
``top-reg_reset``, ``top-core_reset``, ``top-e2e_bins``,
``top-e2e_axi_error``, ``inline-reg_reset``, ``inline-core_reset`` and
``inline-early_end`` pass with these assertions. Each group of new
assertions was also run with its unit's testbench on a copy of the unit with a
planted fault, and failed as follows:

================================================  ==============================
Planted fault                                     New assertions that failed
================================================  ==============================
The bank's RAM drops writes to addresses whose    ``a_forward_ram``,
low four bits are 5                               ``a_sums_kept``,
                                                  ``a_expect_kept``
The port counts a record itself in its queue      ``a_slice_places``
place
The read arbiter holds an illegal request's       ``a_left_waiting``
length one too long
The write arbiter queues an illegal burst with    ``a_fifo_count``,
its lowest length bit flipped                     ``a_fifo_words``,
                                                  ``a_beat_kept``
The clock-crossing FIFO writes each word into     ``a_open_words_wr``,
the neighbouring slot on every other pass of the  ``a_open_words_rd``,
write pointer                                     ``a_held_recent``
The clock-crossing FIFO's read pointer stays at   ``a_last_older``
slot 2 on some pops
The clock-crossing FIFO's write side              ``a_run_clean``
acknowledges the request from the first flop of
its synchronizer, an edge early
The clock-crossing FIFO's write side brings its   ``a_flag_link``,
link up while it still acknowledges               ``a_run_closed``,
                                                  ``a_run_clean``,
                                                  ``a_wait_closed``
================================================  ==============================

=====================================  ==================================================
Property                               Checker assertion
=====================================  ==================================================
``p_unique``, ``p_merge_limit``        ``amv_l1_cache_checker``: ``a_unique_entries``,
                                       ``a_merge_limit``
``p_prefix``, ``p_token_last``,        ``a_out_prefix``, ``a_token_last``,
``p_tag``                              ``a_frame_tag``
``p_address``, ``p_sums``,             ``a_address_sent``, ``a_sums_owed``,
``p_token_row``                        ``a_token_row``
``p_old_sums``,                        ``amv_window_bank_checker``: ``a_old_sums``,
``p_clear_output``,                    ``a_clear_output``, ``a_sweep_flag``
``p_sweep_flag``
``p_sums_kept``                        ``a_sums_kept``
``p_forward_kept``                     ``a_forward_kept`` (flags), ``a_forward_ram``
                                       (RAM words)
``p_stages_kept``, ``p_expect_kept``   ``a_stages_kept``, ``a_expect_kept``
``p_writes_kept``, ``p_reads_kept``    ``a_forward_ram`` (kept and read words),
                                       ``a_read_latency``; the registers inside
                                       the staged RAM are checked in the proof
                                       only
``p_count``, ``p_space``,              ``amv_window_queue_checker``: ``a_count``,
``p_order``                            ``a_space``, ``a_head``
``p_queue_kept``                       ``a_queue_kept``
``p_slice_places``,                    ``amv_window_port_checker``: ``a_slice_places``,
``p_unit_queued``                      ``a_unit_queued``
``p_live_row_kept``                    ``amv_window_checker``: ``a_live_row_kept``
``p_records_kept``,                    ``a_records_kept``, ``a_one_outcome``
``p_one_outcome``
``p_sum_in``, ``p_sum_late``           ``a_sum_in``, ``a_sum_late``
``p_bank_order``,                      ``a_queue_order``, ``a_token_behind_records``
``p_token_behind``
``p_ready``, ``p_level``,              ``amv_fifo_checker``: ``a_ready_room``,
``p_shown``, ``p_kept``,               ``a_level_step``, ``a_shown_oldest``, the hold
``p_prompt``                           check of ``u_out``, ``a_prompt``
``p_one_grant``,                       ``amv_axi_rd_arb_checker`` and
``p_held_refused``,                    ``amv_axi_wr_arb_checker``: ``a_one_grant``,
``p_report``                           ``a_held_refused``, ``a_report``
``p_one_writer``                       ``a_one_writer`` (write)
``p_issue_matches``,                   ``a_issue_matches``, ``a_issue_fields`` (read),
``p_issue_fields``,                    ``a_aw_order`` (write)
``p_aw_order``
``p_issue_legal``,                     ``a_issue_legal``
``p_aw_legal``
``p_data_owner``, ``p_w_order``,       ``a_w_order`` (write)
``p_w_granted``, ``p_w_last``
``p_r_route``, ``p_b_route``           ``a_r_route``, ``a_b_route``
``p_rdata_route``,                     ``a_rdata_route``, ``a_bresp_route``
``p_bresp_route``
``p_r_local``, ``p_b_local``           ``a_r_local``, ``a_beat_order``,
                                       ``a_r_local_zero`` (read), ``a_b_local``,
                                       ``a_response_order`` (write)
``p_one_reader``,                      ``a_one_reader``, ``a_one_response``
``p_one_response``
``p_rready``, ``p_bready``             ``a_rready``, ``a_bready``
``p_grant_bound``,                     ``a_grant_bound``, ``a_answer_bound``
``p_answer_bound``
``p_open_kept``                        ``a_open_count`` (read), ``a_open_kept``
                                       (write)
``p_held_kept``, ``p_local_source``,   ``a_held_kept``, ``a_local_source``,
``p_answer_owner``                     ``a_answer_owner``
``p_issued_kept``,                     ``a_issued_kept``, ``a_left_waiting``,
``p_left_waiting``,                    ``a_left_answering``, ``a_left_last`` (read)
``p_left_answering``, ``p_left_last``
``p_fifo_count``                       ``a_fifo_count`` (write)
``p_fifo_head``, ``p_fifo_second``,    ``a_fifo_words``
``p_fifo_ids``, ``p_len_kept``
``p_beat_kept``, ``p_legal_len``       ``a_beat_kept``, ``a_legal_len``
``p_aw_kept``, ``p_w_kept``,           ``a_aw_kept``, ``a_w_kept``, ``a_b_kept``
``p_b_kept``
``p_head_ref``, ``p_second_ref``       ``a_head_ref``
``p_beat_open``, ``p_beat_idle``,      ``a_beat_open``, ``a_beat_idle``,
``p_beat_next``                        ``a_beat_next``
``p_ref_room``, ``p_ref_ids``          ``a_ref_room``, ``a_ref_ids``
``p_data_kept``, ``p_answer_kept``,    ``a_data_kept``, ``a_answer_kept``,
``p_pending_data``                     ``a_pending_data``
``p_local_once``,                      ``a_local_once``, ``a_answered_empty``,
``p_answered_empty``,                  ``a_local_last``
``p_local_last``
``p_stall_kept``, ``p_room_kept``      ``a_stall_kept``, ``a_room_kept``
``p_wait_left``,                       ``a_wait_left``, ``a_answer_left``
``p_answer_left``
``p_closed``                           ``amv_axi_guard_checker``:
                                       ``a_closed_in_reset``, ``a_closed_until_idle``
``p_ar_held``, ``p_aw_held``,          ``amv_axi_checker`` through ``u_port``
``p_w_held``, ``p_wlast``
``p_w_after_aw``, ``p_w_owed``         ``a_w_after_aw``, ``a_w_owed``
``p_idle``                             ``a_idle_after_quiet``
``p_fill_progress``                    ``a_fill_progress``
``p_written``, ``p_in_order``          ``amv_async_fifo_checker``:
                                       ``a_read_written``, ``a_read_recent``
``p_held``, ``p_held_kept``            ``u_read`` (``amv_valid_ready_checker``)
``p_rd_closed``, ``p_wr_closed``       ``a_rd_closed_in_reset``,
                                       ``a_wr_closed_in_reset``
``p_sync_kept``                        ``a_sync_kept_wr``, ``a_sync_kept_rd``, and
                                       ``a_sync_kept`` of ``amv_reset_sync_checker``
``p_gray_kept``, ``p_ack_order``       ``a_gray_kept``, ``a_ack_order``
``p_closed_write``,                    ``a_closed_write``, ``a_closed_read``
``p_closed_read``,
``p_closed_copies``
``p_open_pointers``,                   ``a_open_pointers``, ``a_open_held``,
``p_open_held``                        ``a_open_room``
``p_open_words``                       ``a_open_words_wr``, ``a_open_words_rd``
``p_held_recent``                      ``a_held_recent``
``p_last_near``, ``p_last_older``      ``a_last_near``, ``a_last_older``
``p_reset_chains``                     ``a_reset_chains_wr``, ``a_reset_chains_rd``
``p_own_seen``, ``p_rd_held``,         ``a_own_seen_wr``, ``a_own_seen_rd``,
``p_ask_reset``                        ``a_rd_held``, ``a_ask_reset``
``p_ask_link``, ``p_wait_link``,       ``a_ask_link``, ``a_wait_link``, ``a_up_link``,
``p_up_link``, ``p_flag_link``         ``a_flag_link``
``p_asked_empty``,                     ``a_asked_empty``, ``a_asked_copies``,
``p_asked_copies``,                    ``a_asked_words``
``p_asked_words``
``p_wait_closed``, ``p_ask_closed``    ``a_wait_closed``, ``a_ask_closed``
``p_cleared_empty``,                   ``a_cleared_empty``, ``a_run_closed``,
``p_run_closed``, ``p_run_clean``      ``a_run_clean``
``p_down_pointers``,                   ``a_down_pointers``, ``a_down_words``,
``p_down_words``, ``p_down_older``     ``a_down_older``
=====================================  ==================================================


Coverage
--------

``make coverage`` measures line, branch and cover point coverage of the RTL in
Verilator. It builds every unit testbench with line coverage, cover properties
and assertions, writes each unit's stimulus with its ``gen.py`` first and
passes the plusargs of the test's make target, or those of the test's coverage
form. It also builds both shipped
builds into one model (``dv/coverage/amv_builds.sv``), which runs a short
register test of its own on each build: every register of the register table
at its reset value, a few written values read back, and the reset values again
after a core reset alone, with no AXI request and no output pixel from the
unconfigured block. In the memory-to-memory build it then starts one 256x144
frame on a port that answers every burst at once with zero data. The first bin
write and the next read are answered with SLVERR, and each must show in
``ERROR_INFO`` with its client and direction and set ``IRQ_STATUS.AXI_ERROR``.
A core reset follows in the frame's traffic, and once the port is quiet every
register must be at its reset value again. The output goes to
``build/coverage``, with the summary in
``build/coverage/report.txt``. You pass options to ``dv/coverage/run.py``
through ``COVERAGE_FLAGS``, for example ``make coverage COVERAGE_FLAGS="--jobs
2"``.

A coverage form runs every check of its unit test on less stimulus, so that
the run ends well inside its run limit. ``dv/coverage/forms.txt`` gives each
form as the options of the unit's ``gen.py`` and its plusargs, and the run
builds the unit test's own testbench. The forms are:

============================  ==================================================
Run                           Coverage form (``--cover``)
============================  ==================================================
``unit-analysis_stage``       Two clip frames instead of three. The first has
                              its binner writes held for 600,000 cycles, and
                              the second is reset 150,000 cycles in and run
                              again with its map writes held. The inline part
                              sends the dropped frame, the early start of frame
                              in the first line, the whole frame after it in
                              the same sets, a cut in line 40 and the whole
                              frame that cuts it. Every frame's bins, map
                              writes, match count and scene cut are still
                              compared with the model. The testbench holds the
                              binner in the last clip frame but one and resets
                              the last, so the unit test runs as before.
``unit-render_stage``         The five frames of the unit test on 64x40 views
                              into a 128x80 panel (76 rows for the fifth),
                              with the warp spreads scaled
                              by the view width. The reset comes 8,000 cycles
                              into the third frame.
``unit-render_stage_inline``  The first four frames on 64x40 views into a
                              128x80 panel, and the last two as in the unit
                              test, which runs them at this size. The
                              testbench reads both sizes and the line periods
                              from the case files. The input line
                              period is 593 cycles and the panel line period 293
                              panel cycles, the full periods scaled by the view
                              width and shortened three times more. The early
                              end comes in line 22, and the reset at the same
                              number of input lines into the frame as in the
                              unit test, so that 38 rows have been retired in
                              both.
``unit-solve_stage``          The ``grid`` and ``empty`` cases on a 12x16 grid
                              (band 17, longer than the scalar product) instead
                              of 32x18. The other cases, the error responses,
                              both aborts and the reset in mid-solve stay.
============================  ==================================================

``unit-window`` runs its full stimulus. Both render stage forms keep every
check of their unit tests, among them the 99 % share within 2 codes of the
float64 model and, for complete inline frames, no late or early drop, output
wait or input stall. With line periods four times shorter than the scaled ones
the inline form failed that check with 775 output-wait cycles in its first
frame, so its periods are three times shorter.

At most ``--jobs`` runs (4 by default) go at a time, and each holds one
process from its stimulus to the end of its simulation. The longest runs start
first, by the processor times of the last runs in ``build/coverage/run_times.txt``
or else those of ``LONG_RUNS`` in ``dv/coverage/run.py`` (Continuous
integration). Every model is compiled
without C++ optimization (``-O0``), which costs the least processor time for
these short runs, and ``dv/coverage/run_options.txt`` can give one run another
level (``-O1`` for the analysis stage, saliency and both render stage runs).
That level applies to the code that runs every cycle, and the start-up code
stays at ``-O0``, because at ``-O1`` the compiler spent over 20 minutes of
processor time on the largest start-up file of each render stage model and
was stopped. The Verilator runtime library is compiled once and copied into every
model, because all models are verilated with the same options, and a run that
waits for it gives its process back meanwhile. A model of more than 20 MB of
C++ (the shipped builds, 238 MB, the render stage tests, ``unit-solve_stage``
and ``unit-window``) is compiled in
parallel on the processes that are free, or under ``make -j`` on those that
make's job server hands out as they come free, and every other model as one
file. Compiled as one file, the shipped builds' model had taken more processor
time after 11 minutes and 5 GB of memory than the whole run with the parallel
compile (626 s, verilation included), and it was stopped.

The top-level testbenches are not in the coverage run. Each needs a model of a
whole build, about ten minutes of compile, and the register test of the
shipped builds already reaches the three files that no unit testbench holds
(``amv_core``, ``amv_m2m_top`` and ``amv_inline_top``). The error capture of
``amv_core`` needs an error response at the port, which only the frame of the
register test gives, because no top-level test answers a write with an error.
You can add top-level
tests to ``dv/coverage/top_tests.txt``, and they then share one model per
build. ``dv/coverage/skip.txt`` lists unit runs that are left out, each with
the reason. ``--all`` runs them too, and ``--contributions`` writes
``build/coverage/contributions.txt`` with the lines and branches that each run
alone reaches.

Every model is built with ``--x-assign unique --x-initial unique`` and run
with ``+verilator+rand+reset+2`` and ``+verilator+seed+1`` (``--seed``), so
every register and memory, and every X that the RTL assigns, starts at a
random value drawn from the seed. A run goes on after a failed assertion
(``+verilator+error+limit+100``), so that it still writes its coverage, and
any error in its log fails it. A run listed in ``dv/known_failures.txt`` as
``coverage-<run>`` is reported with its reason and does not fail ``make
coverage``, and its coverage is counted.

A two-state simulator sees no edge on a reset that starts low. A flop with an
asynchronous reset then keeps its random start value until its first clock
edge, although in hardware the reset level holds it from the start, and a
checker that watches the ports in reset fails at that edge. Testbenches
therefore assert their resets by an edge at time 0. Inside the design the same
holds for a flop reset through ``amv_reset_sync`` when the synchronizer's
output or input already starts low, which no testbench can change. The first
run with random initial state found the following:

============================  =======================================================
Run                           Finding
============================  =======================================================
``unit-asm_core``,            The testbench started with reset low and no edge. It
``unit-back_sub``,            now asserts reset by an edge at time 0, and the tests
``unit-warp_interp``,         pass in both simulators. ``unit-render_stage`` passes in
``unit-render_stage``,        the simulator, and in Verilator in its coverage form.
``unit-frame_sched``,         The scheduler tests got the same change.
``unit-frame_sched_inline``
``unit-panel_out``            A reset synchronizer of the clock-crossing FIFO starts
                              low, and the FIFO checker finds a side open in reset at
                              the first clock edge. The testbench now holds the
                              assertions off up to the first edge of both clocks,
                              and the run passes.
``unit-solve_stage``          The solve stage's unit reset synchronizer (input
                              ``rst_n & ~unit_clear``) starts with its input low, so
                              the assembly cores run from random values until the
                              first clock edge, where their checker fails. The
                              testbench now holds the assertions off up to that
                              edge, and the run passes.
============================  =======================================================

The figures count every line and every ``if``, ``else`` and ``case`` branch of
the RTL files in ``rtl/amv_m2m_top.f`` and ``rtl/amv_inline_top.f``. The
coverage points of the shipped builds' model are also merged once more with a
count of zero, so every line and branch of both builds counts even where no
run reaches it. RTL files outside both builds are listed in the report and not
counted.

``make coverage`` exits non-zero when any of these holds:

* lines or branches are below 90%
* a build, stimulus or run fails, or a run exceeds its wall-clock limit
  (600 s by default, ``--timeout``)
* the shipped builds were not run
* a file of a shipped build is reached by no run that passed
* a cover point of ``dv/coverage/cover_points.txt`` is never hit
* an exclusion has no reason or matches no coverage point
* a skipped run has no reason or does not exist

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line as a path,
an optional line range and the reason. They are only for code that no input
can reach. They are listed with their reasons under Files below 95 %.


Cover points
~~~~~~~~~~~~

Each corner case of the requirements is counted by a named cover property in
a bound checker. The coverage run sums its hits over every run and lists the
runs that hit it.

==========================================  =================================
Cover property                              Corner case
==========================================  =================================
``amv_ldlt_engine_checker.c_short_band``    A problem whose band is shorter
                                            than the 14-cycle scalar product
                                            factorized to the end
``amv_asm_core_checker.c_no_match``         A problem assembled with a match
                                            count of zero
``amv_scene_cut_checker.c_scene_cut``       A scene cut found
``amv_watchdog_checker.c_abort``            A solve aborted at its deadline
``amv_frame_sched_checker.c_trunc_resize``  A solve at a new view size right
                                            behind a truncated frame
``amv_warp_interp_checker.c_extrapolated``  A frame set up with a view factor
                                            below zero or above twice the
                                            baseline scale
==========================================  =================================

Figures
~~~~~~~

In the ``make ci`` run of a clean clone of commit 599c67f on 8 idle cores
(Continuous integration, Figures), ``make coverage`` passed all 37 of its runs
with the exclusions below, in 799 s of wall clock and 2,256 s of processor
time:

==============================  ===========================================
Figure                          Value
==============================  ===========================================
Lines of both shipped builds    9,733 of 9,808 (99.2 %)
Branches                        7,582 of 7,653 (99.1 %)
Cover points hit                6 of 6
Runs                            37 passed (11 in ``dv/coverage/skip.txt``)
Wall clock                      799 s
Processor time                  2,256 s
==============================  ===========================================

Before that run, ``make coverage COVERAGE_FLAGS="--jobs 2"`` was run under
``nice`` on the tree of commit aa894da on a machine shared with other work. It
ran 33 of its 35 runs to a pass, and the two render stage runs were stopped in
their ``-O1`` compile after about 1,585 s of processor time each, inside the
start-up file of their models. That file is now compiled at ``-O0`` (commit
5f2fa81), and the two runs took 412 s and 342 s when run again alone.

=============================================  ======  ==================================
Cover point                                    Hits    Runs
=============================================  ======  ==================================
``amv_ldlt_engine_checker.c_short_band``       34      ``unit-ldlt_engine`` (2),
                                                       ``unit-solve_stage`` (32)
``amv_asm_core_checker.c_no_match``            3       ``unit-asm_core`` (1),
                                                       ``unit-solve_stage`` (2)
``amv_scene_cut_checker.c_scene_cut``          11      ``unit-scene_cut``
``amv_watchdog_checker.c_abort``               17      ``unit-frame_sched`` (6),
                                                       ``unit-frame_sched_inline`` (11)
``amv_frame_sched_checker.c_trunc_resize``     1       ``unit-frame_sched``
``amv_warp_interp_checker.c_extrapolated``     9       ``unit-render_stage`` (3),
                                                       ``unit-warp_interp`` (6)
=============================================  ======  ==================================

The longest runs, with their wall clock from the start of their runner and
their processor time, build and stimulus included:

================================  ========  ==============  ==================================
Run                               Wall      Processor time  Note
================================  ========  ==============  ==================================
Shipped builds (``builds``)       586 s     552 s           238 MB of C++ compiled in parallel
``unit-render_stage_inline``      417 s     412 s           Run alone at ``-O1``, 67 s of it in
                                                            the simulation
``unit-render_stage``             346 s     342 s           Run alone at ``-O1``, 33 s of it in
                                                            the simulation
``unit-solve_stage``              329 s     309 s           ``-O0``
``unit-analysis_stage``           268 s     268 s           Coverage form, run alone at ``-O1``,
                                                            206 s of it in the simulation
``unit-window``                   106 s     148 s           ``-O0``, full stimulus
``unit-saliency``                 138 s     131 s           ``-O1``
29 other unit runs                4 s to    435 s in all
                                  57 s
================================  ========  ==============  ==================================

The analysis stage form was run alone with ``python3 dv/coverage/run.py --jobs 1
unit-analysis_stage`` on the tree of commit a2d4d18, under ``nice`` on the
shared machine. It simulated 4.2 M cycles in 206 s, inside half of the run
limit, where the unit test's 6.3 M cycles had not finished within ten minutes
at ``-O0``. The form also passes in the simulator (32 s).

Before its coverage form the solve stage's run simulated for 400 s of its run
limit of 600 s at ``-O0`` and ran over the limit on a loaded machine, and it
was built at ``-O1`` for that reason. Its form simulated for 176 s of
processor time at ``-O0`` when it was measured alone. The memory-to-memory
render form simulated for 312 s of processor time at ``-O0``, above half of
the limit, which is why both render stage runs take ``-O1``.

Files below 95 %
~~~~~~~~~~~~~~~~

The merged run above leaves these files of the shipped builds below 95 % of
their lines or branches. The unit run is the one whose testbench holds the
file.

======================================  ========  =========  =========================
File                                    Lines     Branches   Unit run
======================================  ========  =========  =========================
``rtl/top/amv_core.v``                  61.1 %    69.2 %     none (builds only)
``rtl/control/amv_config_check.v``      82.0 %    90.9 %     none
``rtl/render/amv_ewa_lattice.v``        89.1 %    85.1 %     ``unit-ewa_unit``
``rtl/control/amv_regs.v``              91.4 %    91.7 %     ``unit-ctrl_regs``
``rtl/common/amv_ram_1rw.v``            100 %     91.7 %     ``unit-ram_tiling``
``rtl/saliency/amv_fft.v``              95.8 %    91.7 %     ``unit-fft``
``rtl/assembly/amv_asm_feed_fetch.v``   98.8 %    94.1 %     ``unit-asm_feeder``
``rtl/input/amv_stream_in.v``           97.4 %    94.8 %     ``unit-stream_in``
======================================  ========  =========  =========================

Every window file (``amv_window``, its bank, port, queue, adder and sums) is
at 100 % of lines and branches.

The first three files had no unit test of their own. ``amv_core.v`` missed
both arms of its AXI error capture, because no run answered a burst with an
error at the port. ``amv_config_check.v`` missed the grid, lattice and panel
codes and the masks of N = 1, 6 and 7, and ``amv_ewa_lattice.v`` missed the
reduction of A and B below N and the N of zero. The error responses in the
register test of the shipped builds, ``unit-config_check`` and
``unit-ewa_lattice`` were added for them. The configuration check has since
grown by the anti-aliasing limit and two pipeline stages, from 50 to 104
lines. The three files were measured again with ``make coverage
COVERAGE_FLAGS="--jobs 2 builds unit-config_check unit-ewa_lattice
unit-frame_sched unit-frame_sched_inline unit-ewa_unit"`` on commit 24ec060,
under ``nice`` on a shared machine. The runner merged these six runs and no
other, so its totals are not those of the whole run:

======================================  ===================  ===================
File                                    Lines                Branches
======================================  ===================  ===================
``rtl/top/amv_core.v``                  18 of 18 (100 %)     13 of 13 (100 %)
``rtl/control/amv_config_check.v``      104 of 104 (100 %)   68 of 68 (100 %)
``rtl/render/amv_ewa_lattice.v``        55 of 55 (100 %)     47 of 47 (100 %)
======================================  ===================  ===================

Without its unit test, the configuration check reaches 95 of its 104 lines
(91.3 %) and 65 of its 68 branches in the shipped builds and both scheduler
tests, and the lattice tables 49 of 55 lines and 40 of 47 branches in the
shipped builds and ``unit-ewa_unit``. The shipped builds' run took 530 s of
processor time (483 s wall), 117 s of it in the simulation of about 47,000
core cycles, against 433 s for the register test alone on the same machine.
The bench stops the clocks of each build once its own test has ended. A first
form that kept the idle inline build clocked simulated for 350 s of processor
time. Both unit runs take 4 s each. The whole ``make coverage`` has not been
run on this tree.

The analysis stage and the features files were measured again after the
analysis stage form was added and the features test was given a stretch of
held records. The runner merged three runs for these figures, the shipped
builds, ``unit-features`` and ``unit-analysis_stage``, and none of the other
runs:

====================================  ===============  =================  ===========================
File                                  Lines            Branches           Run
====================================  ===============  =================  ===========================
``rtl/input/amv_analysis_stage.v``    117 of 117       102 of 104         ``unit-analysis_stage``
                                      (100 %)          (98.1 %)
``rtl/features/amv_features.v``       38 of 38         29 of 29 (100 %)   ``unit-features``
``rtl/features/amv_corner.v``         72 of 72         54 of 54 (100 %)   ``unit-features``
``rtl/features/amv_nms.v``            31 of 31         27 of 27 (100 %)   ``unit-features``
``rtl/features/amv_wh_desc.v``        66 of 66         38 of 38 (100 %)   ``unit-features``
``rtl/features/amv_tile_cap.v``       125 of 125       106 of 106         ``unit-features``
                                                       (100 %)
====================================  ===============  =================  ===========================

The branches that the features files missed were all the idle arm of a
pipeline enable (``if (en)``). The enable falls only when a tile-row buffer
of the tile cap is still waiting for emission as its next tile row starts, and
the records of the features test had always drained in time. The test now
holds its record output off for the first 100,000 cycles of the first frame,
checks that the pixel input stalls, and compares every record as before.
``amv_analysis_stage.v`` misses two ``else`` branches of its abort sequence.
No abort had to wait in its quiet state for a bin or map write, and no pixel
was waiting at the input as the post-abort wait ended.

These figures were taken on the tree of commit a2d4d18. ``python3
dv/coverage/run.py --jobs 1 unit-analysis_stage`` ran the analysis stage form,
and ``python3 dv/coverage/run.py --jobs 2 builds unit-features`` then ran the
other two into the same build folder and wrote the merged report.

``dv/coverage/exclusions.txt`` holds these exclusions, each of code that
runs only at elaboration:

=====================================  ===================================================
Excluded lines                         Reason
=====================================  ===================================================
``rtl/common/amv_ram_1r1w.v:22-109``   Constant functions that choose the macro tiling,
                                       called only in localparams
``rtl/common/amv_ram_1rw.v:19-92``     The same in the single-port wrapper
``rtl/common/amv_ram_tree.v:20-109``   Constant functions that shape the read tree,
                                       called only in localparams and generate loops
``rtl/solver/amv_pcs_dot.v:47-66``     Constant functions that size the adder tree
=====================================  ===================================================

Write arbiter test in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``unit-axi_wr_arb`` used to fail in Verilator on seeds 1 and 2 and pass in the
simulator. The fault was in the testbench. It was not a race, and the design
behaves the same in both simulators. The arbiter takes a client's first beat
in the cycle after the client's address (*Latencies* in ``doc/axi.rst``) and
presents it on ``m_w*`` one cycle later, whether or not ``m_awready`` has taken
the address by then. AXI allows write data ahead of its address, and in the
block the port guard takes write data only for addresses it has accepted. The
testbench's memory raised ``m_wready`` at random whatever its address queue
held. When a burst found the data path idle and ``m_awready`` stayed low for
two cycles, the memory took the beat before the address and reported write
data ahead of its address (cycle 54,210 of seed 1), and every later beat was
checked against the wrong burst. The data path is idle only at the start of a
phase that follows a drained system, so whether a seed meets the case depends
on the random sequence, which differs between the simulators.

The memory now raises ``m_wready`` only while it holds an accepted address
whose data is incomplete, as the port guard does. The test passes in Verilator
on seeds 1 to 4 and 6 and in the simulator on seeds 1 to 4. On seed 5 in
Verilator it fails its own stimulus check, because no unaligned illegal
request was taken behind an open burst.

Window test in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~

``unit-window`` passed in the simulator in about 8 s but never ended in
Verilator, where it was stopped after 820 s of processor time. The fault was
in the testbench, and the design behaves the same in both simulators. The
testbench waited for its four unit queues to drain with ``wait
(queues_empty())``. Verilator 5.052 evaluates a function call in a wait
condition once, when the wait starts, and does not evaluate it again when the
queues change, so the wait blocked for good behind the first queue that held
records (the rate part, after the two memory-to-memory frames), with the
queues empty and the window idle. The simulator evaluates the call again on
every change. The testbench now polls the queues at every rising clock edge,
and the test passes in both simulators with its full stimulus, in 7 s of
simulation at -O1 in Verilator.

Mutants
-------

The mutant check plants one-line faults in a copy of the RTL and runs the test
that should catch each of them. The 32 faults are listed in
``dv/mutants/mutants.tsv``. ``dv/mutants/draw.py`` drew the lines of M01 to M31
once with ``shuf`` from a fixed random source, over the files of each unit, half
of them in control logic and half in datapath logic. On each drawn line it
applies the first operator swap of a fixed list that matches (``==`` and
``!=``, ``&&`` and ``||``, ``>=`` and ``>``, ``+`` and ``-``, ``&`` and ``|``,
``1'b0`` and ``1'b1``, a dropped ``~`` or ``!``). M32 and M33 are written by
hand for the frame reader's error flag: M32 drops the flag of a failed frame
whose last pixel waits while the next frame starts, and M33 adds the error bit
of the next frame's first beat to a clean frame's flag. Neither changes the
flag when no frame starts before the done pulse. Both survive
``unit-frame_reader`` without its cases of a start at or after the entry of the
last pixel, and those cases kill both. A later draw only appends rows. A row
leaves the table only when its fault no longer builds or its line is gone, and
the file, line, old text and new text of a row are never edited.

==========  ==============================================================
Column      Holds
==========  ==============================================================
id          Row name from ``M01`` upward, never reused
unit        Unit that owns the line
kind        ``control`` or ``datapath``
file        RTL file
line        Line number when the row was drawn
old text    The line as drawn
new text    The line with the fault
test        Make target that must fail, or ``equiv-<id>`` for a proof
waiver      Reason why the fault may survive, empty when not waived
==========  ==============================================================

Running the check
~~~~~~~~~~~~~~~~~

You run every row with ``make mutants``, which runs as many rows at a time as
the machine has cores (``MUTANT_JOBS``), or a few rows with
``python3 dv/mutants/run.py --build build/mutants M19 M25``. For each row the
runner copies the tree into the build folder and replaces the line. When edits
above it have moved the line, the runner takes the copy of its old text nearest
to the recorded line number. It then lints the faulty copy with Verilator and
runs the row's test or proof.

==============  ==========================================================
Result          Meaning
==============  ==========================================================
``KILLED``      The test failed, as it must
``EQUIVALENT``  The row's equivalence proof passed
``WAIVED``      The test passed and the row carries a waiver
``SURVIVED``    The test passed and the row carries no waiver
``NOT PROVED``  The proof failed, was undecided, ended in an error or is
                missing
``NO BUILD``    The faulty copy does not lint
``LINE GONE``   The old text is no longer in the file, or two copies of it
                are equally near the recorded line
``TIMEOUT``     The test or proof ran longer than 15 minutes
==============  ==========================================================

``make mutants`` fails on any result other than ``KILLED``, ``EQUIVALENT`` and
``WAIVED``. At most two rows may be waived.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A fault that cannot change what a reader of the module sees is proved
equivalent instead of being tested. Its test column reads ``equiv-<id>``, and
``dv/mutants/equiv/<id>/`` holds a miter harness and ``<id>.sby``. The runner
writes the faulty module, renamed with the suffix ``_mutant``, into the row's
build folder. It then runs SymbiYosys from the harness folder with
``AMV_GOLD_RTL`` set to an unmodified copy of ``rtl/`` and ``AMV_MUTANT`` set to
that file, so no second copy of the RTL is committed. The harness drives the
original module and the mutant from the same inputs, holds reset in the first
cycle and asserts in every cycle that the outputs are equal. Only a finished
unbounded proof counts. A failed base case, an undecided induction or an error
reports ``NOT PROVED``.

A sequential proof needs a rule for registers without reset, whose power-up
value is not known. The proofs start them equal in both copies, because the
fault does not touch them. Bits that read past the end of a vector, which are
unknown in simulation, are taken as zero in both copies.

=====  ======================  ==============================================
Row    Engine                  Argument
=====  ======================  ==============================================
M01    ABC ``scorr -l``, then  The program-RAM write address resets to all
       ``pdr``                 ones. The program RAM takes the address only
                               with ``prog_wr_en``, which resets low and is
                               loaded in the same cycle as the address, so the
                               harness compares ``prog_wr_addr`` only while
                               ``prog_wr_en`` is high and every other output
                               always.
M04    ABC ``scorr -l``, then  The render-stage truncated flag resets to one.
       ``pdr``                 It is loaded at every slot start, before the
                               render stage is started. The render stage holds
                               its frame record from ``render_start`` to
                               ``render_done``, so the harness compares
                               ``render_frame`` in that span and every other
                               output always.
M19    smtbmc with Bitwuzla,   ``d_done`` is read only while the engine is
       k-induction at depth 2  busy, and a start clears it. The harness
                               asserts that every engine register is equal in
                               both copies, except ``d_done``, which must be
                               equal while busy. The lane store, dot product,
                               reciprocal, multiplier and record buffer are
                               replaced in both copies by one set of free
                               outputs, and the harness asserts that both
                               copies drive their inputs alike.
M25    ABC ``scorr -l``, then  Both arms of the maximum are equal when its
       ``pdr``                 operands are equal, so ``>`` and ``>=`` select
                               the same value. Latch correspondence merges the
                               two copies register by register.
=====  ======================  ==============================================

The ABC proofs start registers without reset at zero, and M19 starts them at
any value that is equal in both copies. Each proof was also run once against a
fault that does change an output (M01 with ``prog_wr_en`` reset high, M04 with
the truncated flag stuck at one, M19 with ``d_done`` set at start, M25 with
``<`` in the maximum), and none of those proofs passed.

Tests added for survivors
~~~~~~~~~~~~~~~~~~~~~~~~~

M22 (the assembly core's overflow flag never set) is killed by the
``overflow`` case of ``unit-asm_core``. Its inputs are scaled by 2^22 so that
products and sums pass 2^40. The test compares ``asm_overflow`` with the
reference model and checks that the next problem clears it.

M27 (early weights subtracted) was killed by the last frame of
``unit-window``. Six rows are retired, and then contributions below the retire
row, inside the window and 48 or more rows past it are sent. The early and late
sums and counts are compared with a scoreboard of the drop rule in
``doc/render.rst``. The explicit sizing of the window's weight sums later
removed the line of M27, so the row left the table and M31 was drawn from the
window's lines in its place. The same frame killed M31 (late count decremented)
and the fault of M27 on the rewritten line. The rebuild of the window for
four-record groups removed the line of that M31 in turn, so its row left the
table and a new M31 was drawn from the window's files: the retire credit of a
bank is given back at issue instead of taken. ``unit-window`` kills it: the
credits wrap after the first pixels, the retire stops, and the testbench's
watchdog ends the run.

M26 (the L1 cache's head pointer reset to all ones) was waived while the
cache addressed its entries only relative to the head, so that the fault
rotated the entries and changed no output. The rebuilt cache keeps its own
tail pointer, so with the fault its first eviction reads an entry that was
never written, and ``unit-l1_cache`` kills it.

Waivers
~~~~~~~

No row is waived.

Continuous integration
----------------------

``make ci`` is the test command that ``.ci/run`` runs. It starts six parts at
once: lint, elab, test, coverage, formal and mutants. Each part is one job of
``make -j``, and the runners of the tests, the coverage runs, the proofs and
the mutants take each further process from make's job server, so the six parts
together never run more than ``CI_JOBS`` processes (the number of cores by
default). Lint runs Verilator on the two builds as two jobs. A runner started
alone keeps to its own count instead: ``TEST_JOBS`` for ``make test``,
``FORMAL_JOBS`` (3) for ``make formal``, ``MUTANT_JOBS`` for ``make
mutants`` and ``--jobs`` in ``COVERAGE_FLAGS`` (4) for ``make coverage``. Under
``make -j`` each of them shares the job server in the same way.

The test and coverage runners start their longest items first, and the short
ones take the slots that come free. Each runner writes the wall and processor
time of every test or run into its build folder as it ends
(``build/test_times.txt`` and ``build/coverage/run_times.txt``), and the next
run starts its items in the order of those processor times. An item without a
record takes its time from the committed list (``LONG_TESTS`` in
``dv/run_tests.py`` and ``LONG_RUNS`` in ``dv/coverage/run.py``), and an item
in neither counts as short. A clean clone therefore runs in the committed
order, and you keep the committed lists current from the measured times. A
coverage run holds one slot from its stimulus to the end of its simulation.
The parallel compile of a large coverage model takes its further compile jobs
from the job server as they come free. A k-induction proof asks for two slots,
because sby runs its base case and its induction step at once, and takes the
second only when one is free.

Every line of a part is marked with the part's name, for example ``[test]
PASS unit-fft 2s wall 1s cpu``. A part that fails does not stop the others.
Each runner prints the end of the log of a failed test, coverage run or
proof. ``make ci`` fails once every part has ended, after a table of the
parts with their result, wall time and processor time. The processor time of
a part is the user and system time of every process that it waited for.

The specification's budget for ``make ci`` is 30 minutes of wall clock on 8
cores and about 180 processor-minutes, so that a 2-core machine ends in about
90 minutes. Make 4.4 or later passes its job server to every recipe. An older
make keeps it from the runners, which then run one process at a time and say
so.

Where the processor time goes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No test, coverage run, proof or mutant was removed or shortened to meet the
budget. The following was measured or read to find time spent twice:

* The simulator compiles each test's testbench anew. Its own ways of sharing
  one compiled image between tests do not take the random start state, so
  they are not used. The time of a short top-level test, given in
  ``tools/README.rst`` (Simulation), bounds what sharing could save at a few
  minutes over the 68 tests.
* Model renders are made once. Tests that share a render wait on one lock per
  render and read it from the cache. ``top-e2e_frames`` spent 166 s of
  processor time in its generator and ``top-e2e_axi_error`` 2 s after it,
  ``inline-delay_min`` 181 s and ``inline-early_end`` 3 s. The long tests are
  long in the simulator.
* The unit stimulus generators other than those of the two render stages take
  0.2 s to 10 s each (about 60 s in all, ``ldlt_engine`` the longest), and
  ``make coverage`` runs them again for its own runs. Sharing them was not worth a dependency between the two targets.
* The model tests take about a minute, 24 s of it in the saliency clip limit at
  512 x 288.
* Verilator takes about 56 s of processor time to lint each build. The two
  builds are linted as two jobs.

Measured times
~~~~~~~~~~~~~~

The last run of ``.ci/run`` was made on a clean clone of commit dcbce0c with
an empty home directory, on 8 cores that also ran two simulations of
``make inline-stream-full``. It installed its packages and ran ``make ci`` at
the default ``CI_JOBS`` of 8, which passed 73 tests, 24 proofs and the
mutants, with 99.5 % of lines, 99.3 % of branches and 6 of 6 cover points in
``make coverage``:

=====================  ======================
Target                 Commit dcbce0c
=====================  ======================
``make lint``          82 s, 77 s wall
``make elab``          9 s, 15 s wall
``make test``          3,268 s, 1,122 s wall
``make coverage``      2,683 s, 841 s wall
``make formal``        278 s, 300 s wall
``make mutants``       283 s, 330 s wall
``make ci`` in all     6,603 s (110 minutes),
                       1,122 s wall
=====================  ======================

The processor time grew by about 20 minutes against the runs below, mostly
from ``top-e2e_margin`` in ``make test`` and the error responses of the shipped
builds' register test in ``make coverage``. Spread over two cores, 110
processor-minutes take at least 55 minutes. A 2-core machine has not been
tried.

Before these changes ``.ci/run`` was run twice in a row on clean clones with an
empty home directory, on 8 cores with nothing else running on the machine, first on
commit 599c67f and then on commit d2543a4, which differs from it by the
documents and by the committed run times of the two runners (taken from the
first run). Each installed its packages and ran ``make ci`` at the default
``CI_JOBS`` of 8, which passed. The table gives the figures that ``make ci``
printed, processor time first.

=====================  ======================  ======================  ======================
Target                 Commit 599c67f          Commit d2543a4          Specification
=====================  ======================  ======================  ======================
``make lint``          72 s, 46 s wall         71 s, 49 s wall
``make elab``          9 s, 10 s wall          8 s, 10 s wall
``make test``          2,695 s, 656 s wall     2,542 s, 718 s wall
``make coverage``      2,256 s, 799 s wall     2,317 s, 536 s wall
``make formal``        228 s, 232 s wall       227 s, 266 s wall
``make mutants``       247 s, 173 s wall       248 s, 172 s wall
``make ci`` in all     5,507 s (91 minutes),   5,413 s (90 minutes),   about 180 minutes,
                       798 s wall              719 s wall              30 minutes wall on
                                                                       8 cores
=====================  ======================  ======================  ======================

The whole of ``.ci/run``, package installation included, took 800 s and
720 s of wall clock. ``make test`` or ``make coverage`` sets the end of
``make ci``, and the longest test, ``inline-delay_min`` (467 s wall, 604 s of processor time),
takes less than a third of the budget. Spread over two cores, 91
processor-minutes take at least 46 minutes. A 2-core machine has not been
tried.

Most of the time saved against the earlier runs came from binding the window
bank checker's copy of every RAM word only in the unit tests of the window and
the render stages (``top-e2e_frames`` took 351 s of processor time against
1,183 s on commit ef8e6d1). Earlier runs on commits 4f9cb6d, ef8e6d1,
face508 and de4bdf3 took 147, 203, 243 and 235 processor-minutes and 1,390 s
to 2,123 s of wall clock, with every top-level test binding that checker from
ef8e6d1 on.
