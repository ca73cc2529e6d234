# Aude-MVS

Aude-MVS is a stereo-to-multiview conversion engine. It turns frame-packed
stereo 1080p60 video into up to nine interleaved views for a 3840x2160 60 Hz
slanted-lenticular panel. Every frame it finds Walsh-Hadamard feature matches,
quaternion-phase saliency and Sobel edges, assembles four least-squares warp
problems with microcoded cores, solves them with banded LDLT engines in a
custom 32-bit float, and splats the textures through the warps with EWA render
units into a 48-row accumulation window.

```
            APB4 ──► amv_regs ──► frame contexts ──► amv_frame_sched ◄── amv_watchdog
                                                      │ start/done per stage
   ┌──────────────────────────────┬───────────────────┴──────────────────────────────┐
   ▼ analysis (frame n)           ▼ solve (frame n-1)                                ▼ render (frame n-2)
 frame reader ─► unpack ─► scaler   asm_feeder ─► asm_core x2 ─► ldlt_engine x2      warp_fetch ─► warp_interp
   │        ┌──────────────┴─────┐    ▲ bins, warp   microcode       │                 ─► ewa_unit x4 ─► l1_cache x4
   │     features ─► matcher    saliency (FFT),       map store       solver_mem ◄─►     ─► window ─► normalize
   │        └─► binner x2        Sobel, grid sample ──┘              back_sub x2         ─► frame writer / panel FIFO
   │            scene cut
   └──────────────► amv_axi_rd_arb / amv_axi_wr_arb ─► amv_axi_guard ─► AXI4 256-bit master (DRAM)
```

Two builds share the core: `amv_m2m_top` reads stereo frames from DRAM and
writes the interleaved frame back, and `amv_inline_top` takes AXI4-Stream video
and drives the panel stream on its own clock. The ports, registers and DRAM
layout are specified in [doc/interface.rst](doc/interface.rst), and each unit
in its own document under `doc/`.

## Features

What works today, each covered by the tests named in `doc/verification.rst`:

- The memory-to-memory build end to end: frame reader, unpacking of
  side-by-side and top/bottom frames, scaling to the analysis image, corner
  features with non-maximum suppression and a tile cap, 256-bit Walsh-Hadamard
  descriptors, greedy Hamming matching with confidence, binning into DRAM,
  quaternion phase saliency in 16 stripes on one FFT core, Sobel edges, grid
  sampling into the map store with one saliency scale for both analysis
  sizes, and the scene-cut detector.
- The solve: feeder, two microcoded assembly cores, two banded LDLT engines in
  the solver number format with partial-carry-save scalar products, two
  backward-substitution units and the solver memory manager with written-through
  points. The solver works in displacements from the regular grid.
- The render at full rate: warp fetch and interpolation to nine views
  (extrapolation to twice the baseline included), four EWA units that pack a
  splat's candidates into one 24-lane pass where they fit, four 64-entry L1
  caches that each send up to four records a cycle, the 48-row window in 32
  banks behind a four-record crossbar with late, early and discard accounting,
  normalization and the frame writer, with the per-frame weight invariant
  checked.
- Control: APB registers with shadow set and commit, frame descriptors and
  slots, warp-slot and bin-set bookkeeping, the deadline watchdog, interrupts
  and counters, AXI arbiters and a port guard that keeps the AXI port legal
  across a core reset. The arbiters answer an illegal request (not aligned,
  over 16 beats or across a 4 KB page) themselves with SLVERR, in the
  client's own order, and report it in `AXI_ILLEGAL` and `ERROR_INFO`.
- The inline build: stream input with line and frame checks and a registered
  `vin_tready`, the same analysis units fed from the stream, a slot per input
  start of frame, the render from a source-line buffer with the newest
  complete warp, retire paced by the panel output and held behind every render
  unit's progress (counted in `CNT_OUT_WAIT`), the early end of a frame with a
  window clear behind every unit's frame-end token, and the panel-clock output
  path with its reset rules. A frame without a render is dropped at the
  stream input, so it never reaches the source-line buffer.
- Inline input recovery: an early start of frame is taken at once, with the
  ended frame's analysis aborted instead of padded and the window clearing
  only the rows that hold contributions, and a solve still running at a start
  of frame drains inside the solver while the input flows on.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, and the `.f` file list of each build |
