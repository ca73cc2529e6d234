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

===================  ======================  ===============  =========================================
From                 To                      Record           Contents
===================  ======================  ===============  =========================================
``amv_stream_in``,   ``amv_unpack``          32-bit pixel     {2'b0, R, G, B}, start of frame, end of
``amv_frame_reader``                                          line
``amv_scaler``       features, saliency,     ``AMV_APIX``     View, start of frame, end of line, 8-bit
                     Sobel                                    luma and 8-bit RGB at analysis size
``amv_wh_desc``      ``amv_matcher``         ``AMV_FEAT``     x, y (analysis pixels), corner score,
                                                              256-bit descriptor; left view first per
                                                              tile row
``amv_matcher``      ``amv_binner`` (x2)     ``AMV_MATCH``    Source and target position in view
                                                              pixels (u12.2), confidence
``amv_binner``       AXI write               bin word         One 256-bit word per vertex, column-major
``amv_grid_sample``  map store               ``AMV_MAP``      Saliency and edge samples per vertex and
                                                              view
``amv_asm_feeder``   ``amv_asm_core``        solver words     Data FIFO and configuration FIFO, as the
                                                              microcode specification gives them
``amv_asm_core``     ``amv_ldlt_engine``     ``AMV_ASM_COL``  Per vertex in column-major order: diagonal,
                                                              off-diagonals at offsets 1, h-1, h, h+1,
                                                              right-hand side
``amv_ldlt_engine``  ``amv_solver_mem``      L/y record       y_j then L(j+1..j+p, j), 112 solver
                                                              words, as 14 beats of 256 bits
``amv_solver_mem``   ``amv_back_sub``        L/y record       Records in reverse column order
``amv_back_sub``     ``amv_solver_mem``      warp word        Displacement per vertex, reverse order
``amv_warp_interp``  ``amv_ewa_unit`` (x4)   ``AMV_SPLAT``    Panel position (signed, 6 fraction bits),
                                                              Jacobian (signed, 12 fraction bits),
                                                              RGB, view, end-of-row token, source view
``amv_ewa_unit``     ``amv_l1_cache``        ``AMV_CONTRIB``  Subpixel column, panel row, integer
                                                              weight, weight times code, end-of-row
``amv_l1_cache``     ``amv_window``          ``AMV_CONTRIB``  Merged contributions, end-of-row tokens
``amv_window``       ``amv_normalize``       sums             Weight and value sums of a retired row
``amv_normalize``    writer or panel FIFO    32-bit pixel     {2'b0, R, G, B}, start of frame, end of
                                                              line
===================  ======================  ===============  =========================================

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

AXI clients
-----------

Each client owns one AXI ID (``amv_axi.vh``) and a request port on the read
or write arbiter. A client requests a read only when its buffer can take the
whole burst, and a write only when the whole burst is ready.
