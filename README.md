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
- The supported range in the configuration check: in the inline build a
  `SIGMA2_DISP` above the one-pass anti-aliasing limit of the lattice and a
  delay and margin that would make a granted row wait (the token and throttle
  rules), and in both builds a margin above 23 rows and a panel step whose
  unwarped splat the bounding box cannot hold, are refused as configuration
  errors (doc/interface.rst, Supported range of the inline build and Panel
  step limits).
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
synthesizes and times each build at the slow corner. `make pnr` places and
routes every module of both builds unit by unit, several units at a time
(`PNR_JOBS`), and `make pnr-unit-NAME` lays out one unit. The units of
`pnr/glue.txt` are laid out as their own logic, with their large submodules
kept as black boxes and laid out as units of their own, and seven units are
laid out at the reduced sizes of `pnr/parameters.txt` (see
[doc/synthesis.rst](doc/synthesis.rst), Layout). `make gate-NAME` and
`make gate-reset` simulate the synthesized netlist of the memory-to-memory
build (doc/verification.rst, Gate-level simulation), and the full-size
measurements below have targets of their own.

## Measured results

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Four solves at 192x108, every cell at the four-point cap, from the solve start to the last warp write response | 7.0 M cycles | 5,345,592 cycles | `make unit-solve_stage-full` |
| Warp vertices within 0.5 pixel of a float64 solution of the same assembled system (SciPy `solveh_banded` of the model's bit-accurate assembly, every record of the design's assembly cores checked against it), 192x108 | 99.9 % | 100 % (82,944 of 82,944) | `make unit-solve_stage-full` on commit 2df22a5 |
| Warp vertices within 0.5 pixel, 32x18 grids (bit-exact warps against the model) | 99.9 % | 100 % | `make unit-solve_stage`, `make top-e2e_warp` |
| Assembly cycles per vertex at the four-point cap | 111 | 96 | `make unit-asm_feed_cap` |
| LDLT cycles per column at band 109, n = 20,736 | 111 | 110.8 | `make unit-ldlt_engine-full` |
| Backward substitution cycles per column | about 12, at most 16 | 14 | `make unit-back_sub` |
| Analysis of one 1080p side-by-side frame at 512x288 | 10.0 M cycles | 4,573,177 cycles | `make unit-analysis_stage-full` |
| Saliency of one 512x288 frame | 4.2 M cycles | 3,550,484 cycles | `make unit-saliency` |
| Saliency samples clipped at 65535, two frames of each test clip source, both views | at most 1 % | 0 % of 10,032 at 256x144, 0.083 % of 331,776 at 512x288 (0.26 % for `mandelbrot`) | `make model-test` |
| Rendered 10-bit subpixels within 2 codes of a float64 EWA model, 640x360 panel, nine views | 99 % | 99.956 % to 100 % | `make unit-render_stage` |
| Render cycles per 1080p input line of the unit with three views, 3840-wide panel, nine views | 8,889 cycles | 6,720 cycles (0.857 splats a cycle, 4.48 records a splat), the same again with the window banks on staged RAMs and a 7-cycle read-modify-write loop | `make unit-render_stage-full` |
| Window bank load at full size, records and retires per bank and cycle | below about 60 % | 43.5 %, the same again with the staged window banks | `make unit-render_stage-full` |
| Memory-to-memory frame time at full size, estimated from the measured band | 10.0 M cycles | 7.40 M cycles | `make unit-render_stage-full` |
| Inline render stage at 320x180, delays of 10 and 16 lines, panel-rate sink: late, early and output-wait counts | 0 | 0, 0 and 0 | `make unit-render_stage_inline` |
| The same for the warp interpolation and render units alone | 8,889 cycles | 5,763 cycles (0.999 splats a cycle) | `make unit-render_stage-full FULL_PLUSARGS=+frontend` |
| Inline build at 1080p geometry and the 1080p60 line period (3840x2160 panel, nine views, solved 192x108 warp, keystone of 11 pixels, panel-rate sink), band of 96 input lines at the anti-aliasing limit (`SIGMA2_DISP` 417) and baseline scale 1, delays of 10 and then 16 lines: output delay, late, early and output-wait counts and weight sums of each frame | 10 and 16 lines, 0, balanced | 10 and 16 lines, 0, 0 and 0 in both frames, sums balanced with no late or early weight. By the model no splat of the band takes more than one EWA pass (0 of 1,657,736). About 2,800 s wall with the generator, beside other runs | `make inline-target` on commit 4cc9cc1 (and on 5e0b0bf and fca87fe with the same figures) |
| The same with the delay of 16 lines first | 16 and 10 lines, 0, balanced | 16 and 10 lines, 0, 0 and 0 in both frames, sums balanced with no late or early weight. 2,485 s of processor time, 2,756 s wall | `make inline-target TARGET_PLUSARGS=+target_largest_first` on commit 5e0b0bf (and on fca87fe with the same figures) |
| Inline build streaming at full size and the 1080p60 line timing (960x1080 half-resolution side-by-side views, 3840x2160 panel, nine views, keystone of 11 pixels, `SIGMA2_DISP` 417, panel-rate sink): two whole frames with no warp at delays of 10 and 16 lines, then 64 lines of two frames with the solved warp, where every splat of unit 0 takes two EWA passes | programmed delay, 0, balanced, output frame bit-exact | 10, 16, 10 and 16 lines, 0 late, early and output-wait counts in every frame, frame 2's sums balanced, `vin_tready` low 9 cycles at each start of frame and 19 at the early one. Output frame 1 bit-exact against the model with 100 % of subpixels within 2 codes of float64. 5,661 s of processor time, 5,783 s wall, with the comparison | `make inline-stream-full` on commit 5a156ce (and on be9686b with the same figures) |
| The frame after an early start of frame at a line end, 320x180, delay of 10 lines: output delay, then late, early and output-wait counts | 10 lines, 0 | 10 lines received, 0, 0 and 0 (3 lines received before the row grants after an early end were dropped) | `make inline-early_end` |
| Longest `vin_tready` low after an early start of frame in mid-line, 320x180 | 4,096 cycles | 17 cycles | `make inline-recovery_midline` |
| The same over two early starts of frame a few pixels apart | 4,096 cycles | 32 cycles | `make inline-recovery_double` |
| `vin_tready` low at a start of frame with a solve still running, 320x180 | 16 cycles | 9 cycles, counted up to the end of line 0 | `make inline-recovery_late_solve` |
| `vin_tready` low at the start of frame after a 256x144 frame on the 360-row panel that follows a frame without a solve | 16 cycles | 5 cycles up to the take of its eighth pixel, 8 up to the end of its line 0 (170,848 and 170,851 before the rows below the image were allowed at once) | `make inline-cut_resize` |
| `vin_tready` low at the four starts of frame of `inline-trunc_resize`: two 320x180 frames, an early start of frame with a change to 256x144, and a normal 256x144 frame after it | 16 cycles, and 4,096 in all after the early one | 5, 5, 15 (18 in all) and 5 cycles up to the eighth pixel, where the last was 170,851 up to the end of line 0 before | `make inline-trunc_resize` |
| Output frames of the memory-to-memory build against the model, 320x180 clip, 32x18 grid, nine views | bit-exact | 0 wrong pixels, 99.96 % of subpixels within 2 codes of float64 | `make top-e2e_frames`, `make top-e2e_baseline2` |
| Core clock worst slack at the slow corner, memory-to-memory build (5.14 M cells, 868,513 registers, 12,863 macros, 3.68 M um2) | 0 ps | -10 ps by the layout estimate, on the enable pin of a register-file macro inside a RAM wrapper timed against the share of the period guessed at the wrapper border (doc/synthesis.rst, Results) | `make synth` on commit 5cd9621 |
| Core clock worst slack at the slow corner, inline build (5.13 M cells, 865,054 registers, 12,852 macros, 3.70 M um2) | 0 ps | -10 ps, on the same kind of path | `make synth` on commit 5cd9621 |
| Panel clock worst slack at the slow corner, inline build | 0 ps | +302.6 ps before repair | `make synth` on commit 5cd9621 |
| Paths between `clk` and `panel_clk` against their maximum delay of 1,667 ps, inline build | 0 ps or more | +1,007.3 ps (77 paths) from `clk` to `panel_clk` and +1,444.9 ps (15 paths) back in synthesis, +895.7 ps and +908.8 ps in the layout of `amv_panel_out` (commit c05b827), +621.7 ps and +1,404.7 ps in that of the own logic of `amv_inline_top` (commit 5cd9621) | `make synth` on commit 5cd9621, `make pnr` |
| Units of `make pnr` that pass every layout check: every net routed, no router violation, minimum and maximum delays on every port, no negative slack at the slow and fast corners, routed netlist proved equal to the RTL (with the same black boxes for a unit laid out as its own logic) | every unit | 70 of 72 units: 51 laid out whole and 21 as their own logic, seven at reduced sizes and five in the inline build's form. `amv_saliency` misses setup by 9.9 ps and `amv_qft_stripe` by 670.8 ps with 302 router violations (Known issues). Each row of doc/synthesis.rst (Layout, Results) names its commit | `make pnr`, `make pnr-unit-NAME` |
| Worst setup and hold slack of the units that pass, slow and fast corners | 0 ps or more | setup +4.0 ps (`amv_frame_sched@inline`, slow, commit 5cd9621), hold +3.0 ps (`amv_window_bank`, fast, commit c05b827) | `make pnr` |
| Long tests of `dv/tests_long.txt`, random start state, every checker bound | every test passes | 34 of 34 passed, 3,936 s wall and 282 processor-minutes at four tests at a time beside synthesis. After the FIFO's read pointer change, `inline-por`, `inline-sink_random`, `inline-core_reset_video` and `unit-render_stage_inline` passed again on commit 166d704 | `make test-long TEST_JOBS=4` on commit 4cc9cc1 |
| `make ci` through `.ci/run` on a clean clone with an empty home directory, 8 cores | 30 minutes, about 180 processor-minutes | 2,110 s and 210 processor-minutes on commit bb4e3bf, beside layout runs that kept the load of the machine at about 20. 1,047 s and 132 processor-minutes on commit 4895c4f without other jobs | `make ci` |
| Line and branch coverage of both shipped builds, cover points of the test plan | 90 %, every point | 99.5 % of lines, 99.3 % of branches, 6 of 6, every RTL file at 91 % or more of its lines and branches (`amv_core.v`, `amv_config_check.v` and `amv_ewa_lattice.v` at 100 %) | `make coverage` in the same run |
| Synthesized netlist of the memory-to-memory build, started from X: control outputs known before the first clock edge in reset, in reset and for 400 cycles after it | every one | every one | `make gate-reset` on the netlist of commit 332badb (and of 4cc9cc1 and bc1bc26) |
| The same test on a copy of the netlist whose `axi_arvalid` flop has no reset | fails on `axi_arvalid` | fails on `axi_arvalid` | `make gate-reset-probe` on the netlist of commit 332badb (and of 4cc9cc1) |
| Synthesized netlist through `e2e_short_band` (one frame through analysis, solve and render against the model) | passes | not run to its end: stopped at cycle 41,000 of 1,193,840 with no error, at 7 to 12 cycles a second, so about 28 to 47 hours for the whole test (see Known issues) | `make gate-e2e_short_band` |
| Inline source-line buffer of 16,384 pixels, synthesized alone | below the 35,678 um2 of one pixel a word in register files | 27,141 um2 with 8 single-port macros, two pixels a word | `make pnr UNITS=amv_line_buffer` |

