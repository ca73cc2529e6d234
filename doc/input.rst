Input unit and frame writer
===========================

The input unit turns the incoming stereo frame into three streams: the
analysis image of both views for the features, saliency and Sobel units, a
luma thumbnail with one sample per grid vertex for the scene-cut detector, and
in the memory-to-memory (m2m) build the texture rows for the render path. Its
modules are the stream input ``amv_stream_in`` (inline build) or the frame
reader ``amv_frame_reader`` (m2m build), then ``amv_unpack`` and
``amv_scaler``. The frame writer ``amv_frame_writer`` closes the render path of
the m2m build by writing the normalized panel frame to DRAM.

Every rule on this page is exact integer arithmetic, and the reference model
follows it bit for bit. In the formulas ``>>`` is a shift to the right of a
non-negative number, and ``min``, ``max`` and ``clamp(v, lo, hi)`` act on
integers.

Frame stream
------------

Both front ends deliver the frame in one form, the frame stream, so that
``amv_unpack`` sees the same thing in both builds. With W and H the view width
and height from ``IN_SIZE`` (the view as stored in the frame), the frame
stream has H lines. Line y holds the W pixels of left view row y followed by
the W pixels of right view row y, so every line has 2W pixels. A pixel is the
32-bit word {2'b0, R[9:0], G[9:0], B[9:0]}. Start of frame is set on the first
pixel of line 0 and end of line on the last pixel of every line. The frame
stream is always complete: the front end crops, pads or reorders whatever it
receives.

``IN_FORMAT[1]`` (half resolution) changes nothing in the input unit, because
``IN_SIZE`` already gives the view as it is stored. You account for the halved
axis in ``ANA_STEP``, ``GRID_*`` and ``PANEL_STEP``. For example a
side-by-side half-resolution frame of 320x180 pixels has W = 160 and H = 180.

Frame reader
------------

The frame reader has two independent read engines on two AXI read clients.
Each engine reads one frame in the order of the frame stream and hands out its
pixels on a valid/ready stream.

==========  ======================  ==============================================
Engine      AXI ID                  Reads
==========  ======================  ==============================================
Analysis    ``AMV_RID_ANALYSIS``    Frame n, the frame of the slot, for
                                    ``amv_unpack``
Texture     ``AMV_RID_TEXTURE``     Frame n-2, the frame being rendered, for the
                                    warp interpolation
==========  ======================  ==============================================

Addressing
~~~~~~~~~~

Each engine takes its frame's input address A (``DESC_IN_HI``,
``DESC_IN_LO``), line stride S in bytes (``DESC_IN_STRIDE``), view size and
packing with its start pulse. Bits 4:0 of A and S are taken as zero, so every
line starts on a 32-byte beat. Pixel k of a memory line lies at byte 4k of
that line. Line y of the frame stream is read as follows:

==============  ================================  ==============================
Packing         Memory line(s)                    Pixels
==============  ================================  ==============================
Side-by-side    A + y S                           2W pixels from pixel 0
Top/bottom      A + y S, then A + (H + y) S       W pixels from pixel 0 of each
==============  ================================  ==============================

A top/bottom engine spends H cycles after its start pulse forming A + H S by
repeated addition, then starts to read.

Bursts
~~~~~~

Each memory segment of the table above (one per line side-by-side, two
top/bottom) is read from its first beat in INCR bursts of 32-byte beats. A
segment of n pixels has ceil(n / 8) beats, and the unused pixels of its last
beat are dropped. A burst starting at address a is

   len = min(16, beats left in the segment, 128 - a[11:5])

beats long, so it never crosses a 4 KB page. An engine has a buffer of 32
beats and issues a burst only when the buffer has room for every beat of it
and of all its bursts still outstanding. Read data is therefore never held,
and neither engine blocks another client. Bursts of one engine are issued in
address order of the frame stream.

Errors
~~~~~~

