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
``make test``                       Every unit test and every top-level test
``make unit-<test>``                One unit test, output in ``build/unit/<test>``
``make top-<test>``                 One top-level test, output in
                                    ``build/top/<test>``
``python3 dv/formal/run.py``        Every formal proof, output in ``build/formal``
``python3 dv/coverage/run.py``      Every testbench in Verilator with coverage,
                                    report in ``build/coverage/report.txt``
==================================  ==============================================

Unit tests
----------

Each unit test lives in ``dv/unit/<test>`` and is described in
``dv/README.rst``. Expected values come from the model or an independent
implementation written in the testbench or in its ``gen.py``.

=====================  ========================================================
Test                   Covers
=====================  ========================================================
``analysis_stage``     Three clip frames with known disparity through the
                       analysis stage, every bin word against the model, match
                       counts and scene cuts
``asm_core``           Constraint assembly against the model: random problems,
                       no matches, a scene cut, a tall grid, the four-point cap
                       and the overflow flag
``asm_feed_cap``       Feeder and both assembly cores at the four-point cap,
                       cycles per vertex
``asm_feeder``         Feeder records for both cores against the model
``async_fifo``         Clock crossing at several clock ratios, a reset of each
                       side alone in mid-traffic and a write in the first cycle
                       after each reset
``axi_guard``          Port guard across a core reset with reads and writes
                       open, write filling up to WLAST, reopening when idle
``axi_rd_arb``         Read arbiter priority, illegal requests, routing by ID
``axi_wr_arb``         Write arbiter priority, data order behind the address
                       order, illegal requests, response routing
``back_sub``           Backward substitution at bands 3, 19 and 109 with gaps,
                       stalls, a reset and an abort
``bfm``                The bus-functional models against each other
``binner``             Bins of four by confidence, row flushes, backpressure
``box_filter``         Box filter bit for bit against the saliency model
``ctrl_regs``          Frame slot scheduler, warp slots, bin sets and the
                       configuration check
``ewa_unit``           EWA render unit against the render model, multi-pass
                       splats, backpressure, a reset in mid-stream
``features``           Corner features and descriptors against the analysis
                       model
``fft``                FFT core bit for bit against the model and within bounds
                       of NumPy
``fp_fixed``           Solver number conversions to and from fixed point
``fp_mul``             Solver multiply against the format rules
``fp_recip``           Solver reciprocal against the format rules
``frame_reader``       Frame reader bursts, half resolution, odd widths,
                       unaligned bases, backpressure
``frame_sched``        Slot scheduling, truncated frames, bin-set reuse, the
                       watchdog deadline
``frame_sched_inline`` Inline slot flow, solve abort at the next start of frame
``frame_writer``       Frame writer bursts once all beats are buffered
``grid_sample``        Grid sampler against the saliency model, clamped edges,
                       a reset in mid-frame
``l1_cache``           L1 cache against a scoreboard, merges, evictions and
                       tokens
``ldlt_engine``        LDLT engine at bands 3, 19, 40 and 109, gaps,
                       backpressure, a reset and a pivot failure
``matcher``            Hamming matcher against the analysis model
``normalize``          Normalizer against the render model
``panel_out``          Panel output pacing, discard after a panel reset, the
                       clock crossing and the underrun count
``pcs_dot``            Scalar product against the format rules
``ram_tiling``         RAM wrapper tiling onto macros
``regs_header``        Register block against the software header
``render_stage``       Three frames into a nine-view panel with random, absent
                       and twice-baseline warps, a reset in mid-frame
``saliency``           Saliency maps of both views against the model and NumPy
``scene_cut``          Scene-cut detector, no comparison across a change of
                       view or grid size
``sobel``              Sobel magnitude bit for bit
``solve_stage``        Solve stage against the assembly and LDLT models: two
                       grids, no correspondences, a pivot failure, aborts and a
                       reset in mid-solve
``solver_mem``         Solver memory bursts, reverse prefetch, warp writes,
                       back-to-back starts
``stream_in``          Video input crop and pad, early and late start of frame
``sync_fifo``          Synchronous FIFO and register slice at every level
``unpack_scaler``      Unpacker and scaler against an independent model at
                       several sizes, a reset in mid-frame
``warp_interp``        Warp interpolation: valid, absent and other-grid warps,
                       twice the baseline, read errors, a core reset in mid-row
``watchdog``           Solve deadline watchdog
``window``             Window retire, early and late drops, discard, the weight
                       sums
=====================  ========================================================

Top-level tests
---------------

The top-level tests are tasks of ``tb_m2m``, listed in ``dv/tb/tests.txt`` and
described in ``dv/README.rst``. They cover the register map (``reg_reset``,
``reg_rw``, ``prog_window``, ``scratch_lock``), interrupts (``irq``),
configuration errors (``config_error``), shadow registers (``commit``), the
descriptor queue (``desc_queue``), resets (``core_reset``, ``por``) and the
end-to-end runs against the model (``e2e_bins``, ``e2e_warp``,
``e2e_nomatch``, ``e2e_frames``, ``e2e_axi_error``).

