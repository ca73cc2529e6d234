Constraint assembly microcode
=============================

Each frame has four warp problems: 0 (left view, x), 1 (left view, y),
2 (right view, x) and 3 (right view, y). Core 0 assembles problems 0 and 1 and
core 1 problems 2 and 3. For every problem the feeder fills a core's
configuration and data FIFOs, and the core runs the microcode program once. The
program emits one column record per vertex, in column-major order, to the
factorization engine. The energy terms follow the reference paper *Hybrid
ASIC/FPGA System for Fully Automatic Stereo-to-Multiview Conversion using IDW*,
Section III-C, and the core follows its Section IV-D1. Every arithmetic result
is exact as *Solver number format* defines it.

Energy
------

The solver works in displacements. For a grid of w columns and h rows, vertex
k = c h + r (column c, row r) sits at the regular-grid position u_k, and the
unknown of the problem is the displacement d_k = f_k - u_k along the problem's
axis. In this form every smoothness target is zero, and the energy of a problem
is the sum of the terms below.

=========  =====================================  ===========================  ===========================
Term       Residual                               Weight                       Present when
=========  =====================================  ===========================  ===========================
Anchor     d_k                                    lambda_a                     always
Temporal   d_k - g_k                              lambda_t                     always (lambda_t = 0 on a
                                                                               scene cut)
Saliency   d_(k+1) - d_k                          lambda_sal s_k^2             r < h - 1
Saliency   d_(k+h) - d_k                          lambda_sal s_k^2             c < w - 1
Edge, x    d_(k+1) - d_k                          lambda_edge e_k^2            x problem, r < h - 1
Edge, y    d_(k+h) - d_k                          lambda_edge e_k^2            y problem, c < w - 1
Data       sum_j beta_j d_(k_j) - t_i             lambda_pt c_pt (s_k c_i)^2   match i in cell k
=========  =====================================  ===========================  ===========================

Here g_k is the previous warp's displacement of vertex k (zero when that warp is
absent or of another size), s_k and e_k are the saliency and edge samples of the
problem's view at vertex k, and c_i is the confidence of match i. A match lies
in cell k, the cell whose upper-left vertex is k, so cells exist only for
r < h - 1 and c < w - 1. Its bilinear weights beta_j belong to the cell's
vertices k, k + 1 (below), k + h (right) and k + h + 1, and its target is half
the distance from its source position to its target position along the axis,
t_i = (target - source) / 2. The source position is in the problem's own view
and the target position is the corresponding point in the other view, so the
data term pulls both warps toward the midpoint. The data weight uses
c_pt = (w h) / npts, where npts is the match count of the view: the number of
bin entries that the feeder passes on, which excludes entries in bins of the
last grid row and column because no cell starts there.

The core assembles the normal equations A d = b with A = sum of weight x a a^T
and b = sum of weight x a t over all terms (a is the residual's coefficient
vector and t its target). For vertex k it emits the diagonal A(k, k), the upper
off-diagonals A(k, k + 1), A(k, k + h - 1), A(k, k + h), A(k, k + h + 1) and
b(k), as the record ``AMV_ASM_COL`` of ``amv_if.vh``. An off-diagonal that
reaches past the last vertex is zero.

Recommended weights
~~~~~~~~~~~~~~~~~~~

The reference paper recommends, in its Section V-A3, 50 lambda_t = lambda_pt / c_pt = 0.1 lambda_sal =
0.001 lambda_edge = 1, with c_pt computed from the match count by the program.
With samples scaled to [0, 1) this gives the register values below.

=================  ===========  ==============
Register           Value        Solver word
=================  ===========  ==============
``LAMBDA_T``       0.02         ``0x12A3_D70A``
``LAMBDA_PT``      1            ``0x1880_0000``
``LAMBDA_SAL``     10           ``0x1BA0_0000``
``LAMBDA_EDGE``    1000         ``0x21FA_0000``
``ANCHOR``         2^-10        ``0x0E80_0000``
=================  ===========  ==============

The anchor keeps the system positive definite for a frame with no matches after
a scene cut.

Configuration FIFO
------------------

At the start of a problem the feeder writes 13 words in the solver format, in
this order.