A beat whose response is SLVERR or DECERR delivers its pixels as zero. The
analysis engine then reports the frame as truncated with its done pulse, and
the control unit records the AXI error from the response itself. The texture
engine raises ``tex_error`` with its done pulse instead, and the frame is
rendered with the zero pixels. Each flag is high only in the cycle of the done
pulse and tells of the beats of the frame that the pulse ends, also when the
next frame has already started.

Each engine pulses its done output when the last pixel of its frame has been
taken at its output. A start pulse while the engine is busy is ignored. An
engine is busy from its start pulse until its last pixel has entered its output
register, so a start in the cycle of its done pulse is taken.

Stream input
------------

``amv_stream_in`` is the AXI4-Stream slave of the inline build. It takes one
pixel a cycle and forms the frame stream of side-by-side input, checking each
line against 2W pixels and each frame against H lines. W and H are sampled
from the configuration inputs when the start of frame is taken.

A two-word register slice sits between the port and the unit's logic, so
``vin_tready`` comes from a flop and no input reaches it through logic. When
the logic stops taking pixels, the port still takes the pixel that the logic
waits on and one more, and ``vin_tready`` falls in the cycle after the second
one. In the rest of this section a pixel that is "not taken" or a ``tready``
that is "low" refers to the logic behind the slice.

A frame starts with a pixel that has ``tuser`` set, and only while
``si_frame_allow`` is high. Otherwise that pixel waits. While it waits between
frames ``si_sof_wait`` is high, so that the scheduler can start the frame's slot
and take the new register set before it lets the frame in. ``si_frame_keep``,
sampled with the start of frame, says whether the frame enters the frame
stream. A frame that is not kept is taken and dropped at the port up to the
next ``tuser``, with no check, padding or flag. A line ends with the pixel that
has ``tlast`` set, and the frame ends with the last pixel of line H - 1. Between
frames (after reset, or after the last line of a frame) pixels without
``tuser`` are taken and discarded.

The checks below correct the frame stream and flag the frame as truncated.
A truncated frame is reported with ``si_truncated`` on its ``si_frame_end``
pulse, and a frame that ends early with ``si_frame_abort`` in its place.

==============================  ===============================================
Case                            Action
==============================  ===============================================
Line too long (no ``tlast`` on  Pixel 2W - 1 leaves with end of line. Further
pixel 2W - 1)                   pixels are taken and dropped up to and
                                including the next ``tlast``.
