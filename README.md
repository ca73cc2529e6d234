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

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, and the `.f` file list of each build |
| `rtl/include/` | Localparam include files: sizes, number format, AXI, registers, unit records |
| `dv/` | Testbenches, bus-functional models, bound checkers, formal harnesses, mutants and the Python reference model (`dv/model`) |
| `doc/` | Specification and user guide (reStructuredText) |
| `sw/` | Register header and the microcode assembler, program and image |
| `syn/` | Timing constraints |
| `pnr/` | Layout settings, hold repair hook and the report of a routed unit |
| `scripts/` | Generators of the constant tables in the RTL |
| `tools/` | Everything that names the team's EDA tools; see [tools/README.rst](tools/README.rst) |

## Build and test

The test command is `make ci`, which CI runs through `.ci/run`:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint.vlt` and in the source, each with its reason |
| `make elab` | Synthesis reads each build and refuses latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make test` | Reference model tests, unit tests and top-level tests on fixed seeds, with assertions on |

`make unit-NAME`, `make top-NAME` and `make inline-NAME` run one test, and
`make formal` and `make coverage` run the proofs and the coverage measurement
described in [doc/verification.rst](doc/verification.rst). The
Python packages are NumPy, SciPy and pytest, and the clip generator needs
Debian's `ffmpeg`. `.ci/run` installs them. Outside CI, `make synth`
synthesizes and times each build at the slow corner, `make pnr` places and
routes the design unit by unit (see [doc/synthesis.rst](doc/synthesis.rst),
Layout), and the full-size measurements below have targets of their own.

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
| Saliency of one 512x288 frame | 4.2 M cycles | 3,549,776 cycles | `make unit-saliency` |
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
| Weight sums of the early-ended 1080p frame | balanced | 9,308,402,158 emitted = 8,073,217,793 retired + 1,235,184,365 discarded | `make inline-target` |
| Output frames of the memory-to-memory build against the model, 320x180 clip, 32x18 grid, nine views | bit-exact | 0 wrong pixels, 99.96 % of subpixels within 2 codes of float64 | `make top-e2e_frames`, `make top-e2e_baseline2` |
| Core clock worst slack at the slow corner, memory-to-memory build (4.66 M cells, 734,723 registers, 2.52 M um2) | 0 ps | -30 ps, before the registered program RAM address, record RAM address and L1 match flags, and not measured since | `make synth` |
| Core clock worst slack at the slow corner, inline build (4.65 M cells, 730,639 registers, 2.55 M um2) | 0 ps | -30 ps, before the same changes, and not measured since | `make synth` |
| Panel clock worst slack at the slow corner, inline build | 0 ps | +536 ps or more, before repair and before the same changes | `make synth` |
| Router violations after layout, `amv_ldlt_record`, `amv_regs`, `amv_asm_core`, `amv_ewa_unit` | 0 | 0, 0, 546, 0 | `make pnr` |
| Worst setup and hold slack of the same routed units, slow and fast corners | 0 ps or more | setup +2.6 ps (`amv_regs`, slow), hold +0.1 ps (`amv_ewa_unit`, fast) | `make pnr` |

## Known issues

Tests that fail on the design as it stands are listed in
`dv/known_failures.txt`, run by `make test` and reported without failing it.
The list below also holds the missed targets, the features not built yet and
the weaknesses found so far.