| `rtl/include/` | Localparam include files: sizes, number format, AXI, registers, unit records |
| `dv/` | Testbenches, bus-functional models, bound checkers, formal harnesses, mutants and the Python reference model (`dv/model`) |
| `doc/` | Specification and user guide (reStructuredText) |
| `sw/` | Register header and the microcode assembler, program and image |
| `syn/` | Timing constraints and the script that sums area and registers by unit |
| `pnr/` | Layout settings, the reduced sizes of the largest units, the hooks that size the core, time the ports from the clock tree and repair hold, and the report of a routed unit |
| `scripts/` | Generators of the constant tables in the RTL |
| `tools/` | Everything that names the team's EDA tools (see [tools/README.rst](tools/README.rst)) |

## Build and test

The test command is `make ci`, which CI runs through `.ci/run`. It runs six
targets at once, which share the machine's cores through make's job server
(`CI_JOBS`, the number of cores by default), so that the longest tests, coverage
runs and proofs start first and the short ones fill the gaps:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint.vlt` and in the source, each with its reason |
| `make elab` | Synthesis reads each build and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Reference model tests, unit tests and top-level tests on fixed seeds, with assertions on, except the long tests, and the design started from a random state drawn from the seed |
| `make coverage` | Line, branch and cover point coverage of both shipped builds in Verilator, failing below the thresholds of doc/verification.rst (Coverage) |
| `make formal` | The formal proofs of `dv/formal` at small sizes, where a failed, undecided or timed-out proof fails |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |

Each line of the output is marked with its target's name. A target that fails
does not stop the others, and `make ci` fails once all have ended, after a
table of each target's result, wall time and processor time. Each target
also runs alone.

`make test-long` runs the tests that take too long for CI, listed in
`dv/tests_long.txt`, and must pass before every release.
`make unit-NAME`, `make top-NAME` and `make inline-NAME` run one test. The
suites and their times are described in
[doc/verification.rst](doc/verification.rst). The
Python packages are NumPy, SciPy and pytest, and the clip generator needs
Debian's `ffmpeg`. `.ci/run` installs them. Outside CI, `make synth`
synthesizes and times each build at the slow corner, `make pnr` places and
routes the design unit by unit, with four units that have no submodule of
their size at reduced sizes (see [doc/synthesis.rst](doc/synthesis.rst),
Layout), `make gate-NAME` and `make gate-reset` simulate the synthesized
netlist of the memory-to-memory build (doc/verification.rst, Gate-level
simulation), and the full-size measurements below have targets of their own.

## Measured results

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Four solves at 192x108, every cell at the four-point cap, from the solve start to the last warp write response | 7.0 M cycles | 5,345,959 cycles | `make unit-solve_stage-full` |
| Warp vertices within 0.5 pixel of a float64 solution, 192x108 | 99.9 % | 100 % (82,944 of 82,944) | `make unit-solve_stage-full` |
| Warp vertices within 0.5 pixel, 32x18 grids (bit-exact warps against the model) | 99.9 % | 100 % | `make unit-solve_stage`, `make top-e2e_warp` |
| Assembly cycles per vertex at the four-point cap | 111 | 96 | `make unit-asm_feed_cap` |
| LDLT cycles per column at band 109, n = 20,736 | 111 | 110.8 | `make unit-ldlt_engine-full` |
| Backward substitution cycles per column | about 12, at most 16 | 14 | `make unit-back_sub` |
| Analysis of one 1080p side-by-side frame at 512x288 | 10.0 M cycles | 4,573,177 cycles | `make unit-analysis_stage-full` |
| Saliency of one 512x288 frame | 4.2 M cycles | 3,549,968 cycles | `make unit-saliency` |
| Saliency samples clipped at 65535, two frames of each test clip source, both views | at most 1 % | 0 % of 10,032 at 256x144, 0.083 % of 331,776 at 512x288 (0.26 % for `mandelbrot`) | `make model-test` |
| Rendered 10-bit subpixels within 2 codes of a float64 EWA model, 640x360 panel, nine views | 99 % | 99.956 % to 100 % | `make unit-render_stage` |
| Render cycles per 1080p input line of the unit with three views, 3840-wide panel, nine views | 8,889 cycles | 6,720 cycles (0.857 splats a cycle, 4.48 records a splat) | `make unit-render_stage-full` |
| Window bank load at full size, records and retires per bank and cycle | below about 60 % | 43.5 % | `make unit-render_stage-full` |
| Memory-to-memory frame time at full size, estimated from the measured band | 10.0 M cycles | 7.40 M cycles | `make unit-render_stage-full` |
| Inline render stage at 320x180, delays of 10 and 16 lines, panel-rate sink: late, early and output-wait counts | 0 | 0, 0 and 0 | `make unit-render_stage_inline` |
| The same for the warp interpolation and render units alone | 8,889 cycles | 5,763 cycles (0.999 splats a cycle) | `make unit-render_stage-full FULL_PLUSARGS=+frontend` |
| Inline build at 1080p geometry (3840x2160 panel, nine views, solved 192x108 warp), delay of 10 lines, panel-rate sink, first 64 input lines: output delay, then late, early and output-wait counts | 10 lines, 0 | 10 lines received (9.44 line periods), 0, 0 and 0 | `make inline-target` |
| The same at a delay of 16 lines | 16 lines, 0 | 16 lines received (15.44 line periods), 0, 0 and 0 | `make inline-target TARGET_PLUSARGS=+target_largest_first` |
| The frame after an early-ended 1080p frame, delay of 16 lines | 16 lines, 0 | 16 lines received, 0, 0 and 0 | `make inline-target` |
| The same at a delay of 10 lines | 10 lines, 0 | 9 lines received, late and early 0, output waits 122,165, measured before the row grants after an early end were dropped and not rerun since (see Known issues) | `make inline-target TARGET_PLUSARGS=+target_largest_first` |
| The frame after an early start of frame at a line end, 320x180, delay of 10 lines: output delay, then late, early and output-wait counts | 10 lines, 0 | 10 lines received, 0, 0 and 0 (3 lines received before the row grants after an early end were dropped) | `make inline-early_end` |
| Longest `vin_tready` low after an early start of frame in mid-line, 320x180 | 4,096 cycles | 17 cycles | `make inline-recovery_midline` |
| The same over two early starts of frame a few pixels apart | 4,096 cycles | 32 cycles | `make inline-recovery_double` |
| `vin_tready` low at a start of frame with a solve still running, 320x180 | 256 cycles | 9 cycles | `make inline-recovery_late_solve` |
| Weight sums of the early-ended 1080p frame | balanced | 9,308,402,158 emitted = 8,073,217,793 retired + 1,235,184,365 discarded | `make inline-target` |
| Output frames of the memory-to-memory build against the model, 320x180 clip, 32x18 grid, nine views | bit-exact | 0 wrong pixels, 99.96 % of subpixels within 2 codes of float64 | `make top-e2e_frames`, `make top-e2e_baseline2` |
| Core clock worst slack at the slow corner, memory-to-memory build (4.68 M cells, 741,697 registers, 2.53 M um2) | 0 ps | -10 ps, on port buffers in front of macro pins inside RAM wrappers, against the share of the period guessed at the wrapper border. The latest path of the flat logic has +4.0 ps (doc/synthesis.rst, Results), measured before the register files moved from fakeregfile_128x64 to fakeregfile_64x64 and not rerun since | `make synth` |
| Core clock worst slack at the slow corner, inline build (4.66 M cells, 738,139 registers, 2.55 M um2) | 0 ps | -10 ps, on port buffers in front of macro pins inside RAM wrappers, against the share of the period guessed at the wrapper border. The latest path of the flat logic has +4.0 ps (doc/synthesis.rst, Results), measured before the register files moved from fakeregfile_128x64 to fakeregfile_64x64 and not rerun since | `make synth` |
| Panel clock worst slack at the slow corner, inline build | 0 ps | +400 ps or more, before repair | `make synth` |
| Units of `make pnr` that pass every layout check: every net routed, no router violation, minimum and maximum delays on every port, no negative slack at the slow and fast corners, routed netlist proved equal to the RTL | every unit | 46 of 49 listed units, five of them at reduced sizes. 13 of the 46 were laid out from commits c13da67 and a7b92d6, and the rest keep the figures of earlier runs (see Known issues for the rest) | `make pnr` |
| Worst setup and hold slack of the units that pass, slow and fast corners | 0 ps or more | setup +4.2 ps (`amv_ewa_lane`, slow), hold +7.4 ps (`amv_line_buffer`, fast), both from earlier runs. Of the units laid out again, setup +14.3 ps (`amv_matcher`, slow) and hold +10.5 ps (`amv_asm_core`, fast) | `make pnr` |
| Synthesized netlist of the memory-to-memory build, started from X: control outputs known before the first clock edge in reset, in reset and for 400 cycles after it | every one | every one | `make gate-reset` |
| The same test on a copy of the netlist whose `axi_arvalid` flop has no reset | fails on `axi_arvalid` | fails on `axi_arvalid` | `make gate-reset-probe` |
| Synthesized netlist through `e2e_short_band` (one frame through analysis, solve and render against the model) | passes | not run to its end: stopped at cycle 41,000 of 1,193,840 with no error, at 7 to 12 cycles a second, so about 28 to 47 hours for the whole test (see Known issues) | `make gate-e2e_short_band` |
| Inline source-line buffer of 16,384 pixels, synthesized alone | below the 35,678 um2 of one pixel a word in register files | 27,141 um2 with 8 single-port macros, two pixels a word | `make pnr UNITS=amv_line_buffer` |

## Known issues

Tests that fail on the design as it stands are listed in
`dv/known_failures.txt`, run by `make test` and reported without failing it.
The list below also holds the missed targets, the features not built yet and
the weaknesses found so far.

| Issue | Kind | Reason or figure |
| --- | --- | --- |
| Inline target after an early end | Partly rerun | The frame after an early end used to start its output after 9 input lines at delays of 16 and 10, with `CNT_OUT_WAIT` rising by 76,789 and 122,165 in `make inline-target`. The cause was a row grant that the panel output gave while the stream input padded the ended frame. The render stage passed it to the next frame's window, which runs a few cycles before that frame's start of frame reaches the stage, so row 0 left as soon as the render had passed it with the margin, and every later row was granted one row ahead of the pacing. The stage now drops the grants from an early end up to the next input start of frame. `make inline-early_end` reproduces the case at 320x180 and passes (3 input lines received at a delay of 10 before the change). `make inline-target` passes again in its default order, with the frame after the early end at a delay of 16 (16 lines received, zero late, early and wait counts). The other order (`TARGET_PLUSARGS=+target_largest_first`, delay 10 after the early end) has not been rerun to its end since the change. Both orders were started again on the tree of the latest long-test runs and stopped in the first 1080p frame without figures, because the run simulates about 15 M cycles and the loaded machine gave about 50 k cycles a minute. The input has no rows of wide splats (all but a few splats of the counted lines take one EWA pass), so the run does not exercise review finding R11 (doc/design_review.rst). |
| Core clock, memory-to-memory build | Missed timing | `make synth` gave -10 ps by the layout estimate, best figure after -111 ps, -30 ps and -39 ps in the runs before. The program RAM, L1 cache compare and LDLT record RAM paths of the earlier runs are no longer the latest, every macro pin of the assembly cores is driven from registers (doc/synthesis.rst, Issue decision off the macro pins), and the window's `op_valid` paths of the -39 ps run left the latest once `op_valid` drove only its bank. The ten latest endpoints, -9.6 ps to -6.4 ps, are port buffers in front of macro pins inside RAM wrappers, each timed against the share of the period that synthesis guessed for the wrapper border, and at this size synthesis does not time the paths across those borders as a whole. The flat logic's latest path has +4.0 ps. `make synth-module TOP=amv_window` gives -19 ps on the window's weight sum adders and a retire queue border, which are not among the latest of the whole build. |
| Core clock, inline build | Missed timing | `make synth` gave -10 ps by the layout estimate, after -30 ps before the registered program RAM address. The ten latest endpoints, -9.6 ps to -6.4 ps, are port buffers in front of macro pins inside RAM wrappers (FFT delay lines, write buffers, assembly data queues), each timed against the share of the period that synthesis guessed for the wrapper border, and at this size synthesis does not time the paths across those borders as a whole. The same buffers gave -6 ps to -10 ps in the runs before, so the estimate will not reach 0 ps while such a buffer misses its guess. The flat logic's latest path has +4.0 ps. The run took 10.6 GB and 26 minutes of processor time, close to the memory-to-memory build, with no memory over 4,096 bits in flops. Earlier inline runs took 4.2 GB in about 5 minutes, and why is not known. |
| Multiplier margins | Open | Module runs (`make synth-module`) leave the lane multiplier, the FFT twiddle multiply and the saliency multipliers within about 20 ps of the clock, because synthesis spends spare time on area. A margin of 50 ps was reached only with a clock uncertainty raised by 50 ps in a scratch copy of the constraints. In layout, the units that hold these multipliers and were run met setup at the slow corner (`amv_fp_mul` +40.7 ps, `amv_sal_mul` +21.9 ps, `amv_ewa_mul` +20.1 ps, `amv_fft_stage` +47.0 ps, `amv_pcs_lane` +143.2 ps, all `make pnr`), so synthesis keeps the same setup margin as the layout. |
| Inline blanking | Restriction | The last rows of an output frame are granted at the period of the last input line, so the input needs at least `OUT_DELAY[5:0]` blank lines between frames. |
| Inline frame without render | Restriction | The render stage's line buffer keeps every frame it is given until a render reads it or a later start of frame arrives behind it, and ignores an early end while no render runs. The core never gives it a frame that has neither: the stream input drops at the port every frame that starts no render (for example one refused for its configuration), and the scheduler withholds a render only from a frame that ended early before its render started. `make inline-target` renders a 1080p frame at the programmed delay right after a frame dropped for its configuration. A render stage used outside the core must keep to the same order. |
| Inline start of frame after a late solve | Partly run | A solve still running at an input start of frame is aborted and the slot starts at once, while the next solve and the first write into the aborted solve's set wait for its drain. `make unit-frame_sched_inline` lets every start of frame in within 8 cycles with drains of up to 300 cycles. `make inline-recovery_late_solve` passes: `vin_tready` is low 9 cycles at that start of frame (specification bound 256), the next solve's warp matches the model and the solver-memory checker is bound. `make inline-deadline_sof`, whose checks follow the same bound, passed on the tree of commit 04a6ab9 and again on 4f9cb6d: the start of frame that aborts the solve holds `vin_tready` low 9 cycles, the input is taken again 7 cycles after the start of frame while the solver drains about 3,300 cycles later, and the next solve's warp matches the model. |
| Inline start of frame after a change of input size | Weakness | In `make inline-trunc_resize` the input size changes from 320x180 to 256x144 after an early start of frame, and every frame is sent at the clip frame rate (a 144-line frame at 6,500 cycles a line with 20 blank lines, 1,066,000 cycles against the 1,048,576 of the analysis). The frame after the early start of frame is held 18 cycles in all, but the start of the next frame (a normal one) is held 170,851 cycles, where a 320x180 frame is held 7. The frame before it had no solve, because the frame before that was truncated, so the wait is not a late solve, and its cause has not been found. A live source would have to hold about 26 of its lines meanwhile. The test checks the 256-cycle bound of doc/interface.rst only at the starts of frame of `inline-deadline_sof` and the recovery tests, so it passes. |
| Inline input after an early start of frame | Partly run | The ended frame is aborted, not padded: the analysis drops it 8 cycles after the abort pulse once its issued bin writes have sent their data (`make unit-analysis_stage`), the slot starts at once, and the render of the next frame waits for the window clear while the input fills the source-line buffer. The sweep costs 360 cycles per written row at full size, so the buffer of about four lines holds one full clear (17.3 k cycles). Every inline test checks the longest `vin_tready` low after an early start of frame against the specification's 4,096 cycles. `make inline-recovery_midline` passes with 17 cycles, `make inline-early_sof` passes. The recovery tests in mid-frame (`make inline-recovery_midframe`), with two early starts of frame in a row (`inline-recovery_double`, 32 cycles in all) and at a cut between two sources (`inline-recovery_cut`, cut reported for the next complete frame) are among the long tests and passed on the tree of commit 4f9cb6d. The full-size stream run at the 1080p60 line timing (`make inline-stream-full`) builds, but was stopped after 13 minutes before input line 45 of its first frame on a loaded machine, a rate that puts its 21 M cycles above 11 hours, and has given no figures. |
| Inline analysis rate | Partly measured | With input offered at one pixel a cycle, the first frame of `make inline-target` (1080p side by side, 512x288 analysis, one view rendered) was taken at 7,684 cycles a line on average over lines 0 to 1035, below the 8,889 cycles of a 1080p60 line, and the next start of frame was let in about 0.23 M cycles after the last line. The test does not check this figure, and no full-size run has streamed frames at the 1080p60 line rate through the analysis. |
| Checks in CI | Budget missed | `make ci` runs lint, elab, test, coverage, formal and mutants at once, and they take their processes from one budget of `CI_JOBS` (the number of cores) through make's job server. `.ci/run` on a clean clone of commit 4f9cb6d with an empty home directory, with nothing else running on the 8 cores, passed in 1,418 s of wall clock, packages included, and `make ci` took 1,390 s and 147 processor-minutes against the specification's 30 minutes and about 180 processor-minutes. The checker counterparts of the proof invariants, bound in every top-level test since then, make the top-level tests two to three times slower (`top-por_traffic` 310 s of processor time against 81 s, most of it in the window bank checker). On the tree of commit ef8e6d1 `make ci` passed in 1,694 s and 203 processor-minutes, and on commit face508, which skips the bank checker's idle cycles, it took 2,025 s and 243 processor-minutes on the same idle machine and failed, because the coverage run of `unit-solve_stage` ran over its run limit (Coverage row). The same tests took up to half as long again in the second run, for no cause found. On commit de4bdf3, with that run built at -O1, `make ci` passed in 2,123 s and 235 processor-minutes. The best figure, 1,694 s (28 minutes) and 203 processor-minutes, keeps the 30 minutes and misses the processor budget, and the later two runs missed both. A 2-core machine has not been tried. See doc/verification.rst, Continuous integration. |
| Place and route | Failing and partly run | `make pnr` lays out every unit of both builds that has at most 40,000 cells after synthesis, the larger ones as their submodules, and `amv_l1_cache` (32 of 64 entries), `amv_window_port` (16 of 32 bank queues), `amv_matcher` (8 of 16 lanes), `amv_ldlt_lanes` (32 of 112 lanes) and `amv_pcs_dot` (8 of 112 lanes, so that its combinational adder `amv_pcs_add` is timed between registers) at the reduced sizes of `pnr/parameters.txt`, which doc/synthesis.rst (Layout) gives with their reasons. 46 of its 49 units pass every check. The RAM wrappers no longer use fakeregfile_128x64, whose abstract put 52 signal pins too close to its own power stripes for the router, and every unit that held it now routes with no violation. `amv_scene_cut` misses setup by 21,515.8 ps at the slow corner in two runs, one without and one with the clock skew limit: its thumbnail RAM is one wrapper of 324 fakeregfile_64x64 whose write address register drives every macro, and the wire to the farthest takes 22.6 ns. `amv_map_store` (1,296 macros) and `amv_window_bank` (one wrapper of 270) hold wrappers of the same kind and have not been laid out since the macro change. In their earlier runs `amv_map_store` was stopped in macro placement, and `amv_window_bank` missed setup by 4,937 ps from its write address register to the address pins of its macros and was stopped in the router's first pass. These three need the register stages and grouped fan-out that the architecture gives a wrapper of more than a few dozen macros. `amv_ldlt_lanes` at its shipped size of 112 lanes (two fakeregfile_64x64 a lane bank), laid out once outside the default list, routes with no violation and is proved equal to its RTL, but misses setup by 163.1 ps at the slow corner from a lane bank's read select register through the read multiplexer to the output `operand_a`, behind the 667 ps output budget (doc/synthesis.rst, Reduced sizes). Units not laid out again keep the figures of an earlier run, and the table in doc/synthesis.rst gives the commit of each row. Timing the minimum port delays from the earliest register of a unit's own tree removed few hold buffers (8,404 inserted in `amv_regs` against about 8,700 before), because most input paths end at registers clocked later. The gate-level runs of the synthesized netlist have rows of their own. |
| Gate-level top-level test | Not run to its end | The sign-off requires one top-level test on the synthesized netlist to pass. `make gate-e2e_short_band`, the shortest test that takes a frame through analysis, solve and render against the model, runs the whole netlist (4.67 M cells) at 7 to 12 cycles a second on a machine loaded to about 30 on 8 cores, so its 1,193,840 cycles would take 28 to 47 hours, and at the 16 cycles per processor second measured about 21 hours on an idle core. It was stopped at cycle 41,000, in the analysis of frame 0, with no error up to there. The design was not cut down to make the run fit. Shorter tests of `tb_m2m` pass on the netlist with every check at the ports, `make gate-reg_reset` (308 cycles), `make gate-core_reset` (2,877 cycles, a core reset during an APB access and AXI reads), `make gate-reg_rw` (5,760 cycles) and eight other short tests (doc/verification.rst, Gate-level results), but none of them moves a frame. `por_traffic`, the other `e2e_` tests and `illegal_axi`, which has no netlist run, were not run on the netlist. |
| Formal proofs | Bounded proofs | `make formal` runs the 23 proofs of doc/verification.rst (Running the proofs) with a limit of 600 s each, and fails on any failure, undecided proof or time-out. In the `make ci` run of the row above all 23 passed in 589 s of wall clock and 470 s of processor time. The read arbiter, the write arbiter with its grant and answer bounds, the synchronous FIFO in both pop forms, the clock-crossing FIFO, the window bank and the window's bank queue pass in full, by PDR or k-induction, and the window's records, token order and weight sums pass by k-induction at two units, four banks and two rows. Bounded only: the window's ownership and bank order at 20 cycles, which reach the first reuse of an address and the first two records of a group for one bank but no discard or second frame, the L1 cache at 12 and 10 cycles on a four-lane cache, and the port guard at 16. The window's `order` task is the nearest to its limit, at 207 s in that run, and on a machine loaded to about 25 it took 394 s and once ran into the limit at cycle 19 of 20. Details and times are in the verification plan. |
| Coverage | Met, runs left out | `make coverage` runs in `make ci`. In the run of the Checks in CI row it reached 96.2 % of lines and 96.8 % of branches of both shipped builds and hit all six cover points, in 712 s of wall clock and 2,035 s of processor time. It runs the unit tests and a register test of both shipped builds from random initial state, and leaves out the analysis stage, the window and both render stage unit runs, whose stimulus or simulation costs minutes each, and the top-level tests, whose models take about ten minutes each to compile (listed with reasons in `dv/coverage/skip.txt` and `top_tests.txt`), so the window files are reached only by the register test, with no traffic. The longest run, `unit-solve_stage`, simulated for 400 s of its run limit of 600 s at -O0 in that run and ran over the limit on a machine loaded to about 20 on 8 cores, failing `make ci` once, so it is now built at -O1, and passed in 1,237 s with its compile in the next `make ci` (doc/verification.rst, Figures). See doc/verification.rst, Coverage. |
| Random initial state in coverage | Weakness | In `make coverage`, which starts every register and memory at a random value in Verilator, a flop reset through `amv_reset_sync` sees no reset edge when the synchronizer's output or input starts low, so it keeps its random value until its first clock edge, while in hardware the reset level holds it. The top-level testbenches and the unit testbenches of every unit with a reset synchronizer inside (`analysis_stage`, `async_fifo`, `axi_guard`, `panel_out`, `render_stage_inline` and `solve_stage`) therefore hold the assertions off until the first edge of each clock has passed. `unit-panel_out`, whose FIFO checker found a side of the clock-crossing FIFO open in reset at that edge, now passes in `make coverage` and is no longer a known failure. No assertion checks the design at the first clock edge. |
| Unit checkers at the top level | Run on an earlier tree | Both top-level file lists bind the checker of every unit of their build, the window port, window queue and reset synchronizers included. With them, and from a random start state, `make test` passes, as in the run of the Checks in CI row. The long tests passed on the tree of commit 4f9cb6d (row above), where the window queue's checker was bound only in its unit test and the window port and reset synchronizer checkers did not exist. |
| Random start state | Weakness | Every test starts the design from a random state drawn from its seed and runs it in two states, so an unknown value can no longer reach a check, and only the netlist runs (`make gate-reset`, `make gate-NAME`) run the design in four states. The unit testbenches whose units hold a reset synchronizer hold the assertions off up to the first clock edge, as the top-level testbenches do (see the row above). `unit-render_stage_inline` passes from a random start on seed 1. |
| Long tests | Outside CI, run on an earlier tree | The 32 top-level and render-stage tests of `dv/tests_long.txt` run only in `make test-long`, before a release, because each takes 9 to 45 minutes of processor time. `make test` keeps three inline tests and four memory-to-memory tests that run clip frames against the model (doc/verification.rst, Long tests). `make test-long TEST_JOBS=5` on the tree of commit 4f9cb6d, from a random start state and with the unit checkers bound, passed 31 of the 32 tests (seed 1) in 8,850 s of wall clock and 725 processor-minutes on a shared machine. `inline-trunc_resize` failed on the 4,096-cycle bound after an early start of frame, because its generator sent 144-line frames faster than the analysis takes them, and it passes since those frames are sent at the clip frame rate (row on the change of input size). The checkers bound at the top level since that tree, the tests' pacing change and the shared testbench includes have not been run in the other long tests. See doc/verification.rst, Last run of the long tests. |
| Saliency peaks | Restriction | The saliency map scale is the same at both analysis sizes, so that the mean sample and the solver's weights stay alike, and the largest samples at 512x288 clip at 65535, within the limit of 1 % (clipped shares under Measured results). In the 1080p frame of `make unit-analysis_stage-full`, 7 and 4 of the 20,736 saliency samples of the two views clip, in the RTL and the model alike. |
| Backward substitution | Below target | 14 cycles a column against the target of about 12, inside the limit of 16 (`make unit-back_sub`). |
| Feeder bin reads | Weakness | The feeder reads each view's bins three times per solve (match count, x problem, y problem). |
| Memory macros | To confirm | The RAM wrappers assume that a register file returns the old word on a read and a write of one address and that enables and mask bits are active high, which the platform does not document. The models of fakeregfile_64x64 and fakeregfile_32x46 in `dv/macros` have the pins of the platform's Liberty files and this behaviour. |
| Illegal AXI requests | Weakness | The arbiters' local SLVERR answers are checked in simulation by the unit tests (`make unit-axi_rd_arb`, `unit-axi_wr_arb`) and by one top-level test of each build (`make top-illegal_axi`, `make inline-illegal_axi`), which force an unaligned or page-crossing address onto one request of a read client and of a write client. Both pass. A request over 16 beats is tested in the unit tests only, because a forced length would hand a read client more beats than it asked for or wait for write beats that the client does not hold. `make formal` proves the read arbiter's local answer and report in full. `make formal` proves the write arbiter's order, answers and grant and answer bounds in full with illegal requests at two clients, with lengths of 1 to 4 and 17 to 20 beats. An illegal write also keeps its place in the order queue until its data has drained, one beat a cycle, so at full size an illegal burst of more than about 60 beats at the head of a full order queue keeps every other client waiting past the 64-cycle grant bound, and `a_grant_bound` would fail in such a run. This follows from the design and has not been run. An illegal write keeps its place in the data order, so a client that cannot present all `len` + 1 data beats of it stops the write data of every client until a core reset, and an illegal read answered with more beats than the client's buffer holds overruns that buffer. |
| EWA frame start | Restriction | An EWA unit's frame start must come while it is idle, because its lattice tables are rebuilt at once. |
| Literal port widths | Open | Ports, records and registers carry named widths across the render, assembly, feature, solver and control units. Some ports still have literal widths: the 22-bit signed samples and lengths of `amv_fft`, `amv_fft_stage` and `amv_phase_norm` (the formatter fails on signed non-ANSI declarations), the ring ports of `amv_qft_stripe`, `amv_scaler_hpass` and `amv_scaler_vpass`, the reciprocals of `amv_asm_feed_words`, the stall count and read kind of the LDLT engine, the AXI error fields of `amv_regs`, the generated tables and the top-level ports. |
