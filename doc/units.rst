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
``amv_l1_cache``       ``amv_window``          ``AMV_CONTRIB``  Merged contributions, end-of-row tokens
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
drained.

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