Cover points
------------

The requirements name six corner cases. The table gives the tests that reach
each one today.

=============================================  ==========================================
Corner case                                    Covered by
=============================================  ==========================================
A grid whose band is shorter than the solver   ``ldlt_engine`` (band 3) and ``back_sub``
pipeline                                       (band 3). No top-level test yet.
A frame with no correspondences at all         ``asm_core``, ``solve_stage`` and
                                               ``e2e_nomatch``
A scene cut                                    ``scene_cut``, ``analysis_stage``,
                                               ``asm_core`` and ``e2e_nomatch``
A missed solve deadline                        ``watchdog`` and ``frame_sched``. No
                                               top-level test yet.
A truncated frame followed by a resolution     ``frame_sched`` and ``e2e_axi_error``
change                                         cover the truncated frame, and
                                               ``warp_interp`` the warp of another grid.
                                               No test has both in one run yet.
Views extrapolated to twice the baseline       ``warp_interp``, ``ewa_unit`` and
                                               ``render_stage``
=============================================  ==========================================

Formal proofs
-------------

Each proof target has a harness ``dv/formal/<unit>_formal.sv`` and a property
file ``dv/formal/<unit>.sby``. The harness instantiates the unit at a small
size, constrains its inputs to legal handshakes with assumptions and states
the properties as immediate assertions, because the proof tool takes no
sequences. A reference model in the harness supplies the expected order and
contents wherever the property concerns data. Every property is also written
as concurrent SVA in the unit's bound checker in ``dv/checkers``, so it runs in
simulation as well.

A full proof (PDR) holds for every depth. A bounded proof holds up to the
stated number of clock cycles from reset. Where a property needs the
environment to make progress (a memory that takes requests, a client that
sends its data), it sits in a separate ``progress`` task whose assumptions are
listed below, so that the safety properties are proved without them.

``run.py`` runs every task of every property file, two at a time, and prints
PASS or FAIL per task. A failed or unfinished proof fails the run.

L1 cache
~~~~~~~~

The harness runs the cache at 4 entries, with three lanes of each group in use
over four subpixels and 4-bit weights and values. A reference cache in the
harness applies the specification to every group that the cache takes and to
every eviction.

===================  ==========================================================
Property             Meaning
===================  ==========================================================
``p_unique``         No two valid entries hold one subpixel
``p_out_record``     Every output record is the reference's oldest entry, with
                     its weight and value sums, or the token with its row.
                     Together with ``p_out_expected`` this gives the order of
                     results and that no weight is lost or duplicated.
``p_accept_legal``   A group is taken only when its misses fit and no hit entry
                     is full, and a token only when the cache is empty
``p_evict_legal``    An entry is evicted only for a token or a group that does
                     not fit
``p_level``          The level output matches the reference
===================  ==========================================================

Window
~~~~~~

The window is proved in two parts. The bank harness runs ``amv_window_bank``
with 4 addresses against reference sums applied in arrival order. The window
harness runs ``amv_window`` with a 16-pixel panel and free RAM contents, which
is sound for its properties because none of them depends on stored sums. It
watches one bank address chosen by the prover.

===================  ==========================================================
Property             Meaning
===================  ==========================================================
``p_old_sums``       A clear returns the sums of every operation on that
                     address before it, in arrival order, including those still
                     in the read-modify-write pipeline (bank)
``p_clear_output``   Old sums leave for every clear and only then (bank)
``p_live_row_kept``  Between two clears a bank address takes contributions of
                     one row only, so a live row is never reassigned
``p_taken_once``     Every contribution taken is late, early or accumulated,
                     exactly once
``p_sums_split``     ``win_sum_in`` equals the late and early sums plus the
                     weight accumulated into the banks
===================  ==========================================================

With ``p_old_sums``, every accumulated weight leaves by exactly one retire or
discard read, which completes in = retired + late + early + discarded.

AXI arbiters
~~~~~~~~~~~~

Both arbiters run with three clients. The write harness keeps a queue of
granted bursts, and each client tags its data with its own number.

=======================  ======================================================
Property                 Meaning
=======================  ======================================================
``p_grant_legal``        Only legal requests are granted, one at a time
``p_issue_fields``       The issued address is the granted request (read)
``p_aw_order``           Addresses leave in grant order (write)
``p_data_owner``         Data is taken only from the client at the head of the
                         grant queue (write)
``p_w_order``            Write data leaves in address order, one burst at a
                         time, with ``p_w_last`` placing WLAST on its last beat
``p_rvalid_route``,      Read beats and write responses reach the client of
``p_bvalid_route``       their ID in the next cycle, with their payload
``p_grant_bound``        A legal request with no lower-numbered one is granted
                         within 4 cycles (read) or 64 cycles (write)
