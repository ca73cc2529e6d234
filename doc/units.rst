Unit interfaces
===============

The core is a chain of units joined by valid/ready streams. A stream's valid
never depends on its ready, and once valid is high the payload holds until the
transfer. Record layouts are localparams in ``rtl/include/amv_if.vh``, and the
field names below are those of the include file. Every unit reads its frame's
register set from the frame context that the scheduler hands it with its start
pulse.

Streams
-------

=====================  ======================  ===============  =========================================
From                   To                      Record           Contents
=====================  ======================  ===============  =========================================
``amv_stream_in``,     ``amv_unpack``          32-bit pixel     {2'b0, R, G, B}, start of frame, end of
``amv_frame_reader``                                            line
``amv_scaler``         features, saliency,     ``AMV_APIX``     View, start of frame, end of line, 8-bit
                       Sobel                                    luma and 8-bit RGB at analysis size
``amv_features``       ``amv_matcher``         ``AMV_FEAT``     x, y (analysis pixels), corner score,
                                                                256-bit descriptor, view; left view first
                                                                per tile row, a marker after each view's
                                                                tile row
``amv_matcher``        ``amv_binner`` (x2)     ``AMV_MATCH``    Source and target position in view
                                                                pixels (u12.2), confidence, with mark and
                                                                last bits for progress markers
``amv_binner``         AXI write               bin word         One 256-bit word per vertex, column-major
``amv_grid_sample``    map store               ``AMV_MAP``      Saliency and edge samples per vertex and
                                                                view
``amv_asm_feeder``     ``amv_asm_core``        solver words     Data FIFO and configuration FIFO, as the
                                                                microcode specification gives them
``amv_asm_core``       ``amv_ldlt_engine``     ``AMV_ASM_COL``  Per vertex in column-major order: diagonal,
                                                                off-diagonals at offsets 1, h-1, h, h+1,
                                                                right-hand side
``amv_ldlt_engine``    ``amv_solver_mem``      L/y record       y_j then L(j+1..j+p, j), 112 solver
                                                                words, as 14 beats of 256 bits
``amv_solver_mem``     ``amv_back_sub``        L/y record       Records in reverse column order
``amv_back_sub``       ``amv_solver_mem``      warp word        Displacement per vertex, reverse order
``amv_warp_interp``    ``amv_ewa_unit`` (x4)   ``AMV_SPLAT``    Panel position (signed, 6 fraction bits),
                                                                Jacobian (signed, 12 fraction bits),
                                                                RGB, view, end-of-row token, source view
``amv_ewa_unit``       ``amv_l1_cache``        ``AMV_CONTRIB``  Subpixel column, panel row, integer
                                                                weight, weight times code, end-of-row
``amv_l1_cache``       ``amv_window``          ``AMV_ACC_REC``  Up to four merged contributions or
                                                                tokens a cycle, each with its frame tag
``amv_window``         ``amv_normalize``       sums             Weight and value sums of a retired row
``amv_normalize``      writer or panel FIFO    32-bit pixel     {2'b0, R, G, B}, start of frame, end of
                                                                line
=====================  ======================  ===============  =========================================

Stage control
-------------

The frame scheduler starts each stage of a slot with a one-cycle start pulse
and the frame's context, and the stage answers with a one-cycle done pulse. A
stage that has nothing to do in a slot (the solve in the first slot, the
analysis of a flush descriptor) is not started, and the slot does not wait for
it.

=====================  =================================================
Stage                  Units
=====================  =================================================
Analysis               input, features, matcher, binners, saliency,
                       edges, scene cut
Solve                  assembly, engines, backward substitution, solver
                       memory manager
Render                 warp fetch and interpolation, render units, L1
                       caches, window, normalization, frame writer
=====================  =================================================

Each start pulse comes with the frame's register set (``AMV_SET_W`` bits, shadow
word i at bits 32 i + 31 .. 32 i) and its frame record (``AMV_FRAME_W`` bits,
layout in ``amv_regs.vh``). The record holds the frame's descriptor, its frame
number, its bin set and its flags. Both stay stable until the stage's done
pulse. The solve also gets the warp slot it writes and the slot and validity of
the previous warp for the temporal term, and the render gets the warp slot it
reads and its validity (identity warp when clear). A done pulse from a stage
that was not started is an error.

The analysis reports two flags with its done pulse: ``truncated`` (the frame is
not solved) and ``scene cut``. The solve reports ``failed`` with its done pulse,
and its warp slot becomes complete only on a done pulse without ``failed``,
given after the last write response of all four problems.

A binner or the map sampler may write its set only while the scheduler's
``bin_start_allowed`` output is high. ``bin_set_busy`` has one bit per set and is
high while the solve that reads that set runs, until it ends or its abort has
drained, also after the slot has moved on.

In the inline build two stages may still run at the start of the next slot.
A solve that runs when the next start of frame waits is aborted by the
watchdog, and the slot ends without waiting for the drain. The next solve
starts only once the aborted one has drained, so its warp slot is chosen then
and the aborted solve's slot is free again, and the aborted solve's bin set
stays busy until then. A render whose input frame ended early
(``vin_frame_abort``) clears the window on its own, and the slot ends without
waiting for it. The next render starts once that render's done pulse has come,
with the set and record of its own frame, which the scheduler keeps for the
render until its next start. If the next frame also ends early before its
render has started, that render is not started at all. The bound checker
asserts that no solve or render starts while the one before it still runs.

Analysis stage
~~~~~~~~~~~~~~

``amv_analysis_stage`` runs one frame through ``amv_unpack``, ``amv_scaler``,
``amv_features``, ``amv_matcher``, the two binners, ``amv_scene_cut``, which
takes the scaler's thumbnail, and ``amv_saliency``. Its parameter ``INLINE``
selects the frame source. The memory-to-memory build reads the frame with the
frame reader's analysis engine (``amv_frame_fetch``), which starts the cycle
after the start pulse. The inline build takes the frame stream of
``amv_stream_in`` through a gate, described below. Either way there is one
instance of each unit. The saliency unit starts the cycle after the start
pulse, and the other units follow the stream. A start pulse while the stage is
busy is ignored. The stage pulses ``ana_done`` one cycle after the last of six
events: the end of the frame at its source (the fetch's done, or the stream
input's ``si_frame_end``), the scaler's done, the scene cut's ``cut_done``,
both binners' ``bin_done``, which come after the last write response of their
bin words, and the saliency unit's ``sal_done``, which comes after its last map
store write has been taken.

In the inline build the stream is broadcast to the analysis and the render,
and a pixel moves only when both take it. ``vid_ready`` is that joint ready and
``vid_accept`` is the stage's part of it. The stream carries only frames whose
analysis has started, because the scheduler has the stream input drop every
other frame at the port. The gate holds each start of frame until the start
pulse has arrived, which can be a cycle or two after the start of frame, lets
the frame pass to ``amv_unpack`` and closes at the next start of frame. Pixels
without start of frame that reach a closed gate are dropped.

The scaler's analysis stream is broadcast to the features unit and the
saliency unit, and a pixel leaves the scaler once both have taken it. Each
branch has a two-entry register slice, and a branch that has taken a pixel
while the other stalls is not offered it again. The saliency unit holds its
input back whenever its row ring is full and therefore paces the whole stream,
to about 0.92 M cycles per frame at 256x144 and 3.5 M at 512x288 (see
*Saliency and edges*). Neither branch waits for the other's output. Held bin
writes or held map writes can only slow the frame down, and the features
path, which needs far fewer cycles than the saliency unit, catches up once its
bin writes are released.

The saliency unit writes the maps of both views into the map set that equals
the frame's bin set (``AMV_FRAME_BIN_SET_BIT`` of the frame record). The
stage offers a new map write only while ``bin_start_allowed`` is high and
holds an offered write until it is taken, so the map store never holds one
off, and an abort never finds one waiting.

In the inline build an early start of frame aborts the frame, as described in
*Frame abort* in the analysis specification. The stage then pulses
``ana_done`` with ``ana_truncated`` set, without the six events.

``ana_truncated`` is set when the fetch met an error response, the stream
input flagged the frame truncated, or a binner got a write response other than
OKAY. ``ana_scene_cut`` is the detector's flag for
the frame, and ``ana_matches`` counts the matcher's ``match_count_inc`` pulses
for ``CNT_MATCHES``. All three hold from the done pulse until the next one.
A reset in mid-frame drops the frame without a done pulse, and
``map_wr_valid`` is low during the reset and in the first cycle after it.

=======================  =====  ====================  ===========================
Port                     Dir    Width                 Description
=======================  =====  ====================  ===========================
``clk``, ``rst_n``       in     1                     Core clock and reset
``ana_start``            in     1                     Start pulse
``ana_set``              in     ``AMV_SET_W``         The frame's register set
``ana_frame``            in     ``AMV_FRAME_W``       The frame record (input
                                                      address, stride, bin set)
``cfg_scratch``          in     40                    Scratch base
``bin_start_allowed``    in     1                     From the scheduler
``ana_done``             out    1                     Done pulse
``ana_truncated``        out    1                     Frame not to be solved
``ana_scene_cut``        out    1                     Scene cut
``ana_matches``          out    32                    Matches of the frame
``rd_ar*``, ``rd_r*``    \-     \-                    Read client
                                                      ``AMV_RID_ANALYSIS``
                                                      (``arvalid``, ``arready``,
                                                      ``araddr``, ``arlen``,
                                                      ``rvalid``, ``rdata``,
                                                      ``rresp``), memory-to-memory
                                                      build
``vid_valid``            in     1                     Frame stream, inline build
``vid_ready``            in     1                     Joint ready of the stream
``vid_accept``           out    1                     The stage takes the pixel
``vid_data``             in     32                    Pixel
``vid_sof``              in     1                     Start of frame
``vid_eol``              in     1                     End of line
``vid_frame_end``        in     1                     ``si_frame_end``
``vid_truncated``        in     1                     ``si_truncated``
``vid_frame_abort``      in     1                     ``si_frame_abort``
``binl_*``, ``binr_*``   \-     \-                    Write clients
                                                      ``AMV_WID_BINNER_L`` and
                                                      ``AMV_WID_BINNER_R``, as
                                                      the binner's ports
``map_wr_valid``         out    1                     Map store write
``map_wr_ready``         in     1                     Write taken
``map_wr_set``           out    1                     The frame's bin set
``map_wr_view``          out    1                     View, 0 for left
``map_wr_vertex``        out    ``AMV_VERTEX_W``      Vertex c h + r
``map_wr_saliency``      out    ``AMV_MAP_W``         Saliency sample, u0.16
``map_wr_edge``          out    ``AMV_MAP_W``         Edge sample, u0.16
=======================  =====  ====================  ===========================

Solve abort
~~~~~~~~~~~

The watchdog raises ``solve_abort_req`` at the solve's deadline and holds it.
The solve then issues no new AXI request, waits for every transaction it has
outstanding, and answers with a one-cycle ``solve_abort_ack``. A solve answers
with exactly one of ``solve_done`` and ``solve_abort_ack``, so a solve that
finishes before it acknowledges ends with its done pulse and counts as
complete. The watchdog reports the drained abort to the scheduler and to the
registers (``DEADLINE`` and ``CNT_DEADLINE``) in the cycle after the
acknowledgement, and the warp slot the solve was writing stays incomplete.

======================================  ===========================================
Timing                                  Cycle
======================================  ===========================================
Abort at the budget                     ``WDOG_BUDGET`` cycles after the cycle of
                                        the start pulse
Abort at the next solve                 The cycle after ``solve_next_ready`` is
                                        first high
Deadline report                         The cycle after ``solve_abort_ack``
======================================  ===========================================

AXI clients
-----------

Each client owns one AXI ID (``amv_axi.vh``) and a request port on the read
or write arbiter. A client requests a read only when its buffer can take the
whole burst, and a write only when the whole burst is ready.

Constraint assembly feeder
--------------------------

The feeder (``amv_asm_feeder``) fills the configuration and data FIFOs of both
assembly cores and starts their programs. Core 0 gets problems 0 and 1 of the
left view and core 1 problems 2 and 3 of the right view. The words are those of
*Constraint assembly microcode*, bit for bit.

When you pulse ``feed_start`` with the frame's register set and record, the
feeder takes the grid size, ``GRID_RECIP``, the lambda and anchor words, the
scene-cut flag and the bin set, together with the previous warp slot and its
validity. It then reads each view's bin set three times in column-major order:
once to count the usable matches (``npts``), once for the x problem and once
for the y problem. When the previous warp is valid it reads problems 0 to 3 of
that slot for the temporal term, ``ceil(h / 8)`` beats per column. When it is
not valid, ``gk`` is zero and no warp read is made, so a warp of another grid
or view size is never read. Saliency and edge samples come from the map store
set that matches the bin set. Each core's stream reads them ahead of its
vertices, both problems in one walk, into an 8-entry queue, which covers the
store's 5-cycle latency. ``make unit-asm_feed_cap`` gives 96 cycles per vertex
at the four-point cap with the staged store, as before it.

Both cores share one word datapath that produces one word per cycle, so each
core can receive a word every second cycle. A vertex at the four-point cap has
24 data words, which leaves the feeder well ahead of the core's 95 cycles per
vertex. Reads are issued only when the stream's buffer has room for the whole
burst (32 beats for bins, 16 for warp words), and bursts stop at 4 KB pages
and at the end of a warp column.

The feeder pulses ``asm_start`` of a core when that core's problem words have
begun and the core has ended its previous problem, and holds ``asm_grid_rows``
at h. ``feed_done`` is pulsed after both cores have reported ``asm_done`` for
their second problem.

While ``feed_abort`` is high the feeder issues no read, lets its outstanding
bursts return, and discards everything it holds, including words not yet taken
by the cores. It then pulses ``feed_abort_ack`` and is idle. An abort does not
reach the cores, so you must reset them before their next problem.

============================  =====  ==================================================
Port                          Dir    Description
============================  =====  ==================================================
``feed_start``                in     Start a solve's assembly (pulse, while idle)
``feed_set``                  in     Register set of the frame, held until the end
``feed_frame``                in     Frame record (scene cut, bin set)
``feed_prev_slot``            in     Warp slot of the previous warp
``feed_prev_valid``           in     Previous warp present and of the same size
``feed_scratch_base``         in     Scratch base address
``feed_abort``                in     Stop and drain (level)
``feed_abort_ack``            out    Drained after an abort (pulse)
``feed_done``                 out    Both cores have finished both problems (pulse)
``feed_busy``                 out    A solve or a drain is in progress
``bin_ar*``, ``bin_r*``       \-     Read client ``AMV_RID_FEED_BINS``
``warp_ar*``, ``warp_r*``     \-     Read client ``AMV_RID_FEED_WARP``
``map_rd_*``                  \-     Map store read port, one vertex per view
``asm_start``                 out    Program start per core (pulse)
``asm_grid_rows``             out    h
``asm_done``                  in     Program end per core (pulse)
``cfg_*``, ``data_*``         \-     Configuration and data FIFO streams per core
============================  =====  ==================================================

Map store
---------

The map store (``amv_map_store``) keeps the saliency and edge samples of both
views in two sets. A sample pair is 32 bits, {edge, saliency}, and each 64-bit
word holds the pairs of two consecutive vertices, so every macro bit is used.
Vertex n lies in word n >> 1 of its bank, in the low half when n is even.

==========  ====================================================
Bits        Field
==========  ====================================================
63:48       Edge sample of vertex 2k + 1, u0.16
47:32       Saliency sample of vertex 2k + 1, u0.16
31:16       Edge sample of vertex 2k, u0.16
15:0        Saliency sample of vertex 2k, u0.16
==========  ====================================================

There is one bank per set and view, of 10,368 words, built with the staged
wrapper ``amv_ram_tree`` (see *Synthesis and timing*, *Staged RAM*). A bank
has 11 groups of 1,024 words, the last one of 128 words, so it takes 162
fakeregfile_64x64 macros and the store 648. Two fan-out levels and two merge
levels (``AMV_MAP_LEVELS`` = 2, ``AMV_MAP_GROUP_DEPTH`` = 1,024) give a read
latency of 5 cycles (``AMV_MAP_READ_LATENCY``).

The grid sampler writes one sample pair at a time through a valid/ready port
with the set, view and vertex index. The store takes the pair into a register
slice and merges it into its word: it reads the bank, puts the pair into its
half in the cycle the word returns and issues the write one cycle later. A
pair whose word is still in that 7-cycle loop waits in the slice until the
earlier write has issued. That happens only on grids of 6 columns or fewer,
where the sampler writes the two vertices of a word fewer than 7 pairs apart.
``map_wr_ready`` is low while ``map_set_busy`` marks the addressed set as read
by a running solve, so the sampler waits, and it is low during a reset and in
the first cycle after one. A merge and a solve read share the bank's read port
and never meet, because a solve reads only a busy set and the sampler writes
only a free one. A merge also gives way to a solve read of its own bank.

The feeder reads one vertex of each view per cycle from one set.
``map_rd_valid`` marks the sample pair 5 cycles after ``map_rd_en``.

====================  =====  =====  ===========================================
Port                  Dir    Width  Description
====================  =====  =====  ===========================================
``map_set_busy``      in     2      Set read by a running solve, one bit a set
``map_wr_valid``      in     1      Sample pair valid
``map_wr_ready``      out    1      Sample pair taken
``map_wr_set``        in     1      Set
``map_wr_view``       in     1      View, 0 for left
``map_wr_vertex``     in     15     Vertex c h + r
``map_wr_saliency``   in     16     Saliency sample, u0.16
``map_wr_edge``       in     16     Edge sample, u0.16
``map_rd_en``         in     2      Read, one bit a view
``map_rd_set``        in     1      Set read
``map_rd_vertex``     in     30     Vertex of each view, view 0 in bits 14:0
``map_rd_valid``      out    2      Sample pair returned, one bit a view, 5
                                    cycles after ``map_rd_en``
``map_rd_data``       out    64     {edge, saliency} of each view, view 0 in
                                    bits 31:0
====================  =====  =====  ===========================================
