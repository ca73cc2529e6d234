Panel output
============

``amv_panel_out`` closes the render path of the inline build. It takes the
normalized pixels from the normalizer on the core clock, crosses them into the
panel clock through ``amv_async_fifo`` and drives the ``vout_*`` stream. It
also paces the window's retire with ``win_retire_grant``, drops output after a
panel reset until a new frame begins, and counts panel underruns for
``CNT_UNDERRUN``. The module sits beside the core in ``amv_inline_top``, and
its core side runs on the core's synchronized reset.

Retire pacing
-------------

Output start of frame follows input start of frame by ``OUT_DELAY[5:0]``
input lines. The pacing counts the lines of the frame stream (the stream that
``amv_stream_in`` forms) from its start of frame, and each line after the
delay allows ``PANEL_STEP[31:16]`` more panel rows. With L lines received and
a delay of D lines, row R may be granted when::

   L >= D  and  R x 4096 < (L - D + 1) x PANEL_STEP[31:16]

Once the last line of the frame (``IN_SIZE[26:16]``) has arrived, the pacing
goes on as if lines kept arriving, one every L cycles, where L is the length
of the frame's last line from the end of the line before it (at most 65,535
cycles). The last rows of the frame therefore leave at the rate of the others,
and are not granted ahead of the render of the last source rows. At the step
that counts ``IN_SIZE[26:16]`` + D - 1 lines, which allows the rows up to the
nominal row below the last source row, every row up to ``PANEL_SIZE[27:16]``
is allowed. A panel taller than the image (more rows than
``PANEL_STEP[31:16]`` x ``IN_SIZE[26:16]`` / 4096) thus sends its rows below
the image as fast as the sink takes them, instead of one step a line period,
which would end the output frame after the next input start of frame and hold
that start of frame at the input. The vertical blanking of the input must be
at least D - 1 line periods long, plus the time in which the sink takes the
rows below the image.

Only one granted row at a time is kept between the window and the FIFO. The
next grant waits until the end-of-line pixel of the previous row has been
written to the FIFO or discarded. A row therefore starts its retire only when
the output is ready for it, and contributions to the rows behind it still
count. The grant is a one-cycle pulse, one cycle after the decision, and never
in the cycle after ``po_frame_start``. A frame start clears the line count,
the grant count and the open row.

A grant is not enough on its own. The window retires a granted row only once
every render unit has passed the last source row that can reach it, and the
row waits meanwhile, counted in ``CNT_OUT_WAIT``. The grant rule therefore
paces the output, and the window's token rule keeps late contributions out
even with a sink that is always ready. You keep ``OUT_DELAY`` within the range
that the configuration check accepts, so that a render at full rate never
makes a granted row wait.

When an input frame ends early, the render stage passes no further grant to
the window, and the open row is closed by the next input start of frame. The
output frame then ends after the rows already retired.

Clock crossing and output
-------------------------

A pixel enters the FIFO as {start of frame, end of line, R, G, B} and leaves
it into a register slice on the panel clock, so ``vout_*`` come from flops.
``vout_tdata`` bits 31:30 are zero, ``vout_tuser`` marks the first pixel of a
frame and ``vout_tlast`` the last pixel of a line. The FIFO holds 16 words
(``FIFO_ADDR_W`` = 4). A word written on the core clock reaches ``vout_tvalid``
after four or five panel clock edges.

The core clock is faster than the panel clock, so a normalizer that delivers
a pixel every core cycle keeps the FIFO full and the panel never waits inside
a line.

Panel reset alone
-----------------

The panel reset empties the FIFO on both sides, and ``vout_tvalid`` stays low
during the reset. The reset must fall at an edge of ``panel_clk``, as the
inline top's synchronizer asserts it, because the underrun count, which the
panel reset does not clear, takes its step from ``vout_tvalid`` and the line
state, which it does. The core side sees the reset through a synchronizer that
asserts at once, so a reset of a single panel cycle is also caught, and from
then on it discards every pixel the normalizer offers, one a cycle, and
increments ``CNT_OUT_DISCARD`` for each. A pixel that was waiting on the FIFO
is withdrawn and discarded, because the FIFO would otherwise deliver it after
the reset.

The next input start of frame arms the core side. Output resumes with the
output start of frame of that frame, which passes into the FIFO when the panel
is out of reset by then. If the panel is still in reset at that point, that
frame is discarded as well and the next input start of frame arms again. A
panel reset that comes again before the output start of frame cancels the arm.

