Synthesis and timing
====================

Both shipped builds are synthesized at full size at the ASAP7 slow corner and
timed against the core clock (1667 ps) and, in the inline build, the panel clock
(1684 ps). Memories over 4,096 bits, and two-port memories from 1,024 bits
whose macros take less area than flops, become tilings of the platform's memory
macros inside the RAM wrappers. Other memories become flops. The commands and
the tool that runs each step are described in ``tools/README.rst``.

Running synthesis
-----------------

Run ``make synth`` from the repository root. It synthesizes every build that
has a file list ``rtl/amv_*_top.f`` with the constraints in
``syn/constraints.sdc``, and stops at the first build that fails. Set
``SYN_THREADS=2`` on a shared machine. The time and memory that each build
takes are given under *Memory* below. The results of a build go to
``build/synth/<top>/``:

==================  ==========================================================
File                Contents
==================  ==========================================================
``<top>.v``         Netlist, with the RAM wrappers as modules
``synth.log``       Log, with the layout estimate of cells, area and slack
``summary.txt``     Cells, macros, registers and the slack of each clock
                    before repair
``cells.txt``       Cells and area by module
``memories.txt``    Memories that synthesis built in flops, with their size
``estimate.txt``    Latest paths of each module after repair, by the layout
                    estimate
``paths.txt``       Five worst paths before repair
``endpoints.txt``   Forty worst endpoints before repair
==================  ==========================================================

The netlist of the memory-to-memory build is also simulated, with the
platform's cell models, by ``make gate-<test>`` and ``make gate-reset`` (see
the verification plan, *Gate-level simulation*). The netlists are not
committed.

The slacks before repair leave high fan-out nets unbuffered, so they are far
more pessimistic than the estimate and serve only to find a path. The figures
below are the estimate after repair.

To check a change to one unit, run ``make synth-module TOP=<module>``. It
synthesizes that module alone with the same script, constraints and libraries,
using the memory-to-memory file list, and writes the same files to
``build/synth/<module>/``. A module of the solver or saliency unit takes 20 s to
5 minutes and up to 1.5 GB. Note that the module's own ports then carry the port
budgets of the constraints (667 ps outside the block), so a path from an input
port is more pessimistic than it is inside the build.

Memories
--------

The wrappers ``amv_ram_1r1w`` and ``amv_ram_1rw`` keep their behavioural arrays
in simulation. When ``SYNTHESIS`` is defined, an array of more than 4,096 bits
is built from one kind of macro, chosen as the tiling of least placed
footprint (each macro with its 2 um halo), the deeper macro winning a tie. The
upper address bits select a row of macros and the word is split into columns,
with the last column padded by zeros.

Two-port arrays use fakeregfile_64x64, or fakeregfile_32x46 where its shape
leaves less of the footprint unused. The halo makes fakeregfile_32x46 cost
about 1.5 times as much footprint a bit, so it wins only for shallow or narrow
arrays, such as 32 words of up to 46 bits. The platform's fakeregfile_128x64
is never used, because the router cannot reach 52 of its signal pins within
the spacing rules (see *Macro pin edges*).

===================== ======= ===== ===========  ================
Macro                 Words   Bits  Area (um2)   Used by
===================== ======= ===== ===========  ================
fakeregfile_32x46     32      46    82.4         ``amv_ram_1r1w``
fakeregfile_64x64     64      64    229.3        ``amv_ram_1r1w``
fakeram7_64x28        64      28    75.2         ``amv_ram_1rw``
fakeram7_128x64       128     64    344.0        ``amv_ram_1rw``
fakeram7_256x32       256     32    344.0        ``amv_ram_1rw``
fakeram7_256x256      256     256   2751.9       ``amv_ram_1rw``
fakeram7_2048x39      2048    39    3353.9       ``amv_ram_1rw``
===================== ======= ===== ===========  ================

The register files are one-read one-write macros with a bit write mask, which
the wrapper holds at all ones. The fakeram7 macros have one port and no mask.
The macros have Liberty timing at one corner only (218 ps from clock to read
data, 50 ps setup), which is used at the slow corner as well.