=======================  ======================================================

The ``progress`` tasks assume that the memory takes an address or a write beat
after at most two cycles of waiting, and that a client with a granted burst
presents its data without a pause, as the client rules require.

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
``p_wlast``          WLAST sits on the last beat of every burst, filled or not
``p_idle``           ``axi_idle`` is high only when nothing was open in the
                     cycle before
``p_fill_progress``  After a core reset, owed write beats leave with gaps of
                     fewer than 8 cycles (``progress`` task, the memory taking
                     an address or a beat after at most two cycles of waiting)
===================  ==========================================================

Clock-crossing FIFO
~~~~~~~~~~~~~~~~~~~

The FIFO runs with 4 words of 8 bits and two free clocks. Each reset input
asserts at any time and releases two edges of its own clock later, as through
``amv_reset_sync``. Words carry a sequence number that never resets.

===================  ==========================================================
Property             Meaning
===================  ==========================================================
``p_written``        Every word read was written, at most 6 writes earlier
``p_in_order``       Words are read in the order written, none twice
``p_held``           A word on ``rd_valid`` holds until it is taken
``p_rd_closed``,     Neither side offers or takes a word in its own reset
``p_wr_closed``
===================  ==========================================================

The ``prove`` task fails. When one side is reset again before the handshake of
the previous reset has finished on both sides, the read side can take the
stale acknowledge, start reading while the write side is still clearing its
pointer, and present a word that the write side then drops and overwrites.
The ``settled`` task assumes that a reset starts only while both sides run
(taking the request at a clock edge), and ``reach`` shows that a word is read
after both sides were reset.

Results
~~~~~~~

The table gives the last result of each task and the time it took on a loaded
two-core machine. A bounded proof states its depth in clock cycles from reset
(global steps for the two-clock FIFO, two steps to an edge).

=====================  ============  ===========  ==============================
Property file          Task          Proof        Result
=====================  ============  ===========  ==============================
``amv_l1_cache``       unique        BMC 10       pass, 36 s
``amv_l1_cache``       model         BMC 10       pass, 207 s
``amv_window_bank``    bounded       BMC 16       pass, 214 s
``amv_window``         ownership     PDR          undecided
``amv_window``         conservation  PDR          undecided
``amv_axi_rd_arb``     safety        PDR          pass, 54 s
``amv_axi_rd_arb``     progress      PDR          pass
``amv_axi_wr_arb``     safety        PDR          pass, 12 min
``amv_axi_wr_arb``     progress      PDR          undecided after 40 min
``amv_axi_guard``      safety        BMC 16       pass, 15 s
``amv_axi_guard``      progress      BMC 16       pass, 15 s
``amv_async_fifo``     prove         PDR          fails ``p_held``, 10 s
``amv_async_fifo``     settled       BMC 40       pass, 29 s
``amv_async_fifo``     reach         cover 64     reached, 34 s
=====================  ============  ===========  ==============================

Full proofs of the L1 cache (both tasks) and of the guard (both tasks) did not
finish within 30 minutes, so they run bounded. The window proofs need more than
the 144 cycles of the clearing sweep after reset before the first contribution
is taken, which rules out a bounded proof, and neither PDR nor k-induction
finished within 30 minutes. The window properties are therefore checked in
simulation only for now, by ``amv_window_checker`` and
``amv_window_bank_checker``.

Coverage
--------

``dv/coverage/run.py`` builds every unit testbench and ``tb_m2m`` in Verilator
with line coverage and assertions, writes each unit's stimulus with its
``gen.py`` first and passes the same plusargs as ``make unit-<test>`` and
``make top-<test>``. It merges the runs with ``verilator_coverage`` and
reports, per RTL file and in total, the lines and the branches (``if``,
``else`` and ``case`` points) that ran, against 90%. A run that fails, hangs
or aborts writes no coverage and fails the report, and so does a committed RTL
file that no test that ran compiles.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line with its
reason.

Figures
~~~~~~~

The last complete run covered 38 testbench runs, all unit tests of the time and
the top-level tests of ``tb_m2m``. Over the RTL files that those runs
compile, 5818 of 5902 lines (98.6%) and 2930 of 3009 branches (97.4%) ran.
The run still fails the 90% target, because 20 committed RTL files are not
compiled by any test that ran, and because three runs did not pass:

=====================  ========================================================
Run                    Result in Verilator
=====================  ========================================================
``unit-asm_core``      Its watchdog ends the run, no coverage written
``unit-fp_fixed``      Mismatches in ``from_fixed`` and missing results, no
                       coverage written
``top-core_reset``     Fails, as listed in ``dv/known_failures.txt``
=====================  ========================================================

Every other unit testbench runs in Verilator, the window's included. The
exclusion file is empty.