Line too short (``tlast``       That pixel leaves without end of line, and zero
before pixel 2W - 1)            pixels (32'h0) pad the line to 2W, the last
                                with end of line. ``tready`` is low meanwhile.
Early start of frame            The pixel with ``tuser`` is not taken, and
(``tuser`` inside a frame)      ``si_frame_abort`` pulses for one cycle. The
                                frame ends where it is, with no padding and
                                no ``si_frame_end``. The waiting pixel starts
                                the next frame as soon as
                                ``si_frame_allow`` lets it in.
Late start of frame (a pixel    The pixel is dropped, as are all pixels up to
without ``tuser`` after the     the next ``tuser``, and the next frame is
last line of a frame)           flagged truncated.
==============================  ===============================================

``si_frame_abort`` comes in the cycle after the early start of frame reaches
the logic, so that the render and the analysis stop at once. The analysis
aborts the ended frame, which is flagged truncated and never solved. The
pixel with ``tuser`` then waits at ``si_sof_wait`` like any start of frame,
until the scheduler has started the next slot (see *Frame abort* in the
analysis specification).

Pixels discarded before the first start of frame after a reset flag nothing.
A line that is both short and ends a frame early is one truncation. A line
that is long and then meets an early start of frame is cropped and then ends
the frame early.

``vin_tready`` is low during a core reset and in the first cycle after it, and
rises at the clock edge that ends that cycle. A pixel offered in the first
cycle after the reset is therefore taken in the second. A reset in mid-frame
drops the frame and empties the slice, and the unit waits for the next start
of frame.

Unpacking
---------

``amv_unpack`` counts the frame stream and tags every pixel with its view and
its coordinates in that view: pixel p of line y (p = 0 .. 2W - 1) is pixel
x = p of the left view when p < W, and x = p - W of the right view otherwise,
in row y. The record toward the scaler is:

============  ======  ===============================================
Field         Bits    Contents
============  ======  ===============================================
pixel         29:0    {R, G, B}, 10 bits each
x             40:30   Column in the view
y             51:41   Row in the view
view          52      0 left, 1 right
sof           53      Pixel 0 of the frame
============  ======  ===============================================

The unit restarts its counters at each start of frame and otherwise trusts W
from ``IN_SIZE``.

Analysis image
--------------

The scaler resamples each view to the analysis image of AW x AH pixels,
512 x 288, or 256 x 144 when ``IN_FORMAT[2]`` is set, by bilinear
interpolation at the analysis pixel centres. With sx = ``ANA_STEP[15:0]`` and
sy = ``ANA_STEP[31:16]`` (view pixels per analysis pixel, u4.12), analysis
column a and line b sample the view at the positions, in view pixels with 12
fraction bits::

   X(a) = clamp((((2a + 1) sx) >> 1) - 2048, 0, 4096 (W - 1))
   Y(b) = clamp((((2b + 1) sy) >> 1) - 2048, 0, 4096 (H - 1))

which places the centre of analysis pixel a at view position (a + 0.5) sx - 0.5,
as the matcher assumes. Each position splits into an integer part and an
8-bit fraction::

   i = X(a) >> 12     f = (X(a) >> 4) & 255
   j = Y(b) >> 12     g = (Y(b) >> 4) & 255

For every channel c of view v, with P(x, y) the 10-bit input value, the
horizontal pass gives a 14-bit value with 4 fraction bits, and the vertical
pass the 8-bit output::

   Hc(a, y) = (P(i, y) (256 - f) + P(min(i + 1, W - 1), y) f + 8) >> 4
   Vc(a, b) = Hc(a, j) (256 - g) + Hc(a, min(j + 1, H - 1)) g
   out_c(a, b) = min((Vc(a, b) + 8192) >> 14, 255)

The clamp is needed because 1023 rounds up to 256. The 8-bit luma is formed
from the 8-bit channels with the BT.601 weights::

   luma = (77 R8 + 150 G8 + 29 B8 + 128) >> 8

Analysis stream
~~~~~~~~~~~~~~~

The scaler emits ``AMV_APIX`` records: 8-bit B, G and R at bits 7:0, 15:8 and
23:16, luma at bits 31:24, start of frame, end of line and view. Lines
alternate between the views: left line b, then right line b, for b = 0 to
AH - 1, each line from a = 0 to AW - 1. The first pixel of line 0 of each view
carries start of frame and the last pixel of every line carries end of line.

Rate
~~~~

The scaler takes one pixel a cycle as long as the analysis image is no wider
and no taller than the view. Each analysis line pair leaves at one pixel a
cycle once view rows j and min(j + 1, H - 1) of both views have arrived, so a
smaller view, or backpressure on the analysis stream, holds the input at
times. Each view keeps its last three rows of horizontal values (3 x 512 x 42
bits), so the input runs one row ahead of the output.

The first pixel of a frame is taken only once the previous frame's done pulse
has been given, so between frames the input waits while the last line pair
drains from the output buffers. Because of this, the scene-cut detector never
receives a sample of the next frame before the done pulse of the current one.

Luma thumbnail
--------------

The scaler also samples the left analysis luma at the warp grid vertices, for
the scene-cut detector. With GW and GH from ``GRID_SIZE`` and the steps in
grid cells per analysis pixel (u4.16)::

   kx = (sx GRID_RECIP[15:0] + 2048) >> 12
   ky = (sy GRID_RECIP[31:16] + 2048) >> 12

vertex rows and columns are assigned to analysis lines and pixels in order,
at most one per line and one per pixel. Starting with r = 0, analysis line b
holds vertex row r when r < GH and 65536 r < (b + 1) ky, and r then advances
by one. In a line that holds row r, starting with c = 0 at pixel 0, pixel a
is the sample of vertex (c, r) when c < GW and 65536 c < (a + 1) kx, and c
then advances by one. The sample is the left view's luma L(a, b).

When the grid lies inside the view, kx and ky are at most 1.0 and every vertex
is sampled, in the pixel and line that contain it. A grid larger than the view
leaves its outer vertices without a sample. The thumbnail record carries the
vertex with its sample, and samples leave in row-major order (r, then c):

============  ======  ===============================================
Field         Bits    Contents
============  ======  ===============================================
luma          7:0     L(a, b)
c             15:8    Vertex column
r             22:16   Vertex row
============  ======  ===============================================

Frame writer
------------

``amv_frame_writer`` takes the normalized panel pixels {2'b0, R, G, B} one a
cycle, with start of frame and end of line, and writes the panel frame of PW x
PH pixels (``PANEL_SIZE``) to the output address B (``DESC_OUT_*``) at stride
T (``DESC_OUT_STRIDE``) of the rendered frame's descriptor, on the write client
``AMV_WID_FRAME_WRITER``. Bits 4:0 of B and T are taken as zero. Pixel x of
row y goes to byte B + y T + 4x.

The writer counts pixels itself and uses the start-of-frame and end-of-line
flags only in its checker. Each row is written from its first beat as
ceil(PW / 8) beats, eight pixels a beat with pixel 0 in bits 31:0. The unused
pixels of the last beat of a row have their strobes clear, and every other
strobe is set. Bursts follow the rule of the frame reader (at most 16 beats,
never across 4 KB, ending at the end of the row). The writer requests a burst
only when all of its beats are in its 32-beat buffer, so its write data never
waits.

The writer pulses ``fw_done`` after the write response of the last burst of
the frame has returned. A response other than OKAY sets ``fw_error`` with that
done pulse. A start pulse while the writer is busy is ignored.

Ports
-----

``amv_frame_reader``
~~~~~~~~~~~~~~~~~~~~

Each engine's signals carry its prefix, ``ana_`` or ``tex_``, written below as
``x_``.

=======================  =====  =====  ==========================================
Port                     Dir    Width  Description
=======================  =====  =====  ==========================================
``clk``, ``rst_n``       in     1      Core clock and reset
``x_start``              in     1      Start pulse
``x_addr``               in     40     Frame address
``x_stride``             in     32     Line stride in bytes
``x_view_w``             in     11     W, ``IN_SIZE[10:0]``
``x_view_h``             in     11     H, ``IN_SIZE[26:16]``
``x_top_bottom``         in     1      ``IN_FORMAT[0]``
``x_done``               out    1      Pulse after the last pixel was taken
``x_arvalid``            out    1      Read client of ``amv_axi_rd_arb``
``x_arready``            in     1
``x_araddr``             out    40
``x_arlen``              out    8
``x_rvalid``             in     1
``rd_rdata``             in     256    Read data, shared by both engines
``rd_rresp``             in     2
``ana_valid``            out    1      Frame stream toward ``amv_unpack``
``ana_ready``            in     1
``ana_data``             out    32
``ana_sof``              out    1
``ana_eol``              out    1
``ana_truncated``        out    1      With ``ana_done``: an error response
``tex_valid``            out    1      Texture pixels toward the warp
``tex_ready``            in     1      interpolation
``tex_data``             out    32
``tex_error``            out    1      With ``tex_done``: an error response
=======================  =====  =====  ==========================================

``amv_stream_in``
~~~~~~~~~~~~~~~~~

=======================  =====  =====  ==========================================
Port                     Dir    Width  Description
=======================  =====  =====  ==========================================
``clk``, ``rst_n``       in     1      Core clock and reset
``cfg_view_w``           in     11     W
``cfg_view_h``           in     11     H
``si_frame_allow``       in     1      A start of frame may be taken
``si_frame_keep``        in     1      The frame taken enters the frame stream
``vin_tdata`` ..         \-     \-     AXI4-Stream slave, as the inline build's
``vin_tready``                         video input
``si_valid``             out    1      Frame stream toward ``amv_unpack``
``si_ready``             in     1
``si_data``              out    32
``si_sof``               out    1
``si_eol``               out    1
``si_frame_start``       out    1      Pulse when a start of frame is taken,
                                       kept or not
``si_frame_end``         out    1      Pulse when the last pixel of a frame
                                       enters the output buffer
``si_truncated``         out    1      With ``si_frame_end``
``si_frame_abort``       out    1      Pulse when an early start of frame ends
                                       the frame
``si_sof_wait``          out    1      A start of frame waits to be let in
=======================  =====  =====  ==========================================

``amv_unpack`` and ``amv_scaler``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======================  =====  =====  ==========================================
Port                     Dir    Width  Description
=======================  =====  =====  ==========================================
``clk``, ``rst_n``       in     1      Core clock and reset
``cfg_view_w``           in     11     W (both)
``cfg_view_h``           in     11     H (scaler)
``cfg_small``            in     1      ``IN_FORMAT[2]`` (scaler)
``cfg_step_x``           in     16     ``ANA_STEP[15:0]`` (scaler)
``cfg_step_y``           in     16     ``ANA_STEP[31:16]`` (scaler)
``cfg_grid_cols``        in     8      ``GRID_SIZE[7:0]`` (scaler)
``cfg_grid_rows``        in     7      ``GRID_SIZE[22:16]`` (scaler)
``cfg_recip_x``          in     16     ``GRID_RECIP[15:0]`` (scaler)
``cfg_recip_y``          in     16     ``GRID_RECIP[31:16]`` (scaler)
``up_in_*``              \-     \-     Frame stream into ``amv_unpack``
                                       (``valid``, ``ready``, ``data``,
                                       ``sof``, ``eol``)
``up_out_*``             \-     54     Unpacked record, ``amv_unpack`` to
                                       ``amv_scaler`` (``sc_in_*``)
``sc_pix_*``             \-     35     ``AMV_APIX`` stream
``sc_thumb_*``           \-     23     Thumbnail stream
``sc_done``              out    1      Pulse two cycles after the later of
                                       the frame's last analysis pixel and
                                       its last thumbnail record was taken
=======================  =====  =====  ==========================================

The configuration inputs must be stable from four cycles before the first
pixel of a frame until the scaler's done pulse.

``amv_frame_writer``
~~~~~~~~~~~~~~~~~~~~

=======================  =====  =====  ==========================================
Port                     Dir    Width  Description
=======================  =====  =====  ==========================================
``clk``, ``rst_n``       in     1      Core clock and reset
``fw_start``             in     1      Start pulse
``fw_addr``              in     40     Output frame address
``fw_stride``            in     32     Output line stride in bytes
``fw_panel_w``           in     12     PW, ``PANEL_SIZE[11:0]``
``fw_panel_h``           in     12     PH, ``PANEL_SIZE[27:16]``
``fw_in_valid``          in     1      Normalized pixels
``fw_in_ready``          out    1
``fw_in_data``           in     32
``fw_in_sof``            in     1
``fw_in_eol``            in     1
``aw_valid`` ..          \-     \-     Write client of ``amv_axi_wr_arb``
``b_resp``                             (``aw_valid``, ``aw_ready``,
                                       ``aw_addr``, ``aw_len``, ``w_valid``,
                                       ``w_ready``, ``w_data``, ``w_strb``,
                                       ``b_valid``, ``b_resp``)
``fw_done``              out    1      Pulse after the last write response
``fw_error``             out    1      With ``fw_done``: a response not OKAY
=======================  =====  =====  ==========================================

Resets
------

A core reset clears every module of the input unit and the frame writer. The
frame in progress is lost, its outstanding AXI transactions are finished by
the AXI port guard, and every stream output and ``vin_tready`` is low during
the reset. In the first cycle after the reset each module takes input again:
the reader and writer a start pulse, and ``amv_unpack`` and ``amv_scaler`` a
pixel with start of frame. ``amv_stream_in`` takes a pixel with ``tuser`` one
cycle later, as described above. Line and
row buffers are not cleared, because every frame writes what it reads.