The only single-port array is the inline source-line buffer
(``amv_line_buffer``). It holds 8,192 words of 65 bits, two pixels a word
(see the render unit's description), which the wrapper builds from 8
fakeram7_2048x39 macros. Synthesized alone (``make pnr UNITS=amv_line_buffer``)
it takes 27,141 um2 and 2,088 cells. With one pixel a word in the two-port
wrapper, as it was built before, the same synthesis script gave 35,678 um2 and
3,296 cells with 128 fakeregfile_128x64 macros.

A two-port array of 1,024 to 4,096 bits is built from register files too when
that tiling, with a placement halo of 2 um on every side, takes less area than
flops. The wrapper counts 0.53 um2 for each flop bit with its share of the read
multiplexer, which is what a 112 x 32 lane bank took as flops. Smaller arrays,
and single-port arrays up to 4,096 bits, stay in flops. The rule moves these
arrays of the design into macros:

================================  =======  ========  ============================
Array                             Words    Bits      Macros each
================================  =======  ========  ============================
LDLT lane bank (224)              112      32        2 fakeregfile_64x64
LDLT record RAM (16)              56       32        1 fakeregfile_64x64
Grid sampler row table (2)        128      18        2 fakeregfile_64x64
FFT delay line, span 64           64       45        1 fakeregfile_64x64
FFT delay line, span 32           32       45        1 fakeregfile_32x46
Assembly data queues (4)          32       35        1 fakeregfile_32x46
Feeder warp buffers (2)           16       256       6 fakeregfile_32x46
================================  =======  ========  ============================

The LDLT lane banks are the engines' L-window banks. Two fakeregfile_64x64
take 791 um2 of footprint, against 839 um2 for four fakeregfile_32x46, and
their read latency stays one cycle because the second macro row only widens
the AND-OR tree behind the registered row select, so the solver's cycle
targets need no new measurement.

Every address must be below the depth. A flop array ignores a write past its
last word and reads zero there, so that no read passes the end of the array
when the depth is not a power of two.

The read latency stays one cycle. A read enables only the macro row that holds
the word, and the row is registered as a one-hot select. In the next cycle the
selected row's data pass an AND-OR tree to ``rd_data``. A hold register takes
the word in that cycle and drives ``rd_data`` until the next read, because a
macro output is not defined after a cycle without a read and changes during a
write on a single-port macro. The read data reach ``rd_data`` between about 300 ps
and 710 ps after the clock, more for more rows, so you must leave that much of
the period unused behind a read of a large wrapper.

A wrapper built with ``READ_EVERY_CYCLE`` set enables every macro read in every
cycle. Its row select register follows the read address alone, and ``rd_en``
reaches only the register that marks a fresh read. Its ``rd_data`` is the same
as without the parameter, but a late ``rd_en`` then reaches one flop and never
a macro pin. The assembly core's program RAM and matrix RAM are built this way
(see *Issue decision off the macro pins*). Each reads its macros in every cycle,
also while the core is idle.

The stripe saliency unit registers the words of its stripe RAMs, its row ring
and its channel 0 buffer before the pixel arithmetic and the squarers. Behind
the other wrappers of the saliency, features, assembly and solver units, the
module runs below find no path from read data with less than 4 ps of slack.
The box filter's column sums and the FFT butterflies still add behind a read,
and they fit.

The wrappers rely on the following macro behaviour, which the simulation models
in ``dv/macros`` give and the platform must confirm before tape-out:

* A register file read and a write of the same address in one cycle return the
  old word.
* A write enable or read enable, and a mask bit, are active high.

The first point matters only where a user reads and writes one word in the same
cycle and takes the word read. ``amv_ram_tree`` delays reads and writes by the
same number of stages, so a collision at its ports is one at the macros. The
table below gives every instance of the wrappers in ``rtl/`` by reading of the
RTL. Every user but the scene-cut detector forwards around a collision or
cannot meet one, so only the detector depends on the first point.

.. list-table::
   :header-rows: 1
   :widths: 22 14 12 52

   * - Module (instance)
     - Wrapper
     - Collision
     - How it is handled
   * - ``amv_window_bank`` (``u_ram``)
     - ``amv_ram_tree``
     - Yes
     - Forwarded. The issued address is compared with every operation in
       flight, the write of the same cycle included (``issue_match``), and the
       read takes the youngest matching word from ``history`` or
       ``write_word`` in place of the RAM word.
   * - ``amv_binner`` (``u_window``)
     - ``amv_ram_tree``
     - Yes
     - Forwarded. ``newest_ahead`` compares each operation with the read
       stage and every loop stage, which hold the write of the same cycle,
       and the merge takes ``word_history`` or ``word_s7``.
   * - ``amv_map_store`` (``u_tree``, 4 banks)
     - ``amv_ram_tree``
     - No
     - A merge read is held while its word is in the merge loop or the store
       stage (``request_hazard``). A solve reads only a set with no sample in
       flight (``a_read_stored``).
   * - ``amv_scene_cut`` (``u_thumbnail``)
     - ``amv_ram_tree``
     - Yes
     - Not handled. Each sample reads and writes its word in one access and
       takes the old word, so the detector relies on the first point. The
       fix is to issue the write a cycle after the read and let a read that
       meets the write of the sample just ahead on its word take that
       sample's luma. It is not in the design yet.
   * - ``amv_asm_core`` (``u_program``)
     - ``amv_ram_1r1w``
     - No taken word
     - The program is written only while the block is disabled and idle.
       The macros read in every cycle, but the core takes no word then.
   * - ``amv_asm_core`` (``u_matrix``)
     - ``amv_ram_1r1w``
     - Yes
     - Forwarded. A load at the address of the store being written takes
       ``store_data`` (``store_forward_s1``).
   * - ``amv_sobel`` (``u_lines``)
     - ``amv_ram_1r1w``
     - No
     - A column is written a cycle after its read, when the read is of the
       next column or there is none.
   * - ``amv_box_filter`` (``u_edges``)
     - ``amv_ram_1r1w``
     - No
     - The write row and the read row differ by 4 or 5 in the three row bits
       of the address.
   * - ``amv_box_filter`` (``u_lines``, ``u_columns``)
     - ``amv_ram_1r1w``
     - No
     - The write in stage 2 is of the pixel before the one read in stage 1,
       one column to its left.
   * - ``amv_grid_sample`` (``u_col_table``, ``u_row_table``)
     - ``amv_ram_1r1w``
     - No
     - Written only in ``ST_TABLE`` and read only in ``ST_RUN``.
   * - ``amv_grid_sample`` (``u_line``, 4 RAMs)
     - ``amv_ram_1r1w``
     - No
     - ``in_ready`` is low in every cycle that reads the lines.
   * - ``amv_qft_stripe`` (``u_stripe0``, ``u_stripe1``)
     - ``amv_ram_tree``
     - No taken word
     - The FFT returns no point of a transform before the transform has been
       fed whole. Channel 0 of a column can be written while channel 1 of
       that column is fed, and the feed then takes only ``u_stripe1``.
   * - ``amv_qft_stripe`` (``u_row_x0``)
     - ``amv_ram_1r1w``
     - No
     - Written at channel 0 outputs and read at channel 1 outputs.
   * - ``amv_qft_stripe`` (``u_saliency``)
     - ``amv_ram_tree``
     - No
     - The inverse row run that writes it waits for the readout to end
       (``RS_HOLD``), and the readout starts only after that run's last write.
   * - ``amv_qft_stripe`` (``u_edge``, 2 banks)
     - ``amv_ram_tree``
     - No taken word
     - Ping-pong banks by stripe parity. A write goes to the bank that the
       readout does not take.
   * - ``amv_fft_delay`` (``u_line``)
     - ``amv_ram_1r1w``
     - No
     - The read pointer is one ahead of the write pointer.
   * - ``amv_saliency`` (``u_ring``)
     - ``amv_ram_tree``
     - No
     - The stripe reads only complete lines from ``ring_first_line`` up, and
       the input fills a line less than 32 lines past ``ring_first_line``.
   * - ``amv_tile_cap`` (``u_list``, 4 buffers)
     - ``amv_ram_1r1w``
     - No
     - A list is read at the first pixel of its tile and written back after
       the last, 16 or more beats later. The emission reads only a full
       buffer, and a beat for a full buffer stalls.
   * - ``amv_tile_cap`` (``u_descriptors``)
     - ``amv_ram_1r1w``
     - No
     - The emission reads only a full buffer, which no beat writes.
   * - ``amv_features`` (``u_luma_lines``), ``amv_nms`` (``u_score_lines``,
       ``u_line_delay``), ``amv_wh_desc`` (``u_sign_lines``)
     - ``amv_ram_1r1w``
     - No
     - Each pixel writes its word one stage after reading it, when the read is
       of the next pixel, at another column or view.
   * - ``amv_matcher`` (``u_left``)
     - ``amv_ram_1r1w``
     - No
     - Two halves. Features are taken only into a half that no job holds
       (``left_busy``), and a job reads only its own half.
   * - ``amv_matcher`` (``u_right``)
     - ``amv_ram_1r1w``
     - No
     - Ring of four rows. A job reads rows ``job_row`` - 1 to ``job_row`` + 1,
       and the input, which brings each right row after the left row of the
       same tile row, writes row ``job_row`` + 2 at most.
   * - ``amv_sync_fifo`` (``u_ram``, every instance)
     - ``amv_ram_1r1w``
     - No
     - The write address equals the read address only with ``DEPTH`` words in
       the RAM, when the FIFO is full and takes no write.
   * - ``amv_ldlt_record`` (``u_ram``, 8 RAMs)
     - ``amv_ram_1r1w``
     - No
     - Only a slot whose record is complete is read (``ready``), and only a
       slot that is not ready is written.
   * - ``amv_solver_ly_read`` (``u_ring``)
     - ``amv_ram_1r1w``
     - No
     - A chunk is read only once all its beats have returned
       (``return_done``), and requested only once the chunk that shares its
       ring slots has been delivered (``freed_chunk``).
   * - ``amv_ldlt_lanes`` (``u_bank``, one a lane)
     - ``amv_ram_1r1w``
     - No
     - The engine's scoreboard (``row_pending``) holds every operation that
       reads a row until the cycle after the L write of that row.
   * - ``amv_warp_fetch`` (``u_band``, 4 banks)
     - ``amv_ram_1r1w``
     - No
     - Ping-pong band buffers. A band is fetched only into a buffer that is
       not owned, and the interpolation reads only a filled buffer.
   * - ``amv_scaler`` (``u_ring``, 3 slots a view)
     - ``amv_ram_1r1w``
     - No taken word
     - Every slot of a view is read, but the row gate holds the horizontal
       pass to the slot that the pending line does not take.
   * - ``amv_line_buffer`` (``u_ram``)
     - ``amv_ram_1rw``
     - No
     - One port. The read data hold through a write.

The unit test ``ram_tiling`` runs both wrappers with ``SYNTHESIS`` defined and
the models in place, with random reads, writes, idle cycles and same-address
collisions against a scoreboard. It checks the read data of every read and the
held data after every cycle without a read, and the tiling of each shape below
(width x depth). The expected tilings follow from the footprints of the rule
above, worked out apart from the wrapper.

=================  =========================  ============
Wrapper and shape  Macros                     Tiling
=================  =========================  ============
1r1w 140 x 32      fakeregfile_32x46          1 x 4
1r1w 100 x 200     fakeregfile_64x64          4 x 2
1r1w 13 x 4608     fakeregfile_64x64          72 x 1
1r1w 58 x 34560    fakeregfile_64x64          540 x 1
1r1w 100 x 64      fakeregfile_64x64          1 x 2
1r1w 64 x 64       fakeregfile_64x64          1 x 1
1r1w 32 x 112      fakeregfile_64x64          2 x 1
1r1w 32 x 80       fakeregfile_32x46          3 x 1
1r1w 64 x 256      fakeregfile_64x64          4 x 1, read in every cycle
1r1w 256 x 8       flops
1r1w 36 x 12       flops
1rw 32 x 1024      fakeram7_256x32            4 x 1
1rw 39 x 3000      fakeram7_2048x39           2 x 1
1rw 256 x 256      fakeram7_256x256           1 x 1
1rw 60 x 100       fakeram7_128x64            1 x 1
1rw 50 x 100       fakeram7_64x28             2 x 2
1rw 16 x 256       flops
=================  =========================  ============

Staged RAM
~~~~~~~~~~

A two-port array of more than a few dozen macros is built with
``amv_ram_tree``, which splits the words into groups of ``GROUP_DEPTH`` (rounded
up to a power of two), each group one ``amv_ram_1r1w`` whose macros are placed
together. The address, write data and enables pass through ``LEVELS`` register
levels that fan out to the groups, and the last level decodes the group from
the upper address bits. Read data return through ``LEVELS`` levels of registered
AND-OR multiplexers. Each node of both trees has the same number of branches,
the smallest that reaches every group in ``LEVELS`` steps. The copies of a level
carry the attribute ``keep``, so that synthesis does not join equal copies back
into one register with the whole fan-out.

A read and the writes issued before it reach the groups in the same order as
they were issued, so the stages change the latency and not what a read sees.
The enables in flight are reset and the data registers are not. ``rd_data``
holds the last word read until the next read returns.

=================  ===============================  ===================================
Wrapper            Read data and ``rd_valid``       A read sees
=================  ===============================  ===================================
``amv_ram_tree``   1 + 2 x ``LEVELS`` cycles after  every write issued in an earlier
                   the read                         cycle, none issued in the same one
=================  ===============================  ===================================

The unit test ``ram_tree`` runs the wrapper at 0 to 3 levels, with last groups
that are not full and a single group, against a reference array in the
testbench. It checks ``rd_valid`` in every cycle, the data of every read at the
latency above, the held word between reads, and a reset with reads and writes
in flight. The group and branch counts of each shape are checked too.

Synthesis keeps ``amv_ram_1r1w`` as a module and builds each shape once, so
paths that cross the border of a wrapper are timed against an estimated share
of the period.

Clock gate
----------

``amv_clock_gate`` (``rtl/common``) wraps the platform's integrated clock gate,
``ICGx1_ASAP7_75t_R`` when ``SYNTHESIS`` is defined. ``clk_gated`` follows
``clk`` while ``enable`` or ``test_enable`` is high, the enable is latched while
``clk`` is low, and ``clk_gated`` stays low otherwise. No unit instantiates it.

Results
-------

Measured by ``make synth SYN_THREADS=4`` at the slow corner, with the layout
estimate after repair, both builds on commit 332badb, one build after the other
beside a unit layout and unit tests. The inline build holds no frame read
engine, so its netlist has the same cells, registers and area as on commit
35267e2. The macro area is included in the total area.

========================  ==============  ==============
Figure                    amv_m2m_top     amv_inline_top
========================  ==============  ==============
Cells                     5,158,475       5,144,353
Registers                 867,375         863,931
Macros                    12,863          12,852
Total area (um2)          3,680,763       3,705,502
Core clock worst slack    -10 ps          -10 ps
Panel clock worst slack                   +353 ps
Crossing paths, slack                     77 from ``clk`` to
against the bound                         ``panel_clk``, +1,007 ps,
                                          15 back, +1,445 ps
Wall clock                8 minutes       8 minutes
========================  ==============  ==============

The panel clock figure is the slack before repair, which repair can only
improve. The crossing figures are the paths between the two clocks timed
against the maximum delay of *Timing exceptions*, by ideal clocks. Both builds
took their latest path from a read enable to the enable pin of a
fakeregfile_32x46 inside a RAM wrapper, timed against the share of the period
that synthesis guessed for the wrapper border, as in the runs before (-10 ps
in each build on commits 4cc9cc1 and 35267e2, with 5,172,335 and 5,144,353
cells, and on commit bc1bc26). Every unit that holds such a wrapper meets setup
in layout (Layout, Results).

``make macro-count`` counts the macros of each build through its module
hierarchy, elaborated without synthesis, and writes
``build/macros/<top>/macros.txt`` with the macros of each unit. On the tree of
the earlier runs it gave the same 6,825 and 6,814 macros as synthesis. After
the register-file change, and before the map store was packed, it gave:

========================  ==============  ==============
Macros                    amv_m2m_top     amv_inline_top
========================  ==============  ==============
fakeregfile_64x64         13,407          13,407
fakeregfile_32x46         96              77
fakeram7_2048x39          0               8
Total                     13,503          13,492
Liberty area (um2)        3,082,459       3,107,724
Before the change         6,825           6,814
Liberty area before       1,853,097       1,878,362
========================  ==============  ==============

The sliding window holds 8,640 of the macros (270 fakeregfile_64x64 in each
of its 32 banks, against 135 fakeregfile_128x64 before), the map store 1,296,
the saliency unit 1,812 and each LDLT engine 232. Packing two map samples
into each word then halved the map store to 648 macros, which the synthesis
figures above include. Every array that took
fakeregfile_128x64 now takes about twice as many fakeregfile_64x64, so the
macro area grows by about 1.2 M um2 in each build, and the total area of the
table above by the same amount.

At this size synthesis does not time the paths that cross the border of a kept
RAM wrapper, and says so beside its figure. Each side of such a path is timed
against the share of the period that synthesis guessed for the border. A
register that drives a wrapper port is then held to the guessed time at the
port, and the wrapper's own logic from the port to a macro pin gets the rest.
Neither figure is the slack of the whole path.

The ten latest endpoints of the memory-to-memory build, taken from
``estimate.txt``, which lists the four latest paths of each kind in every
module:

=====================================================================  ==========
Endpoint                                                               Slack
=====================================================================  ==========
Read enable of the FFT delay line of stage 3 (32 x 46 tiling), from    -9.6 ps
``rd_en``
Read enable of the data queues of the assembly cores and the feeder    -9.5 ps
(32 x 46 tiling), from ``rd_en``
Read enable of the LDLT record RAMs (64 x 64 tiling), from ``rd_en``   -9.4 ps
Read enable of the FFT delay line of stage 2 (64 x 64 tiling), from    -9.3 ps
``rd_en``
Write data bits 138 to 141 of the binners' data FIFOs and the          -6.7 ps
feeder's warp buffers (32 x 46 tiling, four endpoints)
Write data bits 138 and 139 of the solver memory's write buffers and   -6.7 ps
the feeder's bin buffers (32 x 46 tiling, two of four endpoints)
=====================================================================  ==========

The inline build's ten latest endpoints are the same wrappers with the same
figures.

In both builds the latest register path in the flat logic is the program RAM
read data into the MAC side pipeline of an assembly core, at +4.0 ps, so every
negative figure is a port buffer in front of a macro pin, which took 48 ps to
51 ps against the 41 ps to 42 ps that the guess left for it. The same kinds of
buffers gave -6 ps to -10 ps in every full run since the register files were
changed, and the data queue's figures did not move when its enables were taken
off the issue decision. The program RAM and the L1 cache compare, the latest
paths of the runs before that change, are no longer the latest in either build.

In the run before the window change the memory-to-memory build gave -39 ps,
on the read enables of window banks 1, 10, 20 and 24, where ``op_valid``
arrived at the port 298 ps after the clock edge against the 259 ps that the
guess allowed. Since the written flag per row was added, ``op_valid`` also
took part in setting the flags of the 48 row slots, and the estimate put a
chain of three inverters behind it. The written flag is now set by ``op_mark``
alone, which is loaded from ``route_valid`` as ``op_valid`` is and so implies
it, and ``op_valid`` reaches only its bank. With that change no window path is
among the latest of the memory-to-memory build. ``make unit-window`` and
``make unit-render_stage`` pass with it, and so do the four window proofs
(``dv/formal/run.py amv_window``).

``make synth-module TOP=amv_window`` after the change gives -19 ps. Its latest
paths are the carry of the retired weight sum (``u_sums.u_sum_retired``) at
-19.5 ps, the sweep adder tree at -17.5 ps, a bank's ``s3_word`` at -14.5 ps
and a retire queue's read enable border at -14.4 ps. In the whole build
these paths are not among the ten latest.

Memory
~~~~~~

The memory-to-memory build took 11.6 GB and 29 minutes of processor time in
the run before the window change (38 minutes of wall clock on a machine shared
with other jobs), against
10.2 GB and about 20 minutes in the runs before the registered L1 cache
compare. ``memories.txt`` lists every memory that synthesis built in flops.
None of either build is larger than 4,096 bits, so no array that the wrappers
should map to macros was left in flops. The largest are the matcher's
descriptor banks (16 x 256 bits), an 8 x 256 wrapper below the flop limit and
the L1 caches' entry arrays (64 x 16 bits each). The inline build took
10.6 GB and 26 minutes of processor time, close to the memory-to-memory build
as their sizes suggest. Earlier runs of the inline build took 4.2 GB in about
5 minutes, and what made those runs so much smaller is not known. On commit
332badb, with four threads, the memory-to-memory build took 13.5 GB and
14 minutes of processor time, and the inline build 13.3 GB and 14 minutes.

Timing exceptions
~~~~~~~~~~~~~~~~~

``syn/constraints.sdc`` holds the following timing exceptions, each with its
reason beside it:

==============================================  ==========================================
Exception                                       Reason
==============================================  ==========================================
False paths from ``rst_n`` and ``por_n`` to     At the top these inputs enter only
the registers of ``clk``, and from              synchronizers of their own clock (the
``panel_rst_n`` to those of ``panel_clk``       core reset and ``por_n`` on ``clk``, the
                                                panel reset on ``panel_clk``). A unit laid
                                                out alone takes the synchronized resets
                                                of the top on these ports, and their
                                                reset trees are timed at the top.
Maximum delay of 1,667 ps without clock         The two clocks are not related. The
latency (``set_max_delay`` with                 paths between them are the Gray pointers
``-ignore_clock_latency``) on every path        of the output FIFO, its reset handshake,
from ``clk`` to ``panel_clk`` and back          the 4-bit underrun Gray count of the
(inline build)                                  panel output, the resets that reach a
                                                synchronizer of the other clock and the
                                                FIFO read data ``mem[rd_bin]``. The bits
                                                of a Gray word must reach their first
                                                synchronizer register within about one
                                                period of each other, and the read data
                                                must settle before the pointer that
                                                announces it has crossed, which takes
                                                two edges of ``panel_clk``. The bound is
                                                one period of the faster clock.
No hold check between ``clk`` and               The clocks are not related, so a hold
``panel_clk`` (inline build)                    check across them has no meaning. The
                                                synchronizers take any arrival.
==============================================  ==========================================

No clock groups are set between the two clocks, because asynchronous clock
groups cut every path between them, the bounded ones included. The timer of
the flow has no ``-datapath_only`` option. Its ``-ignore_clock_latency`` leaves
the latency of both clocks out of the check in the same way.

Synthesis writes the paths between the clocks to ``crossing_clk_panel_clk.txt``
and ``crossing_panel_clk_clk.txt`` and their count and worst slack to
``summary.txt``, and the report of a routed unit gives the same figures from
the routed layout at both corners (see *Running the layout*).

Earlier full runs
~~~~~~~~~~~~~~~~~

The last full runs before the registered program RAM address, record RAM
address and L1 match flags, from the design with the full-rate render, the
integrated inline build and the registered L1 cache compare, gave:

========================  ==============  ==============
Figure                    amv_m2m_top     amv_inline_top
========================  ==============  ==============
Cells                     4,661,954       4,652,862
Registers                 734,723         730,639
Macros                    6,825           6,934
Total area (um2)          2,522,321       2,554,429
Core clock worst slack    -30 ps          -30 ps
Panel clock worst slack                   +536 ps or more
========================  ==============  ==============

The latest path of both builds then entered the program RAM of an assembly
core, and the L1 cache compare and the LDLT record RAM read address followed
at -23 ps. The panel clock figure was the slack before repair, which repair
can only improve.

Area and registers by unit
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` also writes ``units.txt`` with the area and register count of
each unit, grouped by the first three levels of the instance path
(``syn/area_by_unit.py``). Cells that synthesis built across module borders
carry no instance path and are counted as the top level. Registers inside the
RAM wrappers that stay in flops are counted with their wrapper's area but not
in the register column. The table gives the inline build's ten largest units.

====================================  ===========  =======  ==========
Unit                                  Area (um2)   Share    Registers
====================================  ===========  =======  ==========
``u_render.u_window``                 1,237,315    48.4 %   65,670
Top level (cells without a path)      417,488      16.3 %   0
``u_analysis.u_saliency``             257,082      10.1 %   14,047
``u_solve.u_map_store``               180,091      7.1 %    1
``u_solve.g_engine[1]``               80,235       3.1 %    141,062
``u_solve.g_engine[0]``               80,235       3.1 %    141,062
``u_analysis.u_scene_cut``            44,814       1.8 %    157
``u_render.g_inline`` (line buffer)   35,659       1.4 %    175
``u_analysis.u_features``             35,492       1.4 %    4,218
``u_analysis.u_binner_right``         30,146       1.2 %    5,201
====================================  ===========  =======  ==========

The four render units (EWA unit and L1 cache) take 17,400 um2 and about 59,500
registers each. The registers lie mostly in the two solver engines (282,124),
the four render units (238,026), the window (65,670), the saliency unit
(14,047) and the matcher (6,732). The memory-to-memory build has the same units
without the line buffer, within 0.1 % of these figures.

Earlier runs
~~~~~~~~~~~~

========================  ==============  ==============
First runs                amv_m2m_top     amv_inline_top
========================  ==============  ==============
Cells                     6,670,800       4,617,100
Registers                 1,464,005       1,144,392
Macros                    6,548           708
Macro area (um2)          1,786,702       190,207
Total area (um2)          2,770,849       876,803
Core clock worst slack    -226 ps         -29 ps
Panel clock worst slack                   830 ps or more
========================  ==============  ==============

The first runs were made before the lane banks moved to macros, before the
fixes under Open paths and, in the inline build, before its analysis and render
were connected. A third run of the memory-to-memory build, after the full-rate
render, gave 4,527,854 cells, 721,280 registers, 2,504,244 um2 and -111 ps on
the L1 cache compare path, and the first run of the integrated inline build
gave 4,561,163 cells, 725,703 registers, 2,541,616 um2, -79 ps on the same path
and +392 ps or more on the panel clock.

Layout
------

Each build holds about 5.2 M cells (see *Results*), far more than the 40,000
cells that the layout flow takes whole, so ``make pnr`` places and routes the
design unit by unit. A unit whose submodules are small is laid out whole. A
unit listed in ``pnr/glue.txt`` is laid out as its own logic, with its large
submodules kept as black boxes, and each of these submodules is laid out as a
unit in turn (see *Own logic of a unit*). Every module of both builds is thus
placed and routed, either as a unit or inside the unit that instantiates it.
The one exception is the top level of the memory-to-memory build. With
``amv_core`` boxed, ``amv_m2m_top`` holds 17 cells after synthesis, among them
14 buffers between ports and two tie cells that drive constant AXI fields, and
no register or clock load, so it is not laid out.

Every unit goes through the same steps with one set of layout settings
(``pnr/config.mk``) and the synthesis constraints (``syn/constraints.sdc``):

#. synthesis of the unit alone at the slow corner, as ``make synth-module``
   does it, with the submodules that ``pnr/glue.txt`` names for the unit kept
   as black boxes,
#. for a unit of ``pnr/glue.txt``, removal of the boxes from the netlist
   (``pnr/glue.py cut``),
#. floorplan with macro placement, placement, clock tree, global and
   detailed routing in the stock OpenROAD flow scripts on ASAP7,
#. a report of the routed unit (``pnr/report.tcl``), with parasitics
   extracted from the routed layout,
#. an equivalence check of the routed netlist against the unit's RTL, with
   the macros compared at their pins and, for a unit of ``pnr/glue.txt``, the
   boxes put back into the routed netlist (``pnr/glue.py join``) and kept as
   boxes in the reference.

A unit is synthesized with its default parameters, which its parent may set
otherwise, or with the overrides of ``pnr/parameters.txt`` (see *Reduced
sizes*). A unit named ``MODULE@VARIANT`` lays out the module with the
overrides that ``pnr/parameters.txt`` gives the variant. The inline build's
forms of ``amv_core``, ``amv_analysis_stage``, ``amv_render_stage``,
``amv_regs`` and ``amv_frame_sched`` are laid out this way as
``<module>@inline`` with ``INLINE=1``, beside their memory-to-memory forms. A
unit that has more than 40,000 cells after synthesis (``PNR_CELLS_MAX``)
fails, unless it is laid out at a reduced size. The tool behind each step and its
commands are described in ``tools/README.rst``.

Own logic of a unit
~~~~~~~~~~~~~~~~~~~

When the boxes are cut out of a unit of ``pnr/glue.txt``, every box pin that
the unit's own logic drives or reads becomes a port of the unit, named after
the instance and the pin (``box_<instance>__<pin>``). These ports carry the
same budgets as every other port (see *Port budgets of a unit*). A top-level
port that only boxes use leaves the layout, and so do the wires that run only
between boxes. The record of the cut (``syn/glue.json``) lists every box pin
and what it connects to, and after routing the boxes are put back from it
into the routed netlist. Both sides of the equivalence check then hold the
same boxes, each named by its parameters.

Smaller submodules (reset synchronizers, register slices, FIFOs, RAM wrappers
and delay lines) stay inside the unit's own logic. The units of ``pnr/glue.txt`` take
a utilization of 20 % (``PNR_GLUE_UTILIZATION``) in place of 40 %, because
their box pins reach registers with little logic between and the hold repair
needs room for its buffers there. At 40 % the own logic of ``amv_fft`` filled
its rows with hold buffers and kept -22.9 ps of hold at the fast corner.
``pnr/settings.txt`` gives single units flow settings of their own, each with
its reason. The own logic of ``amv_core`` takes 5 %, because the reset that
leaves the port guard reaches most of its registers without logic, and the
binner's cell window a hold margin of 30 ps for the write pins of its macros.

The cut fails when a box that ``pnr/glue.txt`` names has no instance, when
an instance of a named box is missing from the ports that the reference
writes for the boxes, and when the unit's own logic would lose its clock.

The cell counts below are taken after synthesis with the boxes in place, in
the first step of ``make pnr-unit-<unit>``.

=======================  ====================================================  =====================
Unit                     Black boxes                                           Cells (syn)
=======================  ====================================================  =====================
``amv_binner``           ``amv_ram_tree``                                      29,329
``amv_fft``              ``amv_fft_stage``                                     218
``amv_qft_stripe``       ``amv_fft``, ``amv_phase_norm``, ``amv_sal_mul``,     32,191
                         ``amv_sobel``
``amv_saliency``         ``amv_box_filter``, ``amv_grid_sample``,              15,424
                         ``amv_qft_stripe``
``amv_analysis_stage``   ``amv_binner``, ``amv_features``,                     782
                         ``amv_frame_fetch``, ``amv_matcher``,
                         ``amv_saliency``, ``amv_scaler``,
                         ``amv_scene_cut``, ``amv_unpack``
``amv_back_sub``         ``amv_fp_to_fixed``, ``amv_pcs_dot``                  27,444
``amv_ldlt_engine``      ``amv_fp_mul``, ``amv_fp_recip``,                     4,426
                         ``amv_ldlt_lanes``, ``amv_ldlt_record``,
                         ``amv_pcs_dot``
``amv_solver_mem``       ``amv_solver_ly_read``, ``amv_solver_ly_write``,      79
                         ``amv_solver_warp_write``
``amv_solve_stage``      ``amv_asm_core``, ``amv_asm_feeder``,                 658
                         ``amv_back_sub``, ``amv_ldlt_engine``,
                         ``amv_map_store``, ``amv_solver_mem``
``amv_warp_interp``      ``amv_ewa_mul``, ``amv_warp_axis``,                   15,523
                         ``amv_warp_fetch``, ``amv_warp_view``
``amv_ewa_setup``        ``amv_ewa_mul``                                       27,886
``amv_ewa_raster``       ``amv_ewa_lane``                                      12,586
``amv_ewa_unit``         ``amv_ewa_lattice``, ``amv_ewa_raster``,              5,403
                         ``amv_ewa_setup``
``amv_window``           ``amv_window_bank``, ``amv_window_port``,             28,455 at 8 banks
                         ``amv_window_sums``                                   (159,144 at 32)
``amv_render_stage``     ``amv_ewa_unit``, ``amv_frame_fetch``,                1,177
                         ``amv_frame_writer``, ``amv_l1_cache``,
                         ``amv_normalize``, ``amv_warp_interp``,
                         ``amv_window``
``amv_core``             ``amv_analysis_stage``, ``amv_axi_guard``,            107
                         ``amv_axi_rd_arb``, ``amv_axi_wr_arb``,
                         ``amv_frame_sched``, ``amv_regs``,
                         ``amv_render_stage``, ``amv_solve_stage``,
                         ``amv_watchdog``
``amv_asm_feeder``       ``amv_asm_feed_words``                                31,520
``amv_analysis_stage``   as ``amv_analysis_stage`` without                     1,119
``@inline``              ``amv_frame_fetch``
``amv_render_stage``     ``amv_ewa_unit``, ``amv_l1_cache``,                   1,683
``@inline``              ``amv_line_buffer``, ``amv_normalize``,
                         ``amv_warp_interp``, ``amv_window``
``amv_core@inline``      as ``amv_core``, with ``amv_stream_in``               62
``amv_inline_top``       ``amv_core``                                          2,960
=======================  ====================================================  =====================

The own logic of ``amv_qft_stripe`` holds the 952 fakeregfile_64x64 of its
stripe buffers, and that of ``amv_saliency`` the 512 macros of its rings.
``amv_inline_top`` keeps ``amv_panel_out`` inside, and ``amv_panel_out`` is
also laid out alone.

With its cell window behind a staged RAM tree, the binner has 56,200 cells
after synthesis, more than the flow takes whole. It is laid out as its own
logic, and the cell window ``amv_ram_tree`` alone at the size that the binner
gives it (see *Reduced sizes*). The assembly feeder has 40,389 cells whole,
and is laid out as its own logic with ``amv_asm_feed_words`` (9,031 cells)
laid out alone.

Two limits of this scheme should be kept in mind. A box that its parent
instantiates with other parameters than the box's defaults is laid out only
at its defaults, or at the sizes of ``pnr/parameters.txt``. The nine stages
of ``amv_fft``, for example, differ in their ``STAGE`` parameter, and only
the default stage is laid out alone. Each unit also meets its port budgets
alone. A path that leaves one box, crosses the own logic of its parent and
enters another box is timed in three parts, each against the budgets at its
own ports, and the units are not assembled into one layout that times it
whole.

The equivalence check of a unit whose registers take their reset from a
synchronizer inside the unit or inside one of its boxes runs without the
checker's rule on glitches of control nets (``PNR_RESET_SYNC_UNITS``, see
``tools/README.rst``). These units are ``amv_axi_guard``, ``amv_panel_out``,
``amv_inline_top``, both forms of ``amv_core``, ``amv_solve_stage`` and
``amv_analysis_stage@inline``. The registers of ``amv_core`` take their
reset from the synchronizer of the port guard, and with the rule on the check
stopped undecided on ``axi_error_event_q``. The solve stage and the inline
analysis stage clear their units through a synchronizer of their own
(``unit_clear``). With the rule off each is proved equal.

Reduced sizes
~~~~~~~~~~~~~

The file ``pnr/parameters.txt`` lists the units that are laid out at other
sizes than their defaults, each with its parameter overrides. ``make pnr``
passes them to the unit's synthesis and to the reference of its equivalence
check alike, so the routed netlist is proved equal to the RTL at the same
size, and it lays such a unit out whatever its cell count. The file
``parameters.txt`` in the unit's results folder records the overrides used.
Each reduced size keeps every pipeline stage and every kind of RAM wrapper of
the unit, and at least two of each replicated part.

======================  ==============================  ==============================  =====================
Unit                    Shipped size                    Reduced size                    Cells (syn)
======================  ==============================  ==============================  =====================
``amv_l1_cache``        64 entries                      32 entries                      182,369
                                                                                        (304,231 shipped)
``amv_window_port``     32 bank queues                  16 bank queues                  25,656 (49,126)
``amv_matcher``         16 bank lanes                   8 bank lanes                    25,999 (40,402)
``amv_ldlt_lanes``      112 lanes, 7 read groups        32 lanes, 2 read groups         20,552 (71,283)
``amv_pcs_dot``         112 lanes, 4 tree stages        8 lanes, 2 tree stages          25,696
``amv_map_store``       4 banks of 10,368 words,        4 banks of 3,072 words,         16,793 (47,927)
                        11 groups each                  3 groups each
``amv_window``          32 banks, retire queues         8 banks, retire queues          28,455 (159,144)
                        of 16 entries                   of 8 entries
======================  ==============================  ==============================  =====================

The window's cell counts are those of its own logic. At 16 banks, the size
at which the window port is laid out, that logic holds 80,299 cells, and at 8
banks with retire queues of 16 entries it holds 41,330. The bank address
grows to 17 bits (``ADDR_W``) for the 1,440 columns of each of the 8 banks.

The cell window of the binner, ``amv_ram_tree``, is not reduced. Its defaults
are not the binner's, so it is laid out at the size that the binner
instantiates (``WIDTH=256 DEPTH=3072 ADDR_W=12 GROUP_DEPTH=256 LEVELS=2``),
16 rows of 192 cells of 256 bits in twelve groups of 256 words.

The scalar product ``amv_pcs_dot`` is laid out at 8 lanes so that its
partial-carry-save adder ``amv_pcs_add``, which is combinational, is timed
between the registers of the adder tree. The eight lanes and the addend give
nine leaves and four adder levels in two tree stages of two levels each, the
most that one stage holds at 112 lanes (seven levels in four stages). Laid
out alone, the adder ran from an input budget of 667 ps to an output budget
of 667 ps, a path that no register of the chip drives, and missed setup by
75.3 ps. The reduced unit also holds every stage of the lanes
(``amv_pcs_lane``) and the output packing (``amv_fp_pack``).

The L1 cache cannot go below 32 entries. A group of 24 lanes can miss on every
lane, and the cache waits until that many entries are free before it merges
the group, so a cache of fewer than 24 entries would hang. The compare of 24
lanes against 32 entries keeps the unit above 40,000 cells. It holds no RAM
wrapper. The window port keeps its bank queues at full depth and width and
the slot arithmetic of a 48-row window. The matcher keeps both feature RAMs
(120 fakeregfile_64x64 macros), the distance pipeline of every lane, the four
coordinate multipliers and both output FIFOs. Its lane count became a module
parameter for this. At the shipped size the reference that the equivalence
check reads is the same text as before that change, and ``make unit-matcher``
passes.

The map store keeps its four banks, each a staged RAM with two register
levels and groups of 1,024 words, and its merge loop, at three groups a bank
in place of eleven. At full size it has 47,927 cells after synthesis, more
than the flow takes whole. Its bank depth became a module parameter
(``WORDS``) for this, with the shipped depth as its default.

The LDLT lane banks hold one RAM wrapper per lane, as deep as the lane count.
The wrapper picks the tiling of least footprint, so a bank of 32 words is one
fakeregfile_32x46, 33 to 64 words one fakeregfile_64x64, 65 to 96 words three
fakeregfile_32x46 and 97 to 128 words two fakeregfile_64x64, as at the shipped
size. No size below 97 lanes therefore keeps the shipped tiling, and the cell
count falls roughly with the lane count from 71,283 at 112 lanes, so 97 lanes
would stay far above 40,000 cells. The reduced unit keeps the wrapper, the
read groups and the operand paths, with 32 fakeregfile_32x46.

At the shipped size, with two fakeregfile_64x64 in each of its 112 lane banks,
the unit was laid out once from commit a7b92d6 by ``make pnr
UNITS=amv_ldlt_lanes PNR_PARAMETERS=/dev/null PNR_CELLS_MAX=100000``. It had
72,322 cells after synthesis and 216,300 after layout, which took 11 minutes
on three threads. It routes with no violation and is proved equal to its RTL,
with +0.8 ps of hold slack at the fast corner, but misses setup by 163.1 ps at
the slow corner. The latest path runs from the read select register of a lane
bank (``rd_fresh_q``) through the wrapper's read multiplexer to the output
``operand_a``, launched about 440 ps late by the unit's clock tree and held
to the 667 ps output budget.

Running the layout
~~~~~~~~~~~~~~~~~~

Run ``make pnr`` from the repository root with ``FLOW_HOME`` set to the
OpenROAD flow scripts. The default list of units is ``PNR_UNITS`` in the
Makefile, roughly from the smallest up, with the units of ``pnr/glue.txt``
other than the binner last. ``make pnr`` runs ``PNR_JOBS`` units at once (half the machine's cores,
rounded up, by default) and starts them from the end of the list, so the
largest units start first. Each unit runs on two threads (``SYN_THREADS``,
``NUM_CORES``). The layout flow of a unit runs its own make outside the job
server of ``make pnr``, so ``PNR_JOBS`` alone sets how many units run at
once. ``make pnr UNITS="amv_regs amv_fft"`` lays out the units named, and
``make pnr-unit-amv_regs`` lays out one unit and fails if it fails a check.
The units take the inline build's file list, which holds every module of both
builds.

In earlier runs, one unit at a time on three threads, each unit of 40,000
cells or fewer took up to about 2.5 GB and less than 8 minutes of layout, and
the reduced L1 cache took 4.0 GB, 40 minutes of layout and 22 minutes of
equivalence check. A whole ``make pnr`` has not yet run to its end in one call on the current
tree (see *Results*). With the own logic of the parents laid out, the units
of ``amv_qft_stripe`` and the reduced L1 cache are the longest, at about 160
and 35 minutes of layout on one and two threads.

The results of a unit go to ``build/pnr/<unit>/``:

======================================================  ==================================================
File                                                    Contents
======================================================  ==================================================
``syn/<unit>.v``, ``syn/synth.log``                     Netlist and log of the unit's synthesis
``syn/<unit>.boxes.v``, ``syn/glue.json``               Netlist with the black boxes and record of the
                                                        cut, for a unit of ``pnr/glue.txt``
``layout.log``, ``flow/logs/asap7/<unit>/base/``        Logs of the layout steps
``flow/reports/asap7/<unit>/base/unit_report.txt``      Figures of the routed unit
``flow/reports/asap7/<unit>/base/unit_setup_WC.txt``    Five latest paths at each corner, and likewise
                                                        for hold (``unit_hold_BC.txt``)
``flow/reports/asap7/<unit>/base/unit_crossing_*.txt``  Five latest paths between the clocks in each
                                                        direction at each corner (units with both
                                                        clocks)
``eq/eq.log``, ``equivalence.txt``                      Log and result of the equivalence check
``times.txt``                                           Seconds taken by each step
``parameters.txt``                                      Parameter overrides of the unit, or none, and
                                                        the number of its black boxes
======================================================  ==================================================

Each unit prints its steps as it runs and one line with its result. A unit
that fails does not stop the others, and once all have ended, ``make pnr``
prints a table of every unit and fails if a unit failed. A unit passes when
every one of the following holds:

* Every signal net with two pins or more has wires.
* The router leaves no violation.
* Every input and output port has a minimum and a maximum delay.
* Setup and hold slack are zero or more at the slow and the fast corner.
* In a unit with both clocks, paths run between them in each direction,
  and each meets its bound, in synthesis and at both corners of the layout.
* The routed netlist is proved equal to the RTL, with the same black boxes on
  both sides for a unit of ``pnr/glue.txt``.

A step that fails, or a figure missing from the report, fails the unit.

==========  ===========================================  =======================
Corner      Standard cells                               Use
==========  ===========================================  =======================
``WC``      ASAP7 RVT, SS NLDM                           Slow corner
``BC``      ASAP7 RVT, FF NLDM                           Fast corner
==========  ===========================================  =======================

The memory macros have one Liberty corner, which both corners read. Each
macro is placed with a halo of 2 um, the halo that the RAM wrapper counts
when it chooses between macros and flops. A unit with many ports gets a lower
utilization than the 40 % of the settings, or the 20 % of a unit of
``pnr/glue.txt``, so that its die edge holds every pin at about 0.125 um of
edge a pin (``pnr/floorplan_pins.tcl``).

Port budgets of a unit
~~~~~~~~~~~~~~~~~~~~~~

The unit's ports carry the port budgets of the constraints, on the core clock,
or on the panel clock for the panel ports. The maximum delays are 667 ps
(674 ps on the panel clock) from the ideal clock edge. The minimum delays are
30 ps on inputs and -30 ps on outputs, counted from the clock at the register
on the other side of the port. That register hangs on the same clock tree as
the unit, so the constraints add the clock insertion delay of the unit's own
tree to both minimum delays. Before the tree is built the clocks are ideal and
the insertion delay is zero.

The hook ``pnr/cts_hold.tcl`` runs after clock tree synthesis. It measures the
earliest rising clock edge at the unit's registers and macros over both
corners, reads the constraints again with that insertion delay
(``pnr/clock_insertion.tcl``), and then repairs setup and hold in place of the
flow's own repair at that step. The report measures the insertion delay again
on the routed tree with the extracted parasitics and times the unit with it.
The earliest register is the safe choice for inputs. At an output it assumes
that the register that takes the data is clocked no later than the unit's
earliest register, which a unit run cannot show.

The clock tree step holds the skew of each tree to 100 ps, with a reserve for
routing. Without that limit the trees of the units with many macros clocked
their latest registers up to about 340 ps after the earliest one. The hold
check adds the 60 ps of clock uncertainty, so inputs that end at late
registers still need delay buffers. The flow's hold
repair stops at a buffer limit of its own, so the hook repairs hold again
without that limit. Hold is repaired to a margin of 20 ps
(``HOLD_SLACK_MARGIN``), because the routed wires differ from the estimate
that the repair goes by and no hold repair runs after routing. A margin of
0 ps left -1.8 ps at the fast corner in ``amv_line_buffer`` and -0.9 ps in
``amv_frame_fetch``.

Macro pin edges
~~~~~~~~~~~~~~~

The platform's abstract of fakeregfile_128x64 has its signal pins on metal 4
at one edge, each 24 nm long, and its own metal 4 power stripes (96 nm wide)
start 48 nm inside that edge, 24 nm from the pin ends. The technology asks for
72 nm of space beside metal wider than 25 nm. Of the 210 signal pins, 52 lie
beside a stripe, among them ``ren_in``, ``raddr_in[3]``, ``raddr_in[6]`` and
``waddr_in[2]``, so a wire that reaches such a pin is closer to the stripe
than the rule allows, whatever the macro's place, orientation or halo. In the
abstracts of fakeregfile_64x64 and fakeregfile_32x46 no signal pin on metal 4
lies closer than 72 nm to the macro's own metal 4 power shapes, so the RAM
wrappers use only these two (see *Memories*).

While the wrappers still used fakeregfile_128x64, every unit that held it
failed on the router's violations at its pins (378 in ``amv_sobel``). A
routing blockage on metal 4 in front of the stripes left 1,091 violations in
``amv_sobel``, and vias inside the pins left 378. The abstract of a macro
that replaces these register files on a chip must be checked for the same
spacing.

The single-port fakeram7_2048x39 also starts its stripes 48 nm inside its pin
edge, but its metal 4 obstruction covers the whole macro from the edge, and
the 8 macros of ``amv_line_buffer`` routed with no violation.

Results
~~~~~~~

Measured by ``make pnr``, on a machine shared with other jobs. Each row
names the commit of the tree that was laid out. "Cells (syn)" is the cell
count after synthesis, "Cells" the standard cells of the routed unit without
fill and tap cells, and the area includes the macros. Slacks are in ps, at
the slow (WC) and fast (BC) corners, with the port budgets timed from the
routed tree. The units of ``pnr/parameters.txt`` are given at the sizes of
that file, and the units of ``pnr/glue.txt`` as their own logic.

All rows come from layouts with the settings of the current tree. A whole
``make pnr`` was started on commit 5cd9621. It stopped when the disk of the
machine filled, the units that had not finished were started again from the
same tree, and its rows of that commit are from those two calls. Rows of commit c05b827 are from runs of the same units one after
another earlier in that work, before the own logic of the parents was laid
out, and the RTL of those units has not changed since. The rows of
``amv_binner``, ``amv_ram_tree``, ``amv_asm_feeder`` and
``amv_asm_feed_words`` come from runs of those units alone while their split
was made (commits 1e663b8, 34ece8f and 0225bf6). ``amv_ewa_lane`` (commit
8092008) and ``amv_warp_fetch`` (commit 6d794f3) were laid out after the
change of their ports, and ``amv_window`` (bb4e3bf) after the change of its
round-robin pick. ``amv_saliency`` was laid out from the commit that staged
its ring, ada02d3, and again from bb4e3bf with the same figures.
``amv_qft_stripe`` was laid out from the commit that staged its buffers,
b802a44, and not again from the merged tree. The figures of ``amv_ewa_lane`` after the
change do not include its area, which that run did not record.

=============================  ===========  =======  ==========  ========  =======  ========  =======  ==========  ===========  ======  =======
Unit                           Cells (syn)  Cells    Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  Violations  Equivalence  Result  Commit
=============================  ===========  =======  ==========  ========  =======  ========  =======  ==========  ===========  ======  =======
``amv_watchdog``               232          362      41          +231.5    +70.5    +601.0    +18.9    0           Proved       Pass    c05b827
``amv_unpack``                 516          1,200    133         +128.6    +66.4    +558.4    +19.3    0           Proved       Pass    c05b827
``amv_sobel``                  897          2,568    2,114       +67.8     +38.3    +176.2    +17.3    0           Proved       Pass    c05b827
``amv_stream_in``              1,474        2,815    325         +350.6    +50.3    +660.4    +18.8    0           Proved       Pass    c05b827
``amv_fp_mul``                 1,749        2,483    306         +40.7     +48.0    +509.4    +19.1    0           Proved       Pass    c05b827
``amv_axi_rd_arb``             1,836        5,390    560         +9.8      +47.6    +144.8    +18.4    0           Proved       Pass    c05b827
``amv_line_buffer``            2,088        4,891    27,647      +56.3     +51.8    +181.4    +7.4     0           Proved       Pass    c05b827
``amv_scene_cut``              12,940       67,121   80,092      +177.4    +60.5    +565.1    +10.7    0           Proved       Pass    c05b827
``amv_box_filter``             3,794        24,621   35,460      +65.8     +49.4    +174.9    +13.2    0           Proved       Pass    c05b827
``amv_panel_out``              2,924        5,102    644         +27.7     +57.8    +164.7    +18.6    0           Proved       Pass    c05b827
``amv_axi_guard``              3,088        9,390    1,004       +47.5     +53.2    +168.8    +18.0    0           Proved       Pass    c05b827
``amv_axi_wr_arb``             3,121        8,783    896         +16.5     +73.9    +148.8    +9.4     0           Proved       Pass    c05b827
``amv_solver_ly_write``        3,877        10,113   1,679       +15.2     +62.3    +177.5    +14.5    0           Proved       Pass    c05b827
``amv_frame_fetch``            4,575        11,711   1,883       +39.8     +43.1    +558.5    +18.4    0           Proved       Pass    c05b827
``amv_frame_writer``           6,636        13,534   2,260       +35.9     +67.5    +569.2    +15.0    0           Proved       Pass    c05b827
``amv_fp_recip``               7,847        13,715   1,703       +61.7     +61.2    +550.7    +18.4    0           Proved       Pass    c05b827
``amv_ldlt_record``            7,919        15,701   3,681       +384.7    +72.3    +653.2    +14.8    0           Proved       Pass    c05b827
``amv_solver_ly_read``         9,258        20,351   6,002       +65.3     +81.5    +186.2    +15.5    0           Proved       Pass    c05b827
``amv_frame_sched``            9,666        28,748   3,014       +19.5     +24.4    +157.2    +12.3    0           Proved       Pass    c05b827
``amv_solver_warp_write``      9,582        17,570   2,127       +16.3     +56.4    +168.2    +17.7    0           Proved       Pass    c05b827
``amv_normalize``              11,579       17,344   2,092       +70.2     +58.8    +187.0    +16.6    0           Proved       Pass    c05b827
``amv_regs``                   13,091       23,790   3,002       +44.0     +35.7    +178.4    +14.8    0           Proved       Pass    c05b827
``amv_scaler``                 14,474       29,408   14,532      +32.8     +60.1    +497.3    +14.2    0           Proved       Pass    c05b827
``amv_grid_sample``            14,312       23,844   7,980       +85.8     +70.1    +534.6    +13.5    0           Proved       Pass    c05b827
``amv_features``               34,357       86,672   63,268      +86.3     +43.6    +469.8    +12.7    0           Proved       Pass    c05b827
``amv_binner``                 29,329       53,936   7,264       +66.8     +64.2    +540.1    +14.8    0           Proved       Pass    1e663b8
``amv_ram_tree``               27,539       74,506   53,153      +248.9    +53.1    +560.7    +10.6    0           Proved       Pass    34ece8f
``amv_asm_feed_words``         9,031        16,429   2,074       +28.3     +52.4    +514.7    +15.7    0           Proved       Pass    0225bf6
``amv_asm_core``               36,621       59,545   12,280      +73.1     +38.6    +534.9    +4.0     0           Proved       Pass    c05b827
``amv_asm_feeder``             31,520       70,491   10,782      +16.4     +29.7    +457.0    +12.1    0           Proved       Pass    0225bf6
``amv_matcher``                28,066       66,922   35,419      +14.3     +63.3    +186.2    +16.7    0           Proved       Pass    c05b827
``amv_ewa_lattice``            979          2,129    251         +459.0    +56.1    +709.6    +17.9    0           Proved       Pass    c05b827
``amv_ewa_mul``                1,020        1,571    183         +30.8     +65.2    +505.3    +19.2    0           Proved       Pass    c05b827
``amv_ewa_lane``               8,749        13,242   -           +59.9     +56.0    +526.2    +17.0    0           Proved       Pass    8092008
``amv_warp_fetch``             3,919        10,891   6,695       +9.7      +59.1    +503.1    +10.9    0           Proved       Pass    6d794f3
``amv_warp_axis``              10,799       16,805   2,176       +29.5     +55.0    +503.8    +16.6    0           Proved       Pass    c05b827
``amv_warp_view``              8,811        14,238   1,808       +13.2     +47.5    +500.6    +16.6    0           Proved       Pass    c05b827
``amv_map_store``              16,793       49,109   49,950      +47.2     +69.2    +174.5    +6.7     0           Proved       Pass    c05b827
``amv_window_queue``           1,341        2,683    309         +193.4    +49.4    +588.9    +19.8    0           Proved       Pass    5cd9621
``amv_window_sums``            16,321       38,999   4,917       +62.9     +40.0    +616.0    +18.1    0           Proved       Pass    5cd9621
``amv_window_port``            25,656       43,813   5,412       +49.6     +44.4    +163.1    +13.5    0           Proved       Pass    c05b827
``amv_window_bank``            26,958       97,062   135,405     +109.9    +86.9    +458.3    +3.0     0           Proved       Pass    c05b827
``amv_phase_norm``             15,969       24,652   3,115       +27.3     +36.7    +511.0    +16.9    0           Proved       Pass    5cd9621
``amv_sal_mul``                1,395        1,963    236         +21.9     +67.6    +499.2    +18.9    0           Proved       Pass    5cd9621
``amv_fft_stage``              6,378        8,810    2,007       +42.5     +51.0    +495.4    +17.4    0           Proved       Pass    5cd9621
``amv_pcs_lane``               2,740        4,327    512         +150.2    +61.2    +738.3    +18.7    0           Proved       Pass    5cd9621
``amv_pcs_dot``                25,696       36,650   4,696       +111.7    +49.5    +675.6    +16.3    0           Proved       Pass    5cd9621
``amv_fp_pack``                954          1,666    203         +23.8     +51.5    +518.6    +18.5    0           Proved       Pass    5cd9621
``amv_fp_to_fixed``            401          753      81          +321.7    +49.5    +738.6    +19.4    0           Proved       Pass    5cd9621
``amv_ldlt_lanes``             20,552       52,157   8,652       +223.7    +18.8    +489.6    +14.5    0           Proved       Pass    5cd9621
``amv_l1_cache``               182,369      277,190  31,132      +56.3     +46.1    +538.1    +15.0    0           Proved       Pass    c05b827
``amv_core``                   107          464      35          +21.9     +65.9    +154.1    +21.0    0           Proved       Pass    5cd9621
``amv_solver_mem``             79           213      21          +22.1     +65.2    +150.1    +19.4    0           Proved       Pass    5cd9621
``amv_fft``                    218          918      90          +38.4     +64.3    +161.7    +19.1    0           Proved       Pass    5cd9621
``amv_inline_top``             2,960        5,816    680         +21.8     +70.2    +178.4    +18.3    0           Proved       Pass    5cd9621
``amv_analysis_stage``         782          1,867    210         +75.6     +49.8    +182.3    +17.7    0           Proved       Pass    5cd9621
``amv_solve_stage``            658          1,531    165         +46.6     +66.1    +161.9    +19.6    0           Proved       Pass    5cd9621
``amv_render_stage``           1,177        2,356    296         +18.7     +42.9    +492.1    +18.3    0           Proved       Pass    5cd9621
``amv_ldlt_engine``            4,426        8,992    1,021       +15.8     +52.8    +150.4    +18.0    0           Proved       Pass    5cd9621
``amv_ewa_unit``               5,403        20,016   2,032       +39.8     +24.7    +158.2    +10.0    0           Proved       Pass    5cd9621
``amv_ewa_raster``             14,351       37,298   3,955       +81.7     +13.6    +182.0    +9.4     0           Proved       Pass    5cd9621
``amv_saliency``               15,424       89,899   126,779     -9.9      +76.0    +139.0    +0.2     0           Proved       Fail    bb4e3bf
``amv_warp_interp``            15,677       48,294   6,820       +56.7     +56.5    +168.9    +10.7    0           Proved       Pass    5cd9621
``amv_back_sub``               27,445       65,362   7,074       +9.9      +19.4    +131.6    +6.8     0           Proved       Pass    5cd9621
``amv_ewa_setup``              27,886       47,110   5,633       +77.6     +29.5    +183.0    +13.1    0           Proved       Pass    5cd9621
``amv_qft_stripe``             32,191       186,720  237,931     -670.8    +33.2    -8.5      -4.9     302         Proved       Fail    b802a44
``amv_window``                 28,455       56,853   6,591       +7.5      +39.1    +145.3    +3.5     0           Proved       Pass    bb4e3bf
``amv_regs@inline``            12,921       23,784   2,988       +22.7     +34.1    +178.6    +10.5    0           Proved       Pass    5cd9621
``amv_frame_sched@inline``     10,296       24,845   2,646       +4.0      +41.9    +152.6    +8.5     0           Proved       Pass    5cd9621
``amv_core@inline``            62           378      33          +22.0     +58.2    +155.6    +19.3    0           Proved       Pass    5cd9621
``amv_analysis_stage@inline``  1,119        2,424    275         +27.3     +40.0    +157.5    +18.7    0           Proved       Pass    5cd9621
``amv_render_stage@inline``    1,683        3,007    349         +34.2     +46.5    +179.8    +18.0    0           Proved       Pass    5cd9621
=============================  ===========  =======  ==========  ========  =======  ========  =======  ==========  ===========  ======  =======

``amv_panel_out`` and ``amv_inline_top``, which holds it, are the units with
paths between the two clocks. Against the maximum delay of *Timing exceptions*
those of ``amv_panel_out`` keep +895.7 ps from ``clk`` to ``panel_clk`` and
+908.8 ps back after routing, and +488.2 ps and +939.1 ps in its synthesis.
Those of ``amv_inline_top`` keep +621.7 ps from ``clk`` to ``panel_clk`` and
+1,404.7 ps back after routing, and +1,021.6 ps and +1,471.9 ps in its
synthesis.
``pnr/check.py`` fails a unit with two clocks whose synthesis or layout report
has no crossing section.

A unit laid out alone takes its default parameters, or those of
``pnr/parameters.txt``, which are not always the parameters that its parent
gives it. ``amv_ewa_mul``, for example, is 16 x 16 bits unsigned by default.
The parent's box is the instance at the parent's parameters, so the
submodule laid out alone can differ from it in its widths.

Every one of the seven units at reduced sizes passes every check. The matcher's
synthesis estimate missed the clock by 115 ps (139 ps at full size) on the
path from the input ``cfg_step_x`` through the 667 ps input budget into the
first stage of a coordinate multiplier, and the layout's repair closed it.

Every unit that held fakeregfile_128x64 now routes with no router violation.
Laid out from commit c13da67, ``amv_sobel``, ``amv_solver_ly_read``,
``amv_grid_sample``, ``amv_asm_core``, ``amv_warp_fetch``, ``amv_fft_stage``
and ``amv_binner`` passed every check, and so did ``amv_ldlt_record``, whose
record RAMs now take one fakeregfile_64x64 each in place of two
fakeregfile_32x46, and ``amv_pcs_dot`` at 8 lanes. Four units missed setup at
the slow corner on paths from an input port. In each, the register at the end
of the path was clocked about 150 ps to 340 ps after the unit's earliest
register, from which the minimum input delay is counted, so the hold repair
put up to about 1.1 ns of buffers into the path (``amv_features``), which then
missed setup behind the 667 ps input budget. The clock tree step now holds
the skew of every tree to 100 ps (``tools/README.rst``), and these units were
laid out again from commit a7b92d6:

====================  ==============================================  ===============  ===============
Unit                  Latest path at the slow corner                  Setup WC         Setup WC
                                                                      (c13da67)        (a7b92d6)
====================  ==============================================  ===============  ===============
``amv_scaler``        ``cfg_step_y`` into the first stage of the      -4.8 ps          +32.8 ps
                      vertical pass multiplier
``amv_matcher``       ``cfg_step_x`` into the first stage of a        -4.7 ps          +14.3 ps
                      coordinate multiplier
``amv_features``      ``pix_data`` into the row counter ``y_count``   -69.5 ps         +86.3 ps
``amv_box_filter``    ``box_width`` into the column count             -24.4 ps         +65.8 ps
                      ``ext_col``
====================  ==============================================  ===============  ===============

The three units whose RAM wrappers held hundreds of macros behind one
address register now pass every check with their RAMs staged, each laid out
in about five minutes of layout on two or three threads:

=====================  ===================================  ======================  ===================
Unit                   Staged RAM                           Before staging          After staging
=====================  ===================================  ======================  ===================
``amv_window_bank``    540 fakeregfile_64x64 at the         Setup WC -4,937 ps,     Setup WC +109.9 ps,
                       default depth of 34,560 words,       stopped in the router   hold BC +3.0 ps
                       17 groups of 2,048, 2 levels
``amv_map_store``      4 banks of 3,072 words (reduced),    Stopped in macro        Setup WC +47.2 ps,
                       3 groups of 1,024 each, 2 levels     placement (full size)   hold BC +6.7 ps
``amv_scene_cut``      320 fakeregfile_64x64, 11 groups     Setup WC -21,515.8 ps   Setup WC +177.4 ps,
                       of 2,048 words, 2 levels                                     hold BC +10.7 ps
=====================  ===================================  ======================  ===================

The window bank is laid out whole, at 26,958 cells after synthesis. In the
scene-cut detector the write address register ``addr_s1`` drove the address
pins of all 324 macros, and the wire to the farthest took 22.6 ns. Its last
group of 256 words is now built from flops, so the unit holds 320 macros.
The hold slack of the window bank at the fast corner, +3.0 ps, is the smallest
of every unit that passes.

The insertion delays measured on the routed trees lie between 14 ps and
155 ps in the earlier runs and between 46 ps and 219 ps in the runs of
commits c13da67 and a7b92d6. Taking the earliest register as the other side
of a port removed few hold buffers, because most input paths end at
registers that the tree clocks later and the hold check adds the 60 ps of
clock uncertainty. The flow inserted 8,404 hold buffers in ``amv_regs``,
6,702 in ``amv_ldlt_record`` and 18,480 in ``amv_asm_core`` in the earlier
runs, against about 8,700, 7,100 and 18,800 with the budgets from the ideal
edge and no margin.

On three threads the layouts of the rows of commits c13da67 and a7b92d6 took
from 28 s (``amv_sobel``) to 7.4 minutes (``amv_features``) of wall clock each,
and their equivalence checks less than a minute each.

Open paths
----------

The first run of the memory-to-memory build missed the core clock by 1,481 ps in
the sliding window (``amv_window``), whose discarded-weight sum added the old
weights of all 16 banks and accumulated them in one cycle. The window's sums
are now pipelined over two stages. The second full run gave the paths below,
and each now has a fix in the RTL:

=====================================  =======================  ==========  ==========================================
Path                                   Module                   Slack (ps)  Fix
=====================================  =======================  ==========  ==========================================
Stripe RAM read data into the          ``amv_qft_stripe``       -226        Read data registered before the
squarer (memory-to-memory build)                                            arithmetic and the squarers
``e0_valid`` to the read enable of     ``amv_ldlt_engine``,     -29         Banks in macros, and one read enable and
the 112 lane banks                     ``amv_ldlt_lanes``                   read row register for every 16 banks
``vin_tuser`` to ``vin_tready``        ``amv_stream_in``        -16         Not fixed here
Adder tree, level 2 to level 4 sums    ``amv_pcs_dot``          -7          Segments of 8 bits instead of 12
=====================================  =======================  ==========  ==========================================

The stripe unit now registers the words read from its stripe, ring and row
RAMs, and clears zeroed points as it registers them. Two paths behind them
missed once the RAM path was gone, and each now has register copies. The phase
normalization gives each of its four scaling multipliers its own copy of the
reciprocal, and every FFT stage has its own copy of the halving mode. The
stripe pipeline and the phase normalization are one cycle longer each, and the
saliency output is unchanged (``make unit-saliency``).

The stream input refuses an early start of frame by dropping ``vin_tready`` in
the same cycle, so ``vin_tready`` depends on ``vin_tuser`` through logic. With
40% of the period taken outside the block on each side, 333 ps remain for that
path. A register slice at the input, or a smaller port budget for this path,
is needed, and either is a change at the port that the interface specification
must state.

Module runs
~~~~~~~~~~~

Each fix was checked with ``make synth-module`` at the slow corner on two
threads, before and after the change. The table gives the layout estimate of
the module's worst slack and the latest path that ``estimate.txt`` lists.
``amv_pcs_dot`` holds no RAM wrapper, and the script then stopped when it found
none to keep, so it was run with that one line removed from a copy of the
script. The script now names the wrapper by a pattern, so a module without one
runs with the script unchanged.
``amv_back_sub`` holds the same scalar product with the script unchanged.

====================  ==========  ==========  ====================================================
Module                Before      After       Latest path after the change
====================  ==========  ==========  ====================================================
``amv_qft_stripe``    -115 ps     0 ps        FFT twiddle multiply, second stage (was the input
                                              port ``ring_rd_data`` to the quaternion channels)
``amv_saliency``      +22 ps      -1 ps       Grid sampler multiply, second stage
``amv_ldlt_engine``   +17 ps      +8 ps       Lane multiplier, first stage
``amv_pcs_dot``       -2 ps       -33 ps      Lane multiplier, first stage
``amv_back_sub``      +22 ps      -15 ps      Lane multiplier, first stage
``amv_ldlt_record``   +60 ps      +37 ps      ``out_ready`` to the output FIFO
``amv_asm_core``      +37 ps      +3 ps       Multiplier of the MAC lane, first stage
``amv_asm_feeder``    +19 ps      +5 ps       Word unit multiplier, first stage
``amv_binner``        -159 ps     -159 ps     Input port ``cfg_recip_x`` to its multiplier
====================  ==========  ==========  ====================================================

Each fixed path has left the list of latest paths:

* In ``amv_ldlt_engine`` the path from ``e0_valid`` to a lane bank read enable
  was the module's latest at -21 ps. After the change no read enable or read
  row path is among the latest. The latest path at the border of a lane bank
  is now its write enable, at -6 ps against the wrapper's estimated share.
* In ``amv_pcs_dot`` the latest register path ran from the level 2 to the
  level 4 sums at +6 ps. After the change the four latest register paths are
  all in the lane multipliers, at +6 ps to +10 ps, so every adder tree path
  has more than 10 ps.
* In ``amv_qft_stripe`` the input port ``ring_rd_data`` stood for the late ring
  RAM in front of the channel arithmetic. The port now goes straight into a
  register.

The remaining misses are on paths that these changes did not touch. The
timing of unchanged logic moves by 35 ps or more when other parts of the module
change. The multipliers of
``amv_asm_core`` went from +37 ps to +3 ps when only its data queue changed,
and the FFT twiddle multipliers of ``amv_qft_stripe`` had more than +28 ps in
one run after the change and -25 ps in the next, so a module figure within
that spread says little. The binner's figure comes from its configuration
ports, which are static registers inside the build.

Registers at the macro pins
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three latest paths of the last full runs before this change ended at a
macro pin or behind a late compare, and each now starts at a register:

* The assembly core reads its program RAM at ``read_addr``, a register that
  holds the address after the instruction in decode. The branch target or the
  next address is loaded into it in the cycle of the issue decision, so the
  decision no longer reaches the RAM address. A stalled instruction stays at
  the RAM output because ``rd_en`` is then low and the wrapper holds its last
  word. The program RAM is built with ``READ_EVERY_CYCLE`` (see *Memories*),
  so ``rd_en`` reached only the wrapper's row select and hold registers, and
  since the later change only one register.
  A taken branch still costs one cycle and ``make unit-asm_feed_cap`` still
  gives 96 cycles per vertex.
* The LDLT record buffer reads its RAM at ``read_addr``, a register that
  counts through the 56 words of the four slots in order and wraps, in place
  of the slot times 14 plus the beat.
* The L1 cache compares the addresses of the next group one cycle ahead and
  registers the result in ``address_match``, one flag for each lane and entry.
  The compare takes the entry addresses as they will be after that cycle's
  fills (``entry_addr_next``, which also loads ``entry_addr``), so the flags
  equal the compare of ``compare_addr`` and ``entry_addr`` in the next cycle
  exactly and the cache keeps its cycle behaviour. The hit flags and the miss
  count then start from these flags. The fill of each entry is found from the
  lane's offset and the entry's distance from ``tail`` side by side, instead
  of the slot sum followed by its decode.

Each change was run with ``make synth-module`` at the slow corner on two
threads. The table gives the layout estimate of the module and the latest
path over the module and its RAM wrappers, taken from ``estimate.txt``.

====================  ===============  ===============  ==========================================
Module                Before           After            Latest path after the change
====================  ===============  ===============  ==========================================
``amv_asm_core``      +26 ps, wrapper  +27 ps, wrapper  ``rd_en`` of the program RAM to its row
                      -30.0 ps         -13.9 ps         select register
``amv_ldlt_record``   +37 ps, wrapper  +66 ps, wrapper  Write address port of the record RAM,
                      +5.2 ps          +5.2 ps          which comes from the engine's ports
``amv_l1_cache``      +16 ps           +46 ps           ``compare_addr`` through the compare with
                                                        the merging group's misses to the merged
                                                        entry values
====================  ===============  ===============  ==========================================

With the fill slot summed and then decoded in front of the match flags, the
L1 cache gave +11 ps, from ``tail`` to the match flags, before the offset and
the distance were found side by side. The L1 cache module took 1.08 GB and
305,986 cells after the change, against 1.21 GB and 304,231 cells before it.

``make synth-module TOP=amv_ldlt_engine``, which holds the record buffer with
its real write side, gave +1 ps for the engine. The record RAM's latest border
path there is its write address at +5.2 ps, and the engine's lane bank write
enable is at -6.3 ps by the same border estimate.

No read pin of the program RAM or the record RAM is among the latest paths
after the change. The issue decision of the assembly core still arrives late,
and the wrappers that it reaches are now the latest in the module:

=====================================================  ==========
Path in ``amv_asm_core`` after the change              Slack
=====================================================  ==========
Program RAM ``rd_en`` to its row select register       -13.9 ps
Data queue RAM ``rd_en`` to the macro read enable      -9.5 ps
Configuration queue RAM ``wr_en`` to its flop words    -8.9 ps
Data queue RAM ``wr_en`` to the macro write enable     -6.4 ps
=====================================================  ==========

The data and configuration queues are ``amv_sync_fifo`` instances, whose RAM
read and write enables depended on the pop, which follows the issue decision.
The same estimate gave -9.5 ps and -6.4 ps on the data queue before the
change. These paths were taken off the issue decision afterwards (see *Issue
decision off the macro pins*).

Issue decision off the macro pins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every macro pin and RAM enable of the assembly core is now driven from
registers, and the core keeps its cycle behaviour at its ports:

* With ``READ_EVERY_CYCLE`` set, the wrapper's row select register loads from
  the read address alone, and the registered ``rd_en`` gates it when the row
  is merged into ``rd_data``. ``rd_en`` then reaches one flop
  (``rd_fresh_q``).
* ``amv_sync_fifo`` takes the parameter ``LATE_POP``. When it is set, the read
  ahead no longer counts the pop of the same cycle, and a head buffer of three
  words keeps one word per cycle. The RAM read and write enables then come from
  the FIFO's registers and from ``in_valid``. The core sets it on its data and
  configuration queues. Every other FIFO keeps the default form.
* The matrix RAM reads in every cycle. A store is registered at issue
  (``store_valid``, ``store_addr``, ``store_data``) and written in the next
  cycle. A load issued in that cycle at the same word takes ``store_data``
  instead of the RAM word, so a load still sees a store of the cycle before,
  as the instruction set requires.
* The neighbour slots (``slot_one``, ``slot_hm1``, ``slot_h``, ``slot_h1``)
  are kept summed with the vertex base, so the matrix address is a choice of
  registers behind the decode, with no adder.

Measured by ``make synth-module TOP=amv_asm_core``:

==============================================  ============  ============
Figure                                          Before        After
==============================================  ============  ============
Worst slack, layout estimate of the module      +27 ps        +12 ps
Program RAM border, latest path                 -13.9 ps      +1.1 ps
Configuration queue RAM ``wr_en`` border        -8.9 ps       +103 ps
Data queue RAM ``rd_en`` and ``wr_en`` border   -9.5, -6.4    -9.5, -6.4
Matrix RAM border, latest path                  -0.4 ps       +5.9 ps
Record queue RAM ``wr_en`` border               +0.6 ps       +1.7 ps
Registers                                       8,116         8,240
Area (um2)                                      8,311.7       8,361.2
==============================================  ============  ============

The module figure covers the paths across the wrapper borders with their real
arrival times. The border figures are each wrapper's own estimate against the
share of the period that synthesis guessed for its ports. The data queue
figures did not move by a picosecond, while the logic in front of those ports
went from the issue decision to the FIFO's registers, so they measure the
guess and not the path. A path report of the whole netlist before repair,
added to a scratch copy of the synthesis script for this check, gives these
slacks at the macro pins after the change:

=================================================  ==============================  ==========
Macro pin                                          Start of the latest path        Slack
=================================================  ==============================  ==========
Data queue read enable                             ``ram_count`` register          +1,265 ps
Data queue write enable                            Input port ``data_valid``       +693 ps
Matrix write enable                                ``store_addr`` register         +1,277 ps
Matrix write address                               ``store_addr`` register         +1,164 ps
Matrix read address                                Program RAM output (decode)     +552 ps
Program read address                               ``read_addr`` register          +1,328 ps
Program and matrix read enables                    tied high                       none
=================================================  ==============================  ==========

Before the store change, the same timing gave -111 ps at the matrix write
enable and -105 ps at its read enable, both behind the issue decision. The
issue decision now ends at flops only. The matrix read address is the one
macro pin left behind logic, the decode of the instruction that the program
RAM gives at the start of the cycle.

``make unit-asm_core`` gives 95 cycles per vertex at the cap and
``make unit-asm_feed_cap`` 96, as before the change. The unit test now also
runs a program of matrix loads right behind stores (``forward.asm``) against
the model. A copy of the core without the store forwarding, and one that
forwards whatever the address, each fail the test. ``make unit-sync_fifo``
runs each of its FIFO shapes in both forms, and the FIFO proof gained the
tasks ``late2`` and ``late4``.

Multiplier stages
~~~~~~~~~~~~~~~~~

After these fixes the latest paths of five modules lay in two multipliers:

* In the lane multiplier (``amv_mul_24x24``, first stage) each operand
  register bit drove the recoding of two 12x12 products, and its fan-out took
  about 340 ps of the stage.
* In ``amv_sal_mul`` and ``amv_fft_mul`` the second stage added the shifted
  upper product with one carry across the product width, which synthesis built
  as a chain of about 26 full adders.

Both were restructured, with the same latency and bit-exact results:

* The scalar-product lane passes its significands straight to
  ``amv_mul_24x24`` with ``COPY_INPUTS`` set. The multiplier registers a
  separate copy of the operand halves for each of its four products, in the
  cycle in which the lane registers the exponents and signs.
* ``amv_sal_mul`` and ``amv_fft_mul`` add the middle segment of the upper half,
  form the top segment for a carry in of 0 and of 1, and let the middle carry
  choose.

The runs were made as above, at the slow corner on two threads, with
``amv_pcs_dot`` again run from a copy of the script without the RAM wrapper
step. The figures before the change are those of the previous table.

====================  ==========  ==========  ==============================================
Module                Before      After       Latest path after the change
====================  ==========  ==========  ==============================================
``amv_ldlt_engine``   +8 ps       +2 ps       Lane multiplier, first stage, from a copy
``amv_pcs_dot``       -33 ps      +15 ps      Lane multiplier, first stage, from a copy
``amv_back_sub``      -15 ps      -107 ps     Input port ``aborting`` to ``columns_left``
                                              (lane multiplier +3 ps)
``amv_saliency``      -1 ps       +22 ps      Phase normalization scaling multiplier, first
                                              stage
``amv_qft_stripe``    0 ps        -12 ps      FFT twiddle multiply, first stage
====================  ==========  ==========  ==============================================

None of the modules reaches +50 ps. Synthesis keeps no margin of its own. It
builds each path only as fast as the period requires and spends the time left
on area, so a module's worst slack tends to stay within a few tens of
picoseconds of zero even where the RTL shortens its latest path. In a trial
with nine 8x8 products, described below, the lane alone (``amv_pcs_lane``) met
the clock with 232 ps to spare, but the same logic ended at +12 ps inside
``amv_pcs_dot``.

To see what each form allows, the modules were also synthesized from a copy of
the constraints with the clock uncertainty raised from 60 ps to 110 ps, which
asks for 50 ps more on every path. The table gives the worst slack of these
runs against the real constraints, that is their own figure plus 50 ps.

====================  ==========  ==========  ==============================================
Module                Before      After       Latest path after the change
====================  ==========  ==========  ==============================================
``amv_ldlt_engine``   +4 ps       +49 ps      Lane multiplier, first stage, from a copy
``amv_pcs_dot``       +57 ps      +51 ps      Lane multiplier, first stage, from a copy
``amv_back_sub``      -70 ps      +14 ps      Input port ``aborting`` to ``columns_left``
                                              (lane multiplier +50 ps)
``amv_saliency``      +34 ps      +56 ps      FFT twiddle multiply, first stage
``amv_qft_stripe``    +5 ps       +19 ps      Squarer multiply, first stage
====================  ==========  ==========  ==============================================

Before the change, the lane multiplier was the latest path of all three solver
modules in these runs, and in ``amv_back_sub`` it still missed the real clock
by 70 ps. After the change the multiplier reaches about +50 ps in each of
them when the constraints ask for it. The margin can therefore be
had, but only by asking synthesis for it, for example with 50 ps more clock
uncertainty or a path margin on the multiplier stages in
``syn/constraints.sdc``. That is a change of the constraints for every module
and was not made here.

Two kinds of path stay short of +50 ps in those runs. The input ``aborting``
of ``amv_back_sub`` reaches a 15-bit decrement of ``columns_left`` behind the
667 ps port budget, so its figure depends on how late that signal is inside the
build, which a module run does not show. The decrement no longer waits on
``aborting`` (see *Back substitution abort*). In the
stripe unit the first stages of the FFT twiddle multiply and of the squarers
are the latest. A register copy of the twiddle for each multiplier was tried
and was not kept, because the first stage of the twiddle multiply stayed the
latest path, at -12 ps in the normal run and +9 ps when 50 ps more were asked
for. That stage forms a 22 x 10 product in one cycle. A third stage in the
twiddle multiply, which makes every FFT stage one cycle longer, is the next
step there.

The copies cost registers. ``amv_pcs_dot`` grew from 45,767 um2 and 51,391
registers to 47,712 um2 and 56,613 registers, and ``amv_ldlt_engine`` from
91,134 um2 to 93,633 um2. A form with nine 8x8 products and a copy for each
reached +12 ps in ``amv_pcs_dot`` and +91 ps in ``amv_ldlt_engine``, but for
53,432 um2 and 99,539 um2, and it was dropped. Asked for 50 ps more, that form
reached +54 ps in ``amv_ldlt_engine`` and +100 ps in ``amv_back_sub``, so it is
the one to take if the lane multiplier must keep more margin than the copies
give.

L1 cache compare
~~~~~~~~~~~~~~~~

A later full ``make synth`` of the memory-to-memory build missed the core clock
by 111 ps, and its latest path lay in ``amv_l1_cache``. It ran from
``group_stale`` through the select between the waiting group and the next
group, whose select line fanned out to every lane (about 450 ps of buffer
tree), then through the 24 x 64 address compare and the miss ranking into
``group_miss_count``. The cache was changed as follows, with the same cycle
behaviour:

* The lane addresses and mask to compare are held in registers of their own
  (``compare_addr``, ``compare_mask``). They are loaded with the waiting group
  when it goes stale and with the next group otherwise, so no select sits in
  front of the compare. The input skid buffer is written out in the cache for
  this, because these registers are loaded from its skid word and input.
* The misses are found and ranked both for a merge in the current cycle and for
  none. The merge flag, which arrives late behind the fit test, only selects
  between the two results.
* The rank of a lane within its block of six and the base of each block are
  registered apart, and the merge stage adds them when it forms the slots.
* The match against the entries that the merge stage allocates reads its own
  copy of that stage's addresses (``group_addr``).

Measured by ``make synth-module TOP=amv_l1_cache``:

====================================  ================  ================
Figure                                Before            After
====================================  ================  ================
Worst slack, layout estimate          +10 ps            +16 ps
Spare time of a build for speed       None reported     About 467 ps
Worst slack before repair             -175 ps           -326 ps
Registers                             13,228            14,463
Area (um2)                            34,346            39,344
====================================  ================  ================

The estimate stays near zero in both runs because synthesis spends spare time
on area. Before the change the run needed all its speed to meet the clock.
After it, the run reports that a build for speed would have about 467 ps to
spare, by a rough guess that leaves out loads. The latest path of the estimate
now runs from an entry address through the compare and the ranking into
``group_miss_count``. The slack before repair got worse. Its latest path
starts with the unbuffered fan-out of an entry address to the 24 lane
compares, about 540 ps, which repair buffers.
In the later full runs the L1 cache compare is no longer among the latest
paths (*Results* of the full builds above).

``make unit-l1_cache`` gives the same counts as before the change (13,384
cycles, 14,006 groups compared again, 4.62 records a splat and 0.861 groups a
cycle). The cache checker now asserts that the compare registers hold the
group that the stage compares, and that the input buffer holds a group until
it is taken. Both formal proofs of the cache pass on the changed design
(``make formal``, BMC at 12 and 10 cycles).

Back substitution abort
~~~~~~~~~~~~~~~~~~~~~~~

In the module run of ``amv_back_sub`` the input ``aborting`` reached the
register ``columns_left`` through the carry chain of its 15-bit decrement,
because the abort cleared the count and synthesis merged that into the
decrement. The record and column counters now ignore the abort. They were
cleared only to stop the problem, and ``issue`` and ``in_ready`` already wait
on ``stopping``, while a start reloads both counters. The abort reaches only
``busy``, ``stopping``, ``done``, the beat count and the record flag, and the
unit reacts in the same cycle as before.

Measured by ``make synth-module TOP=amv_back_sub``:

====================================  ================  ================
Figure                                Before            After
====================================  ================  ================
Worst slack, layout estimate          -107 ps           -1 ps
Latest path                           ``aborting`` to   Lane multiplier,
                                      ``columns_left``  first stage
Worst slack before repair             -232 ps           -166 ps
Registers                             59,922            59,922
Area (um2)                            49,498            49,531
====================================  ================  ================

No path from ``aborting`` is among the latest paths of the run after the
change. ``make unit-back_sub`` and ``make unit-solve_stage`` pass.

Area
----

The 224 lane banks of the two LDLT engines (112 x 32 bits each) sit in macros
behind the wrapper, with the wrapper's hold register and row select. They were
first built as one fakeregfile_128x64 each, and the table below was measured
then by ``make synth-module TOP=amv_ldlt_engine``. Each bank now takes two
fakeregfile_64x64 (459 um2 of Liberty area against 275 um2), which with the
record RAMs adds about 21,000 um2 of macro area to one engine (``make
macro-count``). The engine has not been synthesized with them.

==============================  ================  ================
Figure                          Flops             Macro
==============================  ================  ================
Lane bank                       1,912 um2         294 um2
224 lane banks                  428,286 um2       65,783 um2
One engine                      278,850 um2       91,134 um2
Registers of one engine         490,628           75,633
Macros of one engine            0                 128
==============================  ================  ================

These figures were taken before the operand copies of the lane multipliers,
which add 2,499 um2 to one engine (see *Multiplier stages*). The lane banks
alone shrink by about 362,000 um2, which is about 41% of the
inline build's area in its first run (*Earlier runs*). The engine's record RAMs went from 963 um2
to 186 um2 each, and ``amv_asm_feeder`` from 12,303 um2 to 8,049 um2.

Reads past the end
------------------

The elaboration check (``make elab``) warns where an index can reach past the
end of a vector or array, because simulation then reads x there and a netlist
any value. In the render unit each such read now goes through a copy of the
table padded with zeros to every value of its index, as the binner does with
its held-bin row, so that simulation and the netlist agree. The padding is
constant and costs no logic.

===================  ==============================  ==================  ===========
Module               Table                           Index               Padded to
===================  ==============================  ==================  ===========
``amv_ewa_lane``     Row steps (15)                  Box row, 4 bits     16 entries
``amv_ewa_lane``     First-candidate offsets (9)     View gap, 4 bits    16 entries
``amv_ewa_setup``    Candidates per row (24)         Box radius, 5 bits  32 entries
``amv_ewa_setup``    First-candidate offsets (9)     View gap, 4 bits    16 entries
``amv_warp_interp``  Phase slots of a source (3)     Phase, 2 bits       4 slots
``amv_warp_interp``  View factors (9)                View, 4 bits        16 entries
===================  ==============================  ==================  ===========

The padded entries are never read in operation. The box radius is at most 23,
the phase stays below the phase count of at most 3, and a slot holds only
views below the view count. A view gap of 9 or more gave an offset of zero
before, and the padding gives the same.

The shadow set of ``amv_regs`` is read only among the words that exist, and
the warp-slot size tables of ``amv_frame_sched`` only at slots that exist.
After these changes the elaboration logs of both builds (``make elab``) list no
read past the end.