Pixels that were in the FIFO or the output register when the reset came, and
the few written while the reset crossed to the core clock, are lost without
being counted. The unit test bounds them by the FIFO depth plus 8.

Core reset alone
----------------

The core reset resets the core side, including the counters, and empties the
FIFO through its reset handshake. As the FIFO specifies, a word already
presented on the panel side is held until the sink takes it, and words that
the panel side takes from the FIFO before its ``rd_valid`` falls (*AXI master
and clock crossing*, Resets) still leave through the output register. The
core side starts in discard, so output begins with the first frame that starts
after the reset. In practice nothing is discarded, because the window has
nothing to retire before that frame.

Underrun count
--------------

A panel cycle counts as an underrun when the panel is inside a line and
``vout_tvalid`` is low. The panel is inside a line from a transfer without
``vout_tlast`` up to the transfer with it. Either reset ends the line, and
lines count again only from the next transfer with ``vout_tuser``. Words of a
cut line that leave after a reset therefore add no underruns.

The panel side keeps a 4-bit Gray count, which the core side reads through
three flops and turns into one ``po_underrun_inc`` pulse per counted cycle.
The panel count is cleared by the core reset only, so a panel reset loses no
count. Counts made in the last few cycles before a core reset are lost, which
is harmless because the core reset clears ``CNT_UNDERRUN``. Each pulse also
sets ``IRQ_STATUS.UNDERRUN``.

Ports
-----

=====================  =====  =====  ============================================
Port                   Dir    Width  Description
=====================  =====  =====  ============================================
``clk``                in     1      Core clock
``rst_n``              in     1      Core reset, asserted and released at
                                     edges of ``clk``
``panel_clk``          in     1      Panel clock
``panel_rst_n``        in     1      Panel reset, asserted and released at
                                     edges of ``panel_clk``
``cfg_out_delay``      in     6      ``OUT_DELAY[5:0]`` of the rendered frame
``cfg_step_y``         in     16     ``PANEL_STEP[31:16]``, u4.12
``cfg_panel_h``        in     12     ``PANEL_SIZE[27:16]``
``cfg_view_h``         in     11     ``IN_SIZE[26:16]``
``po_frame_start``     in     1      Frame stream start of frame taken (pulse)
``po_line_end``        in     1      Frame stream end of line taken (pulse)
``po_retire_grant``    out    1      One more row may retire (pulse)
``po_in_valid``        in     1      Normalized pixel valid
``po_in_ready``        out    1      Normalized pixel taken, low in core reset
``po_in_data``         in     32     {2'b0, R, G, B}
``po_in_sof``          in     1      First pixel of the output frame
``po_in_eol``          in     1      Last pixel of a row
``po_discard_inc``     out    1      One pixel discarded (pulse)
``po_underrun_inc``    out    1      One underrun cycle counted (pulse)
``vout_*``             \-     \-     Panel stream, as in the interface
                                     specification
=====================  =====  =====  ============================================

The configuration inputs must hold through the frame. In the inline top they
come from the render set of the frame.

Verification
------------

The unit test (``make unit-panel_out``) runs the core clock at 600 MHz and the panel clock
at 594 MHz with a 24x16 panel, 8 input lines a frame, a delay of 2 lines and a
step of 2.0. A window model in the testbench answers each grant with one row
of pixels whose values follow from frame, row and column. A scoreboard
checks every output pixel and its flags, the grant rule above, the discard
window and the underrun count, which it forms from the panel port alone.

=========================================  =======================================
Phase                                      Result (seed 1)
=========================================  =======================================
Always-ready sink, full-rate source        3 frames exact, no underrun
Always-ready sink, source at 45 %          3 frames exact, 1632 underruns matched
Random sink at 60 %, source at 60 %        3 frames exact, underruns matched
Panel reset of 7 cycles in mid-frame       248 discarded, 14 lost, next frame
                                           exact
Panel reset across a frame start           527 discarded, resumes one frame
                                           later
Panel reset of 1 cycle, slow source        163 discarded, 3 lost, underruns
                                           matched across the reset
Core reset in mid-frame, frame start in    Stale words within the limit, then
its first cycle                            the new frame exact, nothing
                                           discarded
Core reset while the sink stalls           New frame exact, nothing discarded
=========================================  =======================================

The top-level tests of ``tb_inline`` are listed in ``dv/tb/tests_inline.txt``.