=====  ===================  ===============================================
Word   Name                 Value
=====  ===================  ===============================================
0      ``lambda_t``         ``LAMBDA_T``, or zero for a scene-cut frame
1      ``lambda_pt``        ``LAMBDA_PT``
2      ``lambda_sal``       ``LAMBDA_SAL``
3      ``lambda_e1``        ``LAMBDA_EDGE`` for an x problem, else zero
4      ``lambda_eh``        ``LAMBDA_EDGE`` for a y problem, else zero
5      ``lambda_a``         ``ANCHOR``
6      ``npts``             Match count of the view
7      ``nvert``            w h
8      ``zero``             0
9      ``one``              1
10     ``two``              2
11     ``seed``             2^-17, the start of the reciprocal iteration
12     ``ring``             128, the number of vertex slots in the matrix
                            memory
=====  ===================  ===============================================

Data FIFO
---------

A data word is 35 bits: a 3-bit tag above a 32-bit solver word. Per vertex, in
column-major order, the feeder writes four header words and then one or more
match records of five words each.

======  =========  ==========================================================
Order   Name       Value
======  =========  ==========================================================
1       ``ws1``    s^2 when r < h - 1, else zero
2       ``wsh``    s^2 when c < w - 1, else zero
3       ``we``     e^2 when the problem's edge term is present, else zero
4       ``gk``     ``from_fixed(warp, 12)`` of the previous warp word, or zero
5 + 5i  ``a0``     Data coefficient of vertex k
6 + 5i  ``a1``     Data coefficient of vertex k + 1
7 + 5i  ``a2``     Data coefficient of vertex k + h
8 + 5i  ``a3``     Data coefficient of vertex k + h + 1
9 + 5i  ``g``      Scaled data target
======  =========  ==========================================================

Every word of a vertex carries the tag n - 1, where n (1 to 4) is the number of
match records. A vertex without a match gets one record of five zero words, so
n is never zero. After the last vertex of the problem the feeder writes one end
word, zero with tag 4.

The feeder computes the words in fixed point and packs each exact product once
with ``from_fixed``. Map samples are 16-bit fractions (s = s_raw / 2^16), and
the saliency of a match is that of its cell's vertex k.

* ``ws1``, ``wsh`` and ``we`` are ``from_fixed(s_raw^2, 32)`` and
  ``from_fixed(e_raw^2, 32)``.
* A bin entry with confidence zero, or in the bin of a vertex on the last row
  or last column, is skipped.
* The cell fractions use the source position p (u12.2), the cell index
  (c across, r down) and the grid reciprocal q (u0.16 from ``GRID_RECIP``):
  ``f = clamp(p q - (c << 18), 0, 2^18) >> 2``, a u1.16 fraction, taken across
  with c for f_x and down with r for f_y.
* With F = 2^16, the weights in units of 2^-32 are
  ``beta0 = (F - f_x)(F - f_y)``, ``beta1 = (F - f_x) f_y``,
  ``beta2 = f_x (F - f_y)`` and ``beta3 = f_x f_y``.
* With ``sc = s_raw x conf`` (units of 2^-24),
  ``a_j = from_fixed(sc x beta_j, 56)`` and
  ``g = from_fixed(sc x (target - source), 27)``, where target and source are
  the raw u12.2 coordinates along the problem's axis.

Core state
----------

==============  ==============================================================
State           Description
==============  ==============================================================
r0 .. r63       Registers, 32-bit solver words
acc0 .. acc15   Accumulators, 96-bit two's complement, LSB weight 2^-48.
                Sums wrap modulo 2^96.
matrix memory   128 vertex slots of 8 words. Slot ``(VB + offset) mod 128``,
                word ``field``.
VB              Vertex base, 7 bits
PC              Program counter, 8 bits
TAG             Tag of the last word read from the data FIFO
record          Six output words, kept between pushes
OVF             Sticky overflow flag
==============  ==============================================================

A start pulse sets PC, VB and TAG to zero, clears every accumulator and OVF, and
starts execution. Registers, the matrix memory and the record keep their
contents.

Instruction format
------------------