## Known issues

Tests that fail on the design as it stands are listed in
`dv/known_failures.txt`, run by `make test` and reported without failing it.
The table below also holds the missed targets, the checks not run on the
current tree and the weaknesses found so far. The verification plan
(doc/verification.rst) gives the history and the full figures of each run.

| Issue | Kind | Reason or figure |
| --- | --- | --- |
| Inline analysis rate | Partly measured | `make inline-target` takes one full-resolution 1080p frame and `make inline-stream-full` two whole half-resolution side-by-side frames in a row at the 1080p60 line timing, each with `vin_tready` low 9 cycles in all, at its start of frame. No run has streamed more than two whole frames, or two full-resolution frames in a row. |
| Twice the baseline inline at 1080p | Restriction | At a vertical step of 2 the token and throttle rules accept at most 16, 18, 20 and 22 rows at delays of 10, 11, 12 and 13 to 16 lines. At 1080p and a `SIGMA2_DISP` of 417, views at twice the baseline (-0.5 to 1.5 at baseline scale 2) need a margin of 27 rows for a keystone of 11 pixels by the model, so the inline build renders them only up to a keystone of 8 pixels (21 rows), at a delay of at least 13 lines (doc/interface.rst, Supported range of the inline build). The 320x180 `baseline2` tests are not affected. |
| Delay and margin rules | Restriction | The token rule takes every line offset, so at a vertical step with few trailing zero bits (0x1555, 0x2001) it refuses a few pairs that a short frame would not make wait. The throttle rule keeps one line period more than a render at full rate needs: the model's full-rate timing (`make model-test`, `test_inline.py`) finds 11 refused edge pairs, such as 14 lines and 23 rows at a step of 2, at which the held row ends in the line period in which its first dependent row is granted. |
| Warp stretch | Restriction | The configuration check refuses a panel step above 0x6B1F across or 0x6690 down (code 9), where an unwarped splat's 3 sigma leaves the bounding box. A warp that stretches splats further cannot be refused at configuration time, and such a frame is rendered with its boxes clipped, outside the range in which the output meets the float64 target (doc/interface.rst, Panel step limits). |
| Core clock | Missed timing | `make synth` on commit 5cd9621 gives -10 ps in both builds by the layout estimate, as on commits 332badb, 4cc9cc1, 35267e2 and bc1bc26 (best figure after -111 ps, -30 ps and -39 ps in earlier runs). The latest path runs from a read enable to the enable pin of a fakeregfile_32x46 inside a RAM wrapper, timed against the share of the period that synthesis guesses for the wrapper border. In layout the own logic of `amv_saliency` and of `amv_qft_stripe`, which hold the largest unstaged RAM wrappers, miss setup by far (see Place and route). |
| Multiplier margins | Open | Module runs (`make synth-module`) leave the lane multiplier, the FFT twiddle multiply and the saliency multipliers within about 20 ps of the clock, because synthesis spends spare time on area. In layout the units that hold them meet setup at the slow corner with 20 ps to 143 ps (`make pnr`). |
| LDLT lanes at full size | Missed timing in layout | `amv_ldlt_lanes` at 112 lanes routes with no violation and is proved equal to its RTL, but misses setup by 163.1 ps from the lane bank's read register to the `operand_a` output behind its 667 ps output budget. `make pnr` lays out the 32-lane form, which passes. |
| Place and route | Missed in layout | `make pnr` lays out every module of both builds except `amv_m2m_top`, which holds no register, as 72 units, and fails: 70 pass every check and two miss (doc/synthesis.rst, Layout, Results, where each row names its commit). No single call of `make pnr` has run all 72 units to the end on one tree. The own logic of `amv_saliency` missed setup by 1,102.8 ps at the slow corner on the read of its row ring, a RAM wrapper of 512 fakeregfile_64x64 whose read data passed an OR tree over every macro row. With the ring behind `amv_ram_tree` (commits ada02d3 and bb4e3bf) it misses by 9.9 ps, from a register clocked 580 ps late by the unit's tree to the `apix_ready` port. The own logic of `amv_qft_stripe` missed setup by 793.1 ps. With its stripe, saliency and edge buffers staged (commit b802a44) it misses by 670.8 ps at the slow corner, 8.5 ps of setup and 4.9 ps of hold at the fast corner, with 302 router violations: its clock tree over 952 macros is about 1 ns deep, and the latest path runs from a register clocked 883 ps late to the `ring_rd_addr` port. Both are best figures after two attempts. Seven units are laid out at reduced sizes, so the full-size L1 cache, window and map store (47,927 cells) are not laid out, and a box that its parent instantiates with other parameters than its defaults is laid out only at its defaults. The units are not assembled into one layout, so a path from one unit to another is timed in layout only against the port budgets of each part. |
| Gate-level top-level test | Not run | `make gate-e2e_short_band`, the shortest test that takes a frame through analysis, solve and render, runs the whole netlist at about 16 cycles per processor second, about 21 hours for its 1.19 M cycles, and has not been run to its end. On the netlist of commit 332badb, as on that of 4cc9cc1, `make gate-reset`, `make gate-core_reset` and `make gate-reg_reset` pass and `make gate-reset-probe` fails as it must. The other short gate-level tests (`make gate-reg_rw` and eight more) passed on the netlist of commit bc1bc26 and were not run again (doc/verification.rst, Gate-level results). |
| Formal proofs | Bounded proofs | `make formal` runs 24 proofs with a limit of 600 s each and fails on a failure, an undecided proof or a time-out. Bounded only: the window's ownership and bank order at 20 cycles (no discard or second frame), the L1 cache at 12 and 10 cycles on a four-lane cache, and the port guard at 16. The window's `order` task comes nearest to its limit on a loaded machine. |
| Staged RAM internals | Weakness | The window bank checker does not see the registers inside `amv_ram_tree`. The bank proof and `make unit-ram_tree` check them. |
| Reset width | Restriction | `rst_n` and `panel_rst_n` are sampled on their own clocks when asserted and take effect at the second rising edge after they fall, so each must be held low for at least two cycles of its own running clock (doc/interface.rst, Clocks and resets). Only `por_n` takes effect without a clock. |
| FIFO proof properties in simulation | Weakness | Of the clock-crossing FIFO's proof properties, three conjuncts of each side's `p_own_seen` have no concurrent twin in the bound checker: one reads the proof harness's own reset synchronizer, and two hold only when a reset lasts two edges of its side's clock, which `make unit-async_fifo` does not keep. `p_kept` and the harness's own numbering in `p_ask_closed` relate only harness state (doc/verification.rst). |
| Full-size runs on earlier trees | Not run | `make inline-target` ran on commit 4cc9cc1, before the last change of the clock-crossing FIFO's reset handshake. `make inline-target TARGET_PLUSARGS=+target_largest_first` (commit 5e0b0bf), `make inline-stream-full` (5a156ce), `make unit-render_stage-full` and `make unit-analysis_stage-full` were not run again after the changes to the render stage's frame end, the configuration check, the reset wiring and the frame reader's error flag. |
| Random start state | Weakness | Every test starts the design from a random state drawn from its seed and runs in two states. Only the netlist runs are four-state. In Verilator a flop reset through `amv_reset_sync` keeps its random value up to its first clock edge, so the testbenches of units with a reset synchronizer hold the assertions off until then, and no assertion checks the first edge. |
| Inline blanking | Restriction | The last rows of an output frame are granted at the period of the last input line, and the rows of a panel taller than the image after that as fast as the sink takes them. The input needs at least `OUT_DELAY[5:0]` - 1 blank line periods between frames plus that time, or the next start of frame is held (doc/interface.rst, Input hold at a start of frame). |
| Early end at the render start | Weakness | In the inline build the scheduler cancels a render that waits behind the window clear of an abandoned render only up to the cycle in which it issues it, and its start pulse follows a cycle later. The render stage takes an early end of the input frame only once it is busy, from the cycle after that pulse, so an early end in the cycle of the start pulse is lost. The scheduler then lets the slot end while the render waits for texture rows that never come, which would stall the render and, behind it, the input. Found by reading the scheduler and the render stage, not run. |
| Inline frame without render | Restriction | The render stage keeps a frame until a render reads it or a later start of frame arrives. The core drops at the port every frame that starts no render, so it never gives the stage a frame that has neither. A render stage used outside the core must keep the same order. |
| Inline views at N = 1 | Restriction | At N = 1 and a panel step of 2 an unwarped splat's covariance (0.608) lies above the anti-aliasing limit of 38, so it takes 5 EWA passes, and with 1920-pixel views unit 0 needs 9,600 cycles for each 8,889-cycle input line. The configuration check accepts it. Found by reasoning from the render rules (doc/interface.rst, Supported range of the inline build), not run. |
| One-pass limit with fewer views | Restriction | The inline limit asks for one pass a splat at every N, although at N = 7 or 8 a unit renders at most two views and could keep the 1080p60 line with two passes (7,680 of 8,889 cycles at 1920-pixel views), so values such as 351 are refused there. |
| Wide boxes at N = 1 | Weakness | A box row holds at most 24 candidates (j up to 23), so at N = 1 a box wider than 24 subpixel columns (from a column reach of 12, `SIGMA2_DISP` 418 or a stretched splat) leaves its right-hand columns unevaluated. The model follows the same rule, so no test sees it. Found by reasoning from the lattice rules, not run. |
| Saliency peaks | Restriction | The saliency scale is the same at both analysis sizes, and at 512x288 the largest samples clip at 65535, within the limit of 1 % (Measured results). |
| Backward substitution | Below target | 14 cycles a column against the target of about 12, inside the limit of 16 (`make unit-back_sub`). |
| Feeder bin reads | Weakness | The feeder reads each view's bins three times per solve (match count, x problem, y problem). |
| Memory macros | To confirm | The platform does not document that enables are active high, which the RAM wrappers assume and the models in `dv/macros` follow. It does not document either what a register file returns on a read and a write of one address in the same cycle. By reading of the RTL every user of the wrappers forwards around the collision or cannot meet it, except the scene-cut detector, which reads and writes each thumbnail word in one access and takes the old word (doc/synthesis.rst, Memories). |
| Illegal AXI requests | Weakness | An illegal write keeps its place in the write order until its data has drained, so an illegal burst of more than about 60 beats at the head of a full order queue holds other clients past the 64-cycle grant bound (by reasoning, not run). A client that cannot present every beat of an illegal write stops every client's write data until a core reset, and an illegal read answered with more beats than the client's buffer holds overruns it. A request over 16 beats is tested only in the arbiters' unit tests. |
| EWA frame start | Restriction | An EWA unit's frame start must come while it is idle, because its lattice tables are rebuilt at once. |
| Literal port widths | Open | Some ports still have literal widths: the 22-bit signed samples of `amv_fft`, `amv_fft_stage` and `amv_phase_norm`, the ring ports of `amv_qft_stripe` and the scaler passes, the reciprocals of `amv_asm_feed_words`, two LDLT engine fields, the AXI error fields of `amv_regs`, the generated tables and the top-level ports. |
