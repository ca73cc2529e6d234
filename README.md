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
- Memories: two-port arrays in the platform's fakeregfile_64x64 and
  fakeregfile_32x46 macros, and the largest of them (the window banks, the map
  store, the binners' cell windows and the scene-cut thumbnail) behind a staged
  RAM tree that reaches groups of macros through two register levels, with
  read-modify-write forwarding over the longer loop.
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
also runs alone. The test and coverage runners record every test's wall and
processor time in the build folder (`build/test_times.txt`,
`build/coverage/run_times.txt`) and start the next run's longest tests first
by those times, or by the committed lists in `dv/run_tests.py` and
`dv/coverage/run.py` where the build folder has no record.

`make test-long` runs the tests that take too long for CI, listed in
`dv/tests_long.txt`, and must pass before every release.
`make unit-NAME`, `make top-NAME` and `make inline-NAME` run one test. The
suites and their times are described in
[doc/verification.rst](doc/verification.rst). The
Python packages are NumPy, SciPy and pytest, and the clip generator needs
Debian's `ffmpeg`. `.ci/run` installs them. Outside CI, `make synth`
synthesizes and times each build at the slow corner, `make pnr` places and
routes the design unit by unit, with six units that have no submodule of
their size at reduced sizes (see [doc/synthesis.rst](doc/synthesis.rst),
Layout), `make gate-NAME` and `make gate-reset` simulate the synthesized
netlist of the memory-to-memory build (doc/verification.rst, Gate-level
simulation), and the full-size measurements below have targets of their own.

## Measured results

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Four solves at 192x108, every cell at the four-point cap, from the solve start to the last warp write response | 7.0 M cycles | 5,345,592 cycles | `make unit-solve_stage-full` |
| Warp vertices within 0.5 pixel of a float64 solution, 192x108 | 99.9 % | 100 % (82,944 of 82,944) | `make unit-solve_stage-full` |
| Warp vertices within 0.5 pixel, 32x18 grids (bit-exact warps against the model) | 99.9 % | 100 % | `make unit-solve_stage`, `make top-e2e_warp` |
| Assembly cycles per vertex at the four-point cap | 111 | 96 | `make unit-asm_feed_cap` |
| LDLT cycles per column at band 109, n = 20,736 | 111 | 110.8 | `make unit-ldlt_engine-full` |
| Backward substitution cycles per column | about 12, at most 16 | 14 | `make unit-back_sub` |
| Analysis of one 1080p side-by-side frame at 512x288 | 10.0 M cycles | 4,573,177 cycles | `make unit-analysis_stage-full` |
| Saliency of one 512x288 frame | 4.2 M cycles | 3,549,968 cycles | `make unit-saliency` |
| Saliency samples clipped at 65535, two frames of each test clip source, both views | at most 1 % | 0 % of 10,032 at 256x144, 0.083 % of 331,776 at 512x288 (0.26 % for `mandelbrot`) | `make model-test` |
| Rendered 10-bit subpixels within 2 codes of a float64 EWA model, 640x360 panel, nine views | 99 % | 99.956 % to 100 % | `make unit-render_stage` |
| Render cycles per 1080p input line of the unit with three views, 3840-wide panel, nine views | 8,889 cycles | 6,720 cycles (0.857 splats a cycle, 4.48 records a splat), the same again with the window banks on staged RAMs and a 7-cycle read-modify-write loop | `make unit-render_stage-full` |
| Window bank load at full size, records and retires per bank and cycle | below about 60 % | 43.5 %, the same again with the staged window banks | `make unit-render_stage-full` |
| Memory-to-memory frame time at full size, estimated from the measured band | 10.0 M cycles | 7.40 M cycles | `make unit-render_stage-full` |
| Inline render stage at 320x180, delays of 10 and 16 lines, panel-rate sink: late, early and output-wait counts | 0 | 0, 0 and 0 | `make unit-render_stage_inline` |
| The same for the warp interpolation and render units alone | 8,889 cycles | 5,763 cycles (0.999 splats a cycle) | `make unit-render_stage-full FULL_PLUSARGS=+frontend` |
| Inline build at 1080p geometry and the 1080p60 line period (3840x2160 panel, nine views, solved 192x108 warp, panel-rate sink), band of 96 input lines at the largest `SIGMA2_DISP`, where every splat inside the panel takes 4 EWA passes, delays of 10 and then 16 lines: output delay, late, early and output-wait counts and weight sums of each frame | 10 and 16 lines, 0, balanced | Not run to its end: the input was held more than 4,096 cycles about 48,000 cycles into the first measured frame (fails), and the run was stopped before line 45 of that frame, so the counters and sums were not read (Known issues) | `make inline-target` on commit 5be565d |
| The same with the delay of 16 lines first | 16 and 10 lines, 0, balanced | Not run to its end: the input was held more than 4,096 cycles about 48,000 cycles into the first measured frame (fails), and the run was stopped before line 45 of that frame, so the counters and sums were not read (Known issues) | `make inline-target TARGET_PLUSARGS=+target_largest_first` on commit 5be565d |
| The frame after an early start of frame at a line end, 320x180, delay of 10 lines: output delay, then late, early and output-wait counts | 10 lines, 0 | 10 lines received, 0, 0 and 0 (3 lines received before the row grants after an early end were dropped) | `make inline-early_end` |
| Longest `vin_tready` low after an early start of frame in mid-line, 320x180 | 4,096 cycles | 17 cycles | `make inline-recovery_midline` |
| The same over two early starts of frame a few pixels apart | 4,096 cycles | 32 cycles | `make inline-recovery_double` |
| `vin_tready` low at a start of frame with a solve still running, 320x180 | 16 cycles | 9 cycles, counted up to the end of line 0 | `make inline-recovery_late_solve` |
| `vin_tready` low at the start of frame after a 256x144 frame on the 360-row panel that follows a frame without a solve | 16 cycles | 5 cycles up to the take of its eighth pixel, 8 up to the end of its line 0 (170,848 and 170,851 before the rows below the image were allowed at once) | `make inline-cut_resize` |
| `vin_tready` low at the four starts of frame of `inline-trunc_resize`: two 320x180 frames, an early start of frame with a change to 256x144, and a normal 256x144 frame after it | 16 cycles, and 4,096 in all after the early one | 5, 5, 15 (18 in all) and 5 cycles up to the eighth pixel, where the last was 170,851 up to the end of line 0 before | `make inline-trunc_resize` |
| Output frames of the memory-to-memory build against the model, 320x180 clip, 32x18 grid, nine views | bit-exact | 0 wrong pixels, 99.96 % of subpixels within 2 codes of float64 | `make top-e2e_frames`, `make top-e2e_baseline2` |
| Core clock worst slack at the slow corner, memory-to-memory build (5.17 M cells, 867,869 registers, 12,863 macros, 3.68 M um2) | 0 ps | -10 ps by the layout estimate, on the enable pin of a register-file macro inside a RAM wrapper timed against the share of the period guessed at the wrapper border (doc/synthesis.rst, Results) | `make synth` on commit bc1bc26 |
| Core clock worst slack at the slow corner, inline build (5.15 M cells, 864,312 registers, 12,852 macros, 3.71 M um2) | 0 ps | -10 ps, on the same kind of path | `make synth` on commit bc1bc26 |
| Panel clock worst slack at the slow corner, inline build | 0 ps | +433 ps before repair | `make synth` on commit bc1bc26 |
| Units of `make pnr` that pass every layout check: every net routed, no router violation, minimum and maximum delays on every port, no negative slack at the slow and fast corners, routed netlist proved equal to the RTL | every unit | 49 of 49 listed units, six of them at reduced sizes. 16 of the 49 were laid out from commits c13da67, a7b92d6, fe1d24f, 13cb7a9 and 6791c84, and the rest keep the figures of earlier runs (doc/synthesis.rst, Layout) | `make pnr` |
| Worst setup and hold slack of the units that pass, slow and fast corners | 0 ps or more | setup +4.2 ps (`amv_ewa_lane`, slow, from an earlier run), hold +3.0 ps (`amv_window_bank`, fast, commit fe1d24f). Of the units laid out again, setup +14.3 ps (`amv_matcher`, slow) | `make pnr` |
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
| Inline target with wide splats | Not run to its end | `make inline-target` sends every line at the 1080p60 line period and measures a band of 96 input lines in each of two frames at the largest `SIGMA2_DISP` (0xFFFF) and a baseline scale of 1.375, where by the model every splat inside the panel takes 4 EWA passes (551,657 of unit 0's 552,960 splats in the band, the rest outside the panel), the case of review finding R11 (doc/verification.rst, Inline tests). Both orders were run on commit 5be565d and stopped at the end of the working time, about 17 minutes into the first measured frame. In each, the first frame passed its line-rate check (Inline analysis rate), the warp of the solve became complete at cycle 15,380,013, and the first measured frame started at cycle 15,403,912 (delay of 10 lines in the default order, 16 in the other). About 48,000 cycles later, near its sixth line, the `vin_tready` monitor failed the test in both orders because the input had been held more than the 4,096 cycles that doc/interface.rst allows after a start of frame that ends a frame early (here the one-line dropped frame), and line 45 was not reached before the stop. A live source at the 1080p60 rate cannot be held, so this is a miss of the target either way. The likely cause is the render of the wide splats, which falls behind and fills the source-line buffer, but the run stopped before the counters were read. The simulator averaged 147 k and 167 k cycles a minute over the first frame, so a whole run (17 M to 20 M cycles, the more the longer the input is held) projects to about 2 to 2.5 hours of one core on that machine. By the model the target will be missed: unit 0 needs 23,040 cycles of EWA passes for each input line of 8,889 cycles, and at the margin of 23 rows that the band's reach needs, the render slack at the panel rate is -2.5 lines at a delay of 10 lines, so the output waits at that delay even behind a render at full rate. The earlier form of the test (first frame at one pixel a cycle, first 64 lines of each frame at the default anti-aliasing and a margin of 16 rows) passed in its default order after the row grants from an early end were dropped, and its other order (delay of 10 lines after an early end) was not rerun before it was replaced. |
| Inline margin above 23 rows | Weakness | The configuration check accepts a margin (`OUT_DELAY[21:16]`) of up to 32 rows, but at two panel rows an input line the token rule and the window throttle (doc/render.rst, Retiring) retire no row from a margin of 24 rows. A unit starts a source row only while its nominal row plus the margin lies below the retire row plus 48, and row 0 retires only once it lies more than the margin above every unit's next nominal row, so at 24 rows every unit stops after source row 11, and at 32 rows after source row 7, with no row retired. The render stage's statement that the two rules cannot deadlock holds up to 23 rows. The model gives these figures (`inline.rules_progress`, `make model-test`), and no simulation has run such a margin. Views at twice the baseline (baseline scale 2, views from -0.5 to 1.5) at 1080p with a keystone of 11 pixels reach 26 rows below their nominal row at the default `SIGMA2_DISP` and 29 at the largest, so they need a margin of 27 or 30 rows and cannot be rendered inline. |
| Core clock, memory-to-memory build | Missed timing | `make synth` gave -10 ps by the layout estimate, best figure after -111 ps, -30 ps and -39 ps in the runs before. The program RAM, L1 cache compare and LDLT record RAM paths of the earlier runs are no longer the latest, every macro pin of the assembly cores is driven from registers (doc/synthesis.rst, Issue decision off the macro pins), and the window's `op_valid` paths of the -39 ps run left the latest once `op_valid` drove only its bank. The ten latest endpoints, -9.6 ps to -6.4 ps, are port buffers in front of macro pins inside RAM wrappers, each timed against the share of the period that synthesis guessed for the wrapper border, and at this size synthesis does not time the paths across those borders as a whole. The flat logic's latest path has +4.0 ps. `make synth-module TOP=amv_window` gives -19 ps on the window's weight sum adders and a retire queue border, which are not among the latest of the whole build. |
| Core clock, inline build | Missed timing | `make synth` gave -10 ps by the layout estimate, after -30 ps before the registered program RAM address. The ten latest endpoints, -9.6 ps to -6.4 ps, are port buffers in front of macro pins inside RAM wrappers (FFT delay lines, write buffers, assembly data queues), each timed against the share of the period that synthesis guessed for the wrapper border, and at this size synthesis does not time the paths across those borders as a whole. The same buffers gave -6 ps to -10 ps in the runs before, so the estimate will not reach 0 ps while such a buffer misses its guess. The flat logic's latest path has +4.0 ps. The run took 10.6 GB and 26 minutes of processor time, close to the memory-to-memory build, with no memory over 4,096 bits in flops. Earlier inline runs took 4.2 GB in about 5 minutes, and why is not known. |
| Multiplier margins | Open | Module runs (`make synth-module`) leave the lane multiplier, the FFT twiddle multiply and the saliency multipliers within about 20 ps of the clock, because synthesis spends spare time on area. A margin of 50 ps was reached only with a clock uncertainty raised by 50 ps in a scratch copy of the constraints. In layout, the units that hold these multipliers and were run met setup at the slow corner (`amv_fp_mul` +40.7 ps, `amv_sal_mul` +21.9 ps, `amv_ewa_mul` +20.1 ps, `amv_fft_stage` +47.0 ps, `amv_pcs_lane` +143.2 ps, all `make pnr`), so synthesis keeps the same setup margin as the layout. |
| Inline blanking | Restriction | The last rows of an output frame are granted at the period of the last input line, down to the nominal row below the last source row, and the rows of a panel taller than the image (`PANEL_STEP[31:16]` x `IN_SIZE[26:16]` / 4096 rows) after that as fast as the sink takes them. The input therefore needs at least `OUT_DELAY[5:0]` - 1 blank line periods between frames, plus the time in which the sink takes the rows below the image. A sink slower than the panel rate or an input without blanking holds the next start of frame until the output frame has left (doc/interface.rst, Input hold at a start of frame). |
| Inline frame without render | Restriction | The render stage's line buffer keeps every frame it is given until a render reads it or a later start of frame arrives behind it, and ignores an early end while no render runs. The core never gives it a frame that has neither: the stream input drops at the port every frame that starts no render (for example one refused for its configuration), and the scheduler withholds a render only from a frame that ended early before its render started. `make inline-target` renders a 1080p frame at the programmed delay right after a frame dropped for its configuration. A render stage used outside the core must keep to the same order. |
| Inline start of frame after a late solve | Partly run | A solve still running at an input start of frame is aborted and the slot starts at once, while the next solve and the first write into the aborted solve's set wait for its drain. `make unit-frame_sched_inline` lets every start of frame in within 8 cycles with drains of up to 300 cycles. `make inline-recovery_late_solve` passes: `vin_tready` is low 9 cycles at that start of frame up to the end of its line 0 (specification bound 16 up to the take of the eighth pixel, 256 when it ran), the next solve's warp matches the model and the solver-memory checker is bound. `make inline-deadline_sof`, whose checks follow the same bound, passed on the tree of commit 04a6ab9 and again on 4f9cb6d: the start of frame that aborts the solve holds `vin_tready` low 9 cycles, the input is taken again 7 cycles after the start of frame while the solver drains about 3,300 cycles later, and the next solve's warp matches the model. |
| Inline input after an early start of frame | Partly run | The ended frame is aborted, not padded: the analysis drops it 8 cycles after the abort pulse once its issued bin writes have sent their data (`make unit-analysis_stage`), the slot starts at once, and the render of the next frame waits for the window clear while the input fills the source-line buffer. The sweep costs 360 cycles per written row at full size, so the buffer of about four lines holds one full clear (17.3 k cycles). Every inline test checks the longest `vin_tready` low after an early start of frame against the specification's 4,096 cycles, and every other start of frame against 16 cycles up to the take of the frame's eighth pixel, except in `inline-full_rate` (no blanking) and `inline-sink_random` (a sink slower than the panel). An early start of frame inside the window's clear after a core reset held the input for good, because the window dropped the discard, until the window kept it (`make inline-cut_resize`). `make inline-recovery_midline` passes with 17 cycles, `make inline-early_sof` passes. The recovery tests in mid-frame (`make inline-recovery_midframe`), with two early starts of frame in a row (`inline-recovery_double`, 32 cycles in all) and at a cut between two sources (`inline-recovery_cut`, cut reported for the next complete frame) are among the long tests and passed on the tree of commit 4f9cb6d. The full-size stream run at the 1080p60 line timing (`make inline-stream-full`) builds, but was stopped after 13 minutes before input line 45 of its first frame on a loaded machine, a rate that puts its 21 M cycles above 11 hours, and has given no figures. |
| Start-of-frame hold check | Partly run | The `vin_tready` monitor now fails any start of frame that is not early past 16 cycles up to the take of the frame's eighth pixel, in every inline test. Of the inline tests it has run in `inline-cut_resize`, `inline-trunc_resize`, `inline-delay_min`, `inline-early_end`, `inline-config_error` (whose refused frames are sent without blanking and so are logged, not checked), `inline-reg_reset`, `inline-panel_reset` and `inline-core_reset` (which offer no start of frame), and `inline-recovery_midline`, each passing on seed 1. The other long inline tests, `inline-target` and `inline-stream-full` have not been run with it, and a start of frame that it fails there makes that test a known failure. The unit test `frame_sched_inline` still lets a start of frame in within its own 256 cycles at the scheduler. |
| Inline analysis rate | Partly measured | `make inline-target` now sends its first frame (1080p side by side, 512x288 analysis, one view rendered) at the 1080p60 line period of 8,889 cycles with 45 blank lines, and fails if any line is held past its period. In both orders, run on commit 5be565d and stopped later in the first measured frame (Inline target with wide splats), all 1,080 lines were taken within their period, with `vin_tready` low 7 cycles in all, each of them at its start of frame and at most 5 in a row, and the next frame's first line was sent at cycle 10,006,192, one frame period after the first. With input offered at one pixel a cycle, the earlier form of the test took the same frame at 7,684 cycles a line on average. No run has yet streamed several whole frames at that rate through the analysis. |
| Checks in CI | Budget missed | `make ci` runs lint, elab, test, coverage, formal and mutants at once, and they take their processes from one budget of `CI_JOBS` (the number of cores) through make's job server. `.ci/run` on a clean clone of commit 4f9cb6d with an empty home directory, with nothing else running on the 8 cores, passed in 1,418 s of wall clock, packages included, and `make ci` took 1,390 s and 147 processor-minutes against the specification's 30 minutes and about 180 processor-minutes. The checker counterparts of the proof invariants, bound in every top-level test since then, make the top-level tests two to three times slower (`top-por_traffic` 310 s of processor time against 81 s, most of it in the window bank checker). On the tree of commit ef8e6d1 `make ci` passed in 1,694 s and 203 processor-minutes, and on commit face508, which skips the bank checker's idle cycles, it took 2,025 s and 243 processor-minutes on the same idle machine and failed, because the coverage run of `unit-solve_stage` ran over its run limit (Coverage row). The same tests took up to half as long again in the second run, for no cause found. On commit de4bdf3, with that run built at -O1, `make ci` passed in 2,123 s and 235 processor-minutes. The best figure, 1,694 s (28 minutes) and 203 processor-minutes, keeps the 30 minutes and misses the processor budget, and the later two runs missed both. A 2-core machine has not been tried. Since commit 42a947a the window bank checker is bound only in the window and render stage unit tests. In one run each on a machine shared at a load average of 20 to 40, `top-e2e_frames` took 658 s of processor time against 1,033 s before, `inline-recovery_midline` 737 s against 743 s, and `unit-render_stage`, which now binds the bank checker, 734 s. At that load `inline-recovery_midline` ran for 3,662 s of wall clock, past the runner's limit of 3,600 s a test, and `top-e2e_frames` for 3,374 s. `make ci` and the single tests have not been run on an idle machine since (doc/verification.rst, Top-level tests without the bank checker). See doc/verification.rst, Continuous integration. |
| Place and route | Partly run | `make pnr` lays out every unit of both builds that has at most 40,000 cells after synthesis, the larger ones as their submodules, and `amv_l1_cache` (32 of 64 entries), `amv_window_port` (16 of 32 bank queues), `amv_matcher` (8 of 16 lanes), `amv_ldlt_lanes` (32 of 112 lanes), `amv_pcs_dot` (8 of 112 lanes, so that its combinational adder `amv_pcs_add` is timed between registers) and `amv_map_store` (3,072 of 10,368 words a bank, 47,927 cells at full size) at the reduced sizes of `pnr/parameters.txt`, which doc/synthesis.rst (Layout) gives with their reasons. All 49 units pass every check. The RAM wrappers no longer use fakeregfile_128x64, whose abstract put 52 signal pins too close to its own power stripes for the router. `amv_window_bank` (whole), `amv_map_store` (reduced) and `amv_scene_cut`, whose wrappers of hundreds of macros hung on one address register (the scene-cut detector missed setup by 21,515.8 ps), now pass with their RAMs staged in two register levels. Units not laid out again keep the figures of an earlier run, and the table in doc/synthesis.rst gives the commit of each row. The full-size map store and the glue logic of the units laid out as their submodules are not laid out. Timing the minimum port delays from the earliest register of a unit's own tree removed few hold buffers (8,404 inserted in `amv_regs` against about 8,700 before), because most input paths end at registers clocked later. The gate-level runs of the synthesized netlist have rows of their own. |
| Gate-level top-level test | Not run to its end | The sign-off requires one top-level test on the synthesized netlist to pass. `make gate-e2e_short_band`, the shortest test that takes a frame through analysis, solve and render against the model, runs the whole netlist (4.67 M cells) at 7 to 12 cycles a second on a machine loaded to about 30 on 8 cores, so its 1,193,840 cycles would take 28 to 47 hours, and at the 16 cycles per processor second measured about 21 hours on an idle core. It was stopped at cycle 41,000, in the analysis of frame 0, with no error up to there. The design was not cut down to make the run fit. Shorter tests of `tb_m2m` pass on the netlist with every check at the ports, `make gate-reg_reset` (308 cycles), `make gate-core_reset` (2,877 cycles, a core reset during an APB access and AXI reads), `make gate-reg_rw` (5,760 cycles) and eight other short tests (doc/verification.rst, Gate-level results), but none of them moves a frame. `por_traffic`, the other `e2e_` tests and `illegal_axi`, which has no netlist run, were not run on the netlist. |
| Formal proofs | Bounded proofs | `make formal` runs the 24 proofs of doc/verification.rst (Running the proofs) with a limit of 600 s each, and fails on any failure, undecided proof or time-out. In the `make ci` run of the row above all 23 of that time passed in 589 s of wall clock and 470 s of processor time. The window bank's harness has since been rewritten for the staged bank. Run alone on that change, its proof passed in 166 s, its cover task reached all 28 of its covers, and the four window tasks passed (`python3 dv/formal/run.py amv_window_bank`, then `python3 dv/formal/run.py amv_window`). The read arbiter, the write arbiter with its grant and answer bounds, the synchronous FIFO in both pop forms, the clock-crossing FIFO, the window bank and the window's bank queue pass in full, by PDR or k-induction, and the window's records, token order and weight sums pass by k-induction at two units, four banks and two rows. Bounded only: the window's ownership and bank order at 20 cycles, which reach the first reuse of an address and the first two records of a group for one bank but no discard or second frame, the L1 cache at 12 and 10 cycles on a four-lane cache, and the port guard at 16. The window's `order` task is the nearest to its limit, at 207 s in that run, and on a machine loaded to about 25 it took 394 s and once ran into the limit at cycle 19 of 20. Details and times are in the verification plan. |
| Coverage | Met, not run whole in one pass | `make coverage` runs in `make ci`. It runs the unit tests, the coverage forms of the analysis stage test, the two render stage tests and the solve stage test (the same checks on less stimulus, `dv/coverage/forms.txt`) and a register test of both shipped builds, from random initial state. It leaves out the top-level tests, whose models take about ten minutes each to compile (`dv/coverage/skip.txt`, `top_tests.txt`). `unit-window` had never ended in Verilator because of a testbench wait that Verilator does not evaluate again, and now runs with its full stimulus (doc/verification.rst, Window test in Verilator). The solve stage's coverage run simulated for 176 s of processor time in its coverage form and is built at -O0 again. On the tree of commit aa894da, `make coverage COVERAGE_FLAGS="--jobs 2"` ran 33 of its 35 runs to a pass in 2,508 s of wall clock and 1,575 s of processor time. The two render stage runs were stopped after 26 minutes each in their -O1 compile, which now keeps its start-up code at -O0, and passed when run again on their own. All 35 runs merged reach 98.8 % of lines and 98.5 % of branches and hit all six cover points, with the elaboration-time functions of `dv/coverage/exclusions.txt` left out. No single `make coverage` has run all 35 runs since, so its whole time is not known. Every window file is at 100 %. The analysis stage's coverage form (two clip frames and four inline frames) passes in 268 s with its -O1 build, 206 s of it in the simulation, and passes in the simulator. Merged by the runner with only the shipped builds and `unit-features` on the tree of commit a2d4d18 (`python3 dv/coverage/run.py --jobs 1 unit-analysis_stage`, then `--jobs 2 builds unit-features` into the same build folder), it reaches 100 % of the lines and 98.1 % of the branches (102 of 104) of `amv_analysis_stage.v`, and the features test, now with its records held off until the pipeline stalls, reaches 100 % of both in `amv_features.v`, `amv_corner.v`, `amv_nms.v`, `amv_wh_desc.v` and `amv_tile_cap.v` (doc/verification.rst, Coverage, Figures and Files below 95 %). A whole `make coverage` has not been run with these changes. |
| Random initial state in coverage | Weakness | In `make coverage`, which starts every register and memory at a random value in Verilator, a flop reset through `amv_reset_sync` sees no reset edge when the synchronizer's output or input starts low, so it keeps its random value until its first clock edge, while in hardware the reset level holds it. The top-level testbenches and the unit testbenches of every unit with a reset synchronizer inside (`analysis_stage`, `async_fifo`, `axi_guard`, `panel_out`, `render_stage_inline` and `solve_stage`) therefore hold the assertions off until the first edge of each clock has passed. `unit-panel_out`, whose FIFO checker found a side of the clock-crossing FIFO open in reset at that edge, now passes in `make coverage` and is no longer a known failure. No assertion checks the design at the first clock edge. |
| Unit checkers at the top level | Run on an earlier tree | Both top-level file lists bind the checker of every unit of their build, the window port, window queue and reset synchronizers included. With them, and from a random start state, `make test` passes, as in the run of the Checks in CI row. The long tests passed on the tree of commit 4f9cb6d (row above), where the window queue's checker was bound only in its unit test and the window port and reset synchronizer checkers did not exist. |
| Random start state | Weakness | Every test starts the design from a random state drawn from its seed and runs it in two states, so an unknown value can no longer reach a check, and only the netlist runs (`make gate-reset`, `make gate-NAME`) run the design in four states. The unit testbenches whose units hold a reset synchronizer hold the assertions off up to the first clock edge, as the top-level testbenches do (see the row above). `unit-render_stage_inline` passes from a random start on seed 1. |
| Long tests | Outside CI, run on an earlier tree | The 33 top-level and render-stage tests of `dv/tests_long.txt` run only in `make test-long`, before a release, because each takes 9 to 45 minutes of processor time. `make test` keeps three inline tests and four memory-to-memory tests that run clip frames against the model (doc/verification.rst, Long tests). `make test-long TEST_JOBS=5` on the tree of commit 4f9cb6d, from a random start state and with the unit checkers bound, passed 31 of the 32 tests (seed 1) in 8,850 s of wall clock and 725 processor-minutes on a shared machine. `inline-trunc_resize` failed on the 4,096-cycle bound after an early start of frame, because its generator sent 144-line frames faster than the analysis takes them, and it passed once those frames were sent at the clip frame rate, with the start of frame after the first 256x144 frame held 170,851 cycles, which the change of the panel output's row grants removed: it passes again with 5 cycles there (Measured results). The checkers bound at the top level since that tree, the tests' pacing change and the shared testbench includes have not been run in the other long tests. See doc/verification.rst, Last run of the long tests. |
| Saliency peaks | Restriction | The saliency map scale is the same at both analysis sizes, so that the mean sample and the solver's weights stay alike, and the largest samples at 512x288 clip at 65535, within the limit of 1 % (clipped shares under Measured results). In the 1080p frame of `make unit-analysis_stage-full`, 7 and 4 of the 20,736 saliency samples of the two views clip, in the RTL and the model alike. |
| Backward substitution | Below target | 14 cycles a column against the target of about 12, inside the limit of 16 (`make unit-back_sub`). |
| Feeder bin reads | Weakness | The feeder reads each view's bins three times per solve (match count, x problem, y problem). |
| Memory macros | To confirm | The RAM wrappers assume that a register file returns the old word on a read and a write of one address and that enables and mask bits are active high, which the platform does not document. The models of fakeregfile_64x64 and fakeregfile_32x46 in `dv/macros` have the pins of the platform's Liberty files and this behaviour. |
| Illegal AXI requests | Weakness | The arbiters' local SLVERR answers are checked in simulation by the unit tests (`make unit-axi_rd_arb`, `unit-axi_wr_arb`) and by one top-level test of each build (`make top-illegal_axi`, `make inline-illegal_axi`), which force an unaligned or page-crossing address onto one request of a read client and of a write client. Both pass. A request over 16 beats is tested in the unit tests only, because a forced length would hand a read client more beats than it asked for or wait for write beats that the client does not hold. `make formal` proves the read arbiter's local answer and report in full. `make formal` proves the write arbiter's order, answers and grant and answer bounds in full with illegal requests at two clients, with lengths of 1 to 4 and 17 to 20 beats. An illegal write also keeps its place in the order queue until its data has drained, one beat a cycle, so at full size an illegal burst of more than about 60 beats at the head of a full order queue keeps every other client waiting past the 64-cycle grant bound, and `a_grant_bound` would fail in such a run. This follows from the design and has not been run. An illegal write keeps its place in the data order, so a client that cannot present all `len` + 1 data beats of it stops the write data of every client until a core reset, and an illegal read answered with more beats than the client's buffer holds overruns that buffer. |
| EWA frame start | Restriction | An EWA unit's frame start must come while it is idle, because its lattice tables are rebuilt at once. |
| Literal port widths | Open | Ports, records and registers carry named widths across the render, assembly, feature, solver and control units. Some ports still have literal widths: the 22-bit signed samples and lengths of `amv_fft`, `amv_fft_stage` and `amv_phase_norm` (the formatter fails on signed non-ANSI declarations), the ring ports of `amv_qft_stripe`, `amv_scaler_hpass` and `amv_scaler_vpass`, the reciprocals of `amv_asm_feed_words`, the stall count and read kind of the LDLT engine, the AXI error fields of `amv_regs`, the generated tables and the top-level ports. |