An instruction is 64 bits. It holds one arithmetic operation, one memory
operation and one control operation, which act together. Fields marked unused
must be zero.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
63:61    ``ctl``    Control operation
60       ``adv``    Advance VB by one after this instruction
59:57    ``k``      Tag value for ``btag``
56:49    ``tgt``    Branch target
48:47    ``aop``    Arithmetic operation
46       ``neg``    Negate the product
45:42    ``acc``    Accumulator
41:36    ``dst``    Destination register of ``macp`` and ``mul``
35:30    ``ra``     First operand register
29:24    ``rb``     Second operand register
23:21    ``mop``    Memory operation
20:15    ``mr``     Register of the memory operation (``ldacc``: accumulator
                    in bits 18:15)
14:12    ``off``    Vertex offset
11:9     ``fld``    Word within the vertex slot, or record field
8:0      \-         Unused
=======  =========  ==========================================================

============  =====  ==========================================================
Field         Code   Operation
============  =====  ==========================================================
``aop``       0      ``nop``
``aop``       1      ``mac``: acc += p, where p is the accumulator term of
                     r[ra] x r[rb], negated when ``neg`` is set
``aop``       2      ``macp``: acc += p, then r[dst] = pack(acc) and acc = 0
``aop``       3      ``mul``: r[dst] = mul(r[ra], r[rb]), negated when ``neg``
                     is set
``mop``       0      ``nop``
``mop``       1      ``ldin``: r[mr] = next data word, TAG = its tag
``mop``       2      ``ldcf``: r[mr] = next configuration word
``mop``       3      ``ldmat``: r[mr] = matrix word (``off``, ``fld``)
``mop``       4      ``ldacc``: acc[mr] += matrix word (``off``, ``fld``),
                     added exactly
``mop``       5      ``stmat``: matrix word (``off``, ``fld``) = r[mr]
``mop``       6      ``out``: record field ``fld`` = r[mr]. Field 5 (rhs) then
                     pushes the whole record to the engine.
``off``       0..4   Vertex offset 0, 1, h - 1, h, h + 1
``fld``       0..5   diag, off1, offhm1, offh, offh1, rhs; 6 and 7 are free
                     words for the program
``ctl``       0      None
``ctl``       1      ``jmp``: PC = tgt
``ctl``       2      ``beq``: PC = tgt when r[ra] equals r[rb] in value
``ctl``       3      ``blt``: PC = tgt when r[ra] is less than r[rb] in value
``ctl``       4      ``btag``: PC = tgt when TAG equals ``k``
``ctl``       5      ``halt``: stop; the core reports done once every earlier
                     operation has finished
============  =====  ==========================================================

The term p, ``mul`` and ``pack`` are the accumulator term, the multiply and the
normalization of *Solver number format*. An accumulator term whose magnitude is
2^40 or more (the term is then dropped), a ``mul`` result of 2^40 or more, and a
``macp`` sum of 2^40 or more set OVF. Zero equals zero in ``beq`` whatever its sign bit.

An instruction acts as if its steps ran in this order:

1. Operands are read: r[ra], r[rb] and, for ``stmat`` and ``out``, r[mr].
2. The memory operation runs. ``ldacc`` adds its word before the arithmetic
   operation of the same instruction, so ``ldacc`` and ``macp`` on one
   accumulator pack both.
3. The arithmetic operation runs.
4. The control operation uses the operands of step 1 and the TAG after step 2.
   ``adv`` takes effect after the instruction.

An instruction whose memory load and ``macp`` or ``mul`` write one register is
refused by the assembler. Execution continues at PC + 1 (modulo 256) unless a
branch is taken.

Timing
------

The core issues one instruction per cycle. It interlocks on every hazard, so
any program gives the results of the order above, and scheduling only changes
the cycle count. An instruction waits at issue while:

* a register it reads or writes is still to be written by an earlier load,
  ``mul`` or ``macp``;
* ``ldin`` or ``ldcf`` finds its FIFO empty;
* an ``out`` to field 5 finds the record queue toward the engine full.

==========================================  ============================
Producer                                    Earliest dependent issue
==========================================  ============================
``ldin``, ``ldcf``, ``ldmat``               2 cycles later
``mul``                                     6 cycles later
``macp``                                    14 cycles later
``mac``, ``ldacc`` into one accumulator     next cycle
``stmat`` before ``ldmat`` or ``ldacc``     next cycle
==========================================  ============================

A taken branch costs one more cycle. ``adv`` costs nothing.

Program
-------