| Issue | Kind | Reason or figure |
| --- | --- | --- |
| Inline target after an early end | Partly rerun | The frame after an early end used to start its output after 9 input lines at delays of 16 and 10, with `CNT_OUT_WAIT` rising by 76,789 and 122,165 in `make inline-target`. The cause was a row grant that the panel output gave while the stream input padded the ended frame. The render stage passed it to the next frame's window, which runs a few cycles before that frame's start of frame reaches the stage, so row 0 left as soon as the render had passed it with the margin, and every later row was granted one row ahead of the pacing. The stage now drops the grants from an early end up to the next input start of frame. `make inline-early_end` reproduces the case at 320x180 and passes (3 input lines received at a delay of 10 before the change). `make inline-target` passes again in its default order, with the frame after the early end at a delay of 16 (16 lines received, zero late, early and wait counts). The other order (`TARGET_PLUSARGS=+target_largest_first`, delay 10 after the early end) has not been rerun since the change. The input has no rows of wide splats (all but a few splats of the counted lines take one EWA pass), so the run does not exercise review finding R11. |
| Core clock, memory-to-memory build | Missed timing | `make synth` gave -30 ps by the layout estimate, best figure after two attempts since the full-rate render (-111 ps, then -30 ps), on the assembly cores' program RAM, with the L1 cache compare and the LDLT record RAM read address at -23 ps. These three paths now start at registers (doc/synthesis.rst, Registers at the macro pins), and the build has not been synthesized in full since. In `make synth-module TOP=amv_asm_core` the program RAM border went from -30.0 ps to -13.9 ps, and the RAM enables of the core's data and configuration queues, which follow the issue decision, stay at -9.5 ps to -6.4 ps. |
| Core clock, inline build | Missed timing | `make synth` gave -30 ps, on the same program RAM path, before the same changes. A run after them was stopped at 12.1 GB of memory, where earlier runs took 4.2 GB, so the build has not been synthesized in full since. |
| Multiplier margins | Open | Module runs (`make synth-module`) leave the lane multiplier, the FFT twiddle multiply and the saliency multipliers within about 20 ps of the clock, because synthesis spends spare time on area. A margin of 50 ps was reached only with a clock uncertainty raised by 50 ps in a scratch copy of the constraints, which only the lead of the project may change. |
| Inline blanking | Restriction | The last rows of an output frame are granted at the period of the last input line, so the input needs at least `OUT_DELAY[5:0]` blank lines between frames. |
| Inline frame without render | Restriction | The render stage's line buffer keeps every frame it is given until a render reads it, and ignores an early end while no render runs. The core never gives it such a frame or early end: the stream input drops at the port every frame that starts no render (for example one refused for its configuration), and the scheduler starts the render in the cycle in which it lets the start of frame in. `make inline-target` renders a 1080p frame at the programmed delay right after a frame dropped for its configuration. A render stage used outside the core must keep to the same order. |
| Inline hold after a late solve | Weakness | When a solve is still running at an input start of frame, the input holds the new frame with `vin_tready` low until the aborted solve's AXI transactions have drained. In `make inline-deadline_sof`, with a memory that answers reads after 2,000 to 4,000 cycles, that took 45,906 cycles (8.8 line periods). The specification gives no bound for it, so a source with little buffering loses pixels of that frame. |
| Inline padding | Weakness | After an early start of frame the stream input pads the rest of the frame for the analysis with `vin_tready` low, no faster than one pixel a cycle and as fast as the analysis takes it, so a 1080p frame that ends in its first lines holds the input for most of a frame period, and a source that cannot wait loses pixels of the next frame. Padding without holding the input needs the analysis units to end a frame without its missing lines, which is not built. |
| Inline analysis rate | Partly measured | With input offered at one pixel a cycle, the first frame of `make inline-target` (1080p side by side, 512x288 analysis, one view rendered) was taken at 7,684 cycles a line on average over lines 0 to 1035, below the 8,889 cycles of a 1080p60 line, and the next start of frame was let in about 0.23 M cycles after the last line. The test does not check this figure, and no full-size run has streamed frames at the 1080p60 line rate through the analysis. |
| Source-line buffer area | Not measured | The inline source-line buffer holds 16,384 pixels in register-file macros and has not been synthesized. A single-port SRAM of two pixels a word would be smaller. |
| Checks in CI | Not yet added | `make ci` runs lint, elab, mutants and test. The requirements add coverage and formal once every unit runs at the top level, which is now so, but neither is in `make ci` yet: `make formal` leaves seven proofs undecided and `make coverage` leaves one cover point unhit and one unit test failing in Verilator (both rows below). The last measured `make ci`, with 88 tests, took 3,311 s against the half hour aimed at, and the suite has grown to 95 tests since. |
| Place and route | Failing and partly run | `make pnr` lays out the design unit by unit (see doc/synthesis.rst, Layout). `amv_ldlt_record`, `amv_regs` and `amv_ewa_unit` (369,994 routed cells) pass: every net routed, no router violation, minimum and maximum delays on every port, no negative setup or hold slack at the slow and fast corners, and the routed netlist proved equal to the RTL. `amv_asm_core` fails with 546 router violations at the pin edge of its fakeregfile_128x64 macros, whose platform abstract has its metal 4 power stripes 48 nm from the pins. Its slacks are positive and its routed netlist is proved equal. `amv_l1_cache` (304,231 cells) was stopped during placement, and `amv_ldlt_engine` and the other units have not been laid out. The gate-level test of the synthesized netlist and the reset test from unknown state are not set up. |
| Formal proofs | Failing and undecided | `make formal` runs every proof with a limit of 600 s each and fails on any failure, undecided proof or time-out. The read arbiter, illegal requests and their local SLVERR answers included, passes in full (PDR and k-induction), and so do the write arbiter's grant and report proof and the window's bank queue. The L1 cache passes at 12 and 10 cycles, the port guard at 16 and the window bank at 16. Undecided: the write arbiter's order, answer and progress proofs, the window's ownership proof (its conversion for the prover does not finish in 10 minutes) and its records and sums proofs, and the clock-crossing FIFO's full proof. Several properties have no concurrent assertion in the checkers yet, as listed in the verification plan. On two cores of a loaded machine the proofs that pass take about 11 minutes and the whole run about 46, against the 10 minutes planned for CI. |
| Coverage | Below target | `make coverage` counts every line and branch of both shipped builds, with files that no run reaches as uncovered, and six cover points. A run on a loaded machine had reached 91.6 % of lines and 95.0 % of branches and hit five of the six cover points after 64 minutes, with the top-level tests and the window and render stage runs not yet done. Its processor time puts a full run at about 30 minutes on three cores, against the 15 aimed at. `unit-axi_wr_arb` fails in Verilator on seeds 1 and 2 (a write beat taken before its address, cause not found) and passes in the simulator. The cover point of a truncated frame followed by a resolution change is hit by no test in the coverage run. The inline top-level file list binds no line buffer, window or render stage checker, so their assertions run in unit tests only. With every unit checker bound, `make inline-frames` passed its first frame with no assertion before the simulator restarted the run after an internal fault, and the binds were left out until the inline suite has run with them. See [doc/verification.rst](doc/verification.rst). |
| Saliency peaks | Restriction | The saliency map scale is the same at both analysis sizes, so that the mean sample and the solver's weights stay alike, and the largest samples at 512x288 clip at 65535. That is 0.26 % of the samples of the `mandelbrot` clip and 0.083 % over the four clip sources (`make model-test`, limit 1 %). In the 1080p frame of `make unit-analysis_stage-full`, 7 and 4 of the 20,736 saliency samples of the two views clip, in the RTL and the model alike. |
| Backward substitution | Below plan | 14 cycles a column against the planned 12, inside the limit of 16 (`make unit-back_sub`). |
| Feeder bin reads | Weakness | The feeder reads each view's bins three times per solve (match count, x problem, y problem). |
| Memory macros | To confirm | The RAM wrappers assume that a register file returns the old word on a read and a write of one address and that enables and mask bits are active high, which the platform does not document. |
| Illegal AXI requests | Weakness | The arbiters' local SLVERR answers are checked in simulation by the unit tests (`make unit-axi_rd_arb`, `unit-axi_wr_arb`) and by one top-level test of each build (`make top-illegal_axi`, `make inline-illegal_axi`), which force an unaligned or page-crossing address onto one request of a read client and of a write client. Both pass. A request over 16 beats is tested in the unit tests only, because a forced length would hand a read client more beats than it asked for or wait for write beats that the client does not hold. `make formal` proves the read arbiter's local answer and report in full. The write arbiter's order, answer and progress proofs with illegal requests are undecided (Formal proofs below). An illegal write keeps its place in the data order, so a client that cannot present all `len` + 1 data beats of it stops the write data of every client until a core reset, and an illegal read answered with more beats than the client's buffer holds overruns that buffer. |
| EWA frame start | Restriction | An EWA unit's frame start must come while it is idle, because its lattice tables are rebuilt at once. |
| Literal port widths | Open | Ports, records and registers carry named widths across the render, assembly, feature, solver and control units. Some ports still have literal widths: the 22-bit signed samples and lengths of `amv_fft`, `amv_fft_stage` and `amv_phase_norm` (the formatter fails on signed non-ANSI declarations), the ring ports of `amv_qft_stripe`, `amv_scaler_hpass` and `amv_scaler_vpass`, the reciprocals of `amv_asm_feed_words`, the stall count and read kind of the LDLT engine, the AXI error fields of `amv_regs`, the generated tables and the top-level ports. |
