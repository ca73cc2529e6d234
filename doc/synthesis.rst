Synthesis and timing
====================

Both shipped builds are synthesized at full size at the ASAP7 slow corner and
timed against the core clock (1667 ps) and, in the inline build, the panel clock
(1684 ps). Memories over 4,096 bits become tilings of the platform's memory
macros inside the RAM wrappers, and smaller ones become flops. The commands and
the tool that runs each step are described in ``tools/README.rst``.

Running synthesis
-----------------

Run ``make synth`` from the repository root. It synthesizes every build that
has a file list ``rtl/amv_*_top.f`` with the constraints in
``syn/constraints.sdc``, and stops at the first build that fails. Set
``SYN_THREADS=2`` on a shared machine. Each build takes 5 to 20 minutes and
up to about 11 GB of memory. The results of a build go to ``build/synth/<top>/``:

==================  ==========================================================
File                Contents
==================  ==========================================================
``<top>.v``         Netlist, with the RAM wrappers as modules
``synth.log``       Log, with the layout estimate of cells, area and slack
``summary.txt``     Cells, macros, registers and the slack of each clock
                    before repair
``cells.txt``       Cells and area by module
``estimate.txt``    Latest paths of each module after repair, by the layout
                    estimate
``paths.txt``       Five worst paths before repair
``endpoints.txt``   Forty worst endpoints before repair
==================  ==========================================================

The slacks before repair leave high fan-out nets unbuffered, so they are far
more pessimistic than the estimate and serve only to find a path. The figures
below are the estimate after repair.

Memories
--------

The wrappers ``amv_ram_1r1w`` and ``amv_ram_1rw`` keep their behavioural arrays
in simulation. When ``SYNTHESIS`` is defined, an array of more than 4,096 bits
is built from one kind of macro, chosen as the tiling of least macro area, the
deeper macro winning a tie. The upper address bits select a row of macros and
the word is split into columns, with the last column padded by zeros.

===================== ======= ===== ===========  ================
Macro                 Words   Bits  Area (um2)   Used by
===================== ======= ===== ===========  ================
fakeregfile_32x46     32      46    82.4         ``amv_ram_1r1w``
fakeregfile_64x64     64      64    229.3        ``amv_ram_1r1w``
fakeregfile_128x64    128     64    275.2        ``amv_ram_1r1w``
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

The read latency stays one cycle. A read enables only the macro row that holds
the word, and the row is registered as a one-hot select. In the next cycle the
selected row's data pass an AND-OR tree to ``rd_data``. A hold register takes
the word in that cycle and drives ``rd_data`` until the next read, because a
macro output is not defined after a cycle without a read and changes during a
write on a single-port macro. The read data reach ``rd_data`` between about 300 ps
and 710 ps after the clock, more for more rows, so you must leave that much of
the period unused behind a read of a large wrapper.

The wrappers rely on the following macro behaviour, which the simulation models
in ``dv/macros`` give and the platform must confirm before tape-out:

* A register file read and a write of the same address in one cycle return the
  old word.
* A write enable or read enable, and a mask bit, are active high.

The unit test ``ram_tiling`` runs both wrappers with ``SYNTHESIS`` defined and
the models in place, with random reads, writes, idle cycles and same-address
collisions against a scoreboard. It checks the read data of every read and the
held data after every cycle without a read.

=================  =========================  ============
Wrapper and shape  Macros                     Tiling
=================  =========================  ============
1r1w 140 x 32      fakeregfile_32x46          1 x 4
1r1w 100 x 200     fakeregfile_128x64         2 x 2
1r1w 13 x 4608     fakeregfile_128x64         36 x 1
1r1w 58 x 34560    fakeregfile_128x64         270 x 1
1r1w 100 x 64      fakeregfile_64x64          1 x 2
1r1w 64 x 64       flops                      
1rw 32 x 1024      fakeram7_256x32            4 x 1
1rw 39 x 3000      fakeram7_2048x39           2 x 1
1rw 256 x 256      fakeram7_256x256           1 x 1
1rw 60 x 100       fakeram7_128x64            1 x 1
1rw 50 x 100       fakeram7_64x28             2 x 2
1rw 16 x 256       flops                      
=================  =========================  ============

Synthesis keeps ``amv_ram_1r1w`` as a module and builds each shape once. Built
flat, the engines' lane banks alone hold about 800,000 flops and the run does
not fit in memory. Paths that cross the border of a wrapper are therefore timed
against an estimated share of the period.

Results
-------

Measured by ``make synth`` at the slow corner, with the
layout estimate after repair. The macro area is included in the total area.

========================  ==============  ==============
Figure                    amv_m2m_top     amv_inline_top
========================  ==============  ==============
Cells                     6,670,800       4,617,100
Registers                 1,464,005       1,144,392
Macros                    6,548           708
Macro area (um2)          1,786,702       190,207
Total area (um2)          2,770,849       876,803
Core clock worst slack    -226 ps         -29 ps
Panel clock worst slack                   830 ps or more
========================  ==============  ==============

The panel clock figure is the slack before repair, which repair can only
improve.

Open paths
----------

The first run of the memory-to-memory build missed the core clock by 1,481 ps in
the sliding window (``amv_window``), whose discarded-weight sum added the old
weights of all 16 banks and accumulated them in one cycle. The window's sums
are now pipelined over two stages. The second run misses the core clock by
226 ps on a path from the read data of a stripe RAM in the saliency unit
(``amv_qft_stripe``) into its squarer, where the RAM wrapper's read data
arrive late in the cycle (see Memories). That path needs a register between
the wrapper and the squarer. Because synthesis aims a whole clock at what it
can reach, the other slacks of this build are not final until it is fixed.
The cell, register and area figures above are those of the second run.

The inline build does not contain the render stage or the analysis stage yet,
and misses the core clock by 29 ps on these paths:

=====================================  ===============================  ==========
Path                                   Module                           Slack (ps)
=====================================  ===============================  ==========
``e0_valid`` to the read enable of     ``amv_ldlt_engine``,             -29
the 112 lane banks                     ``amv_ldlt_lanes``
``vin_tuser`` to ``vin_tready``        ``amv_stream_in``                -16
Adder tree, level 2 to level 4 sums    ``amv_pcs_dot``                  -7
=====================================  ===============================  ==========

The lane bank read enable fans out to the read registers of 112 flop arrays of
112 x 32 bits. Its slack is timed at the border of the kept wrapper, so it
depends on the share of the period that synthesis gives the wrapper, and a
flat or placed timing must confirm it. Fewer banks per enable copy, or a
register copy of ``e0_valid`` for each group of lanes, would remove it.

The stream input refuses an early start of frame by dropping ``vin_tready`` in
the same cycle, so ``vin_tready`` depends on ``vin_tuser`` through logic. With
40% of the period taken outside the block on each side, 333 ps remain for that
path. A register slice at the input, or a smaller port budget for this path,
is needed, and either is a change at the port that the interface specification
must state.

The dot-product adder tree misses by less than the error of the estimate.

Area
----

The 224 lane banks of the two LDLT engines (112 x 32 bits each) stay below
4,096 bits and are built from flops, which make up most of the registers of
both builds. Each bank takes 1,912 um2 of flops and read mux, about
428,000 um2 for the 224 banks and half the area of the inline build. One
fakeregfile_128x64 per bank would hold each of them in 275 um2. Lowering the
flop limit for this shape is proposed, and it does not change the wrapper's
ports or latency.