The program source is ``sw/microcode/assembly.asm``, and the image loaded
through the program window is ``sw/microcode/assembly.hex``, which the assembler
``sw/microcode/amv_asm.py`` generates from it (``make microcode``). The program
does the following for each problem:

1. It reads the configuration words, clears the 128 vertex slots of the
   matrix memory, and computes 1 / npts by 24 Newton steps from ``seed``. The
   data weight is then lambda_pt x nvert x (1 / npts), or zero when npts is
   zero.
2. For each vertex it adds the vertex's terms into 14 accumulators, one for
   each matrix element that the vertex's cell touches: five of vertex k, four of
   k + 1, three of k + h and two of k + h + 1. Partial sums of earlier cells
   come from the matrix memory through ``ldacc``. The elements of vertex k are
   complete and are emitted, the others are stored back, and VB advances.
3. It stops at the end word, after emitting the last vertex.

Matrix memory
~~~~~~~~~~~~~

A vertex slot is used for at most h + 2 consecutive vertices, so 128 slots
hold every partial sum of a grid of up to 108 rows. The program overwrites an
element at its first contribution and reads it back at later ones, so only the
clear at the start of a problem is needed.

Performance
~~~~~~~~~~~

The program takes 95 cycles per vertex when every vertex has four match
records, against the engine's column time of 111 cycles. This was measured by
``make unit-asm_core`` (case ``cap``, 192 vertices with four records each and no
backpressure) as the cycles between the first and the last record leaving the
core, divided by the 191 vertex intervals. The start of a problem adds about
2,900 cycles for the memory clear and the reciprocal.

Assembler
---------

A source line holds up to three operations separated by ``|`` (arithmetic,
memory, control, in any order), an optional ``label:`` and an optional
``; comment``. ``adv`` may be added to any line. ``.reg NAME rN`` and
``.acc NAME accN`` name registers and accumulators.

=====================================  ===========================
Syntax                                 Operation
=====================================  ===========================
``mac ACC, RA, RB``, ``macn ...``      ``mac``, with ``neg``
``macp RD, ACC, RA, RB``, ``macpn``    ``macp``
``mul RD, RA, RB``, ``muln``           ``mul``
``ldin R``, ``ldcf R``                 FIFO loads
``ldmat R, OFF, FLD``                  ``ldmat``
``ldacc ACC, OFF, FLD``                ``ldacc``
``stmat R, OFF, FLD``                  ``stmat``
``out R, FLD``                         ``out``
``jmp L``, ``halt``                    control
``beq RA, RB, L``, ``blt RA, RB, L``   compare and branch
``btag K, L``                          tag branch
=====================================  ===========================

OFF is one of ``v0``, ``v1``, ``vhm1``, ``vh``, ``vh1`` and FLD one of ``diag``,
``off1``, ``offhm1``, ``offh``, ``offh1``, ``rhs``, ``f6``, ``f7``. A compare
branch takes its registers from the ``ra`` and ``rb`` fields, so an arithmetic
operation on the same line must use the same two registers or none.

Core ports
----------

==================  =====  =====  =============================================
Port                Dir    Width  Description
==================  =====  =====  =============================================
``clk``             in     1      Core clock
``rst_n``           in     1      Reset, active low, asynchronous
``asm_start``       in     1      Start the program at address 0 (pulse)
``asm_grid_rows``   in     7      h, held while the program runs
``asm_busy``        out    1      Program running
``asm_done``        out    1      Program halted and drained (pulse)
``asm_overflow``    out    1      OVF
``prog_wr_en``      in     1      Program RAM write
``prog_wr_addr``    in     8      Instruction address
``prog_wr_data``    in     64     Instruction
``cfg_valid``       in     1      Configuration word valid
``cfg_ready``       out    1      Configuration word taken
``cfg_data``        in     32     Configuration word
``data_valid``      in     1      Data word valid
``data_ready``      out    1      Data word taken
``data_data``       in     35     {tag[2:0], word[31:0]}
``col_valid``       out    1      Column record valid
``col_ready``       in     1      Column record taken
``col_data``        out    192    ``AMV_ASM_COL`` record
==================  =====  =====  =============================================

The FIFOs take words at any time outside a reset, and a start does not empty
them. A start pulse while a program runs is ignored. The program RAM must not be
written while a program runs.
