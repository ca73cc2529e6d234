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
  sampling into the map store, and the scene-cut detector.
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
  across a core reset.
- The inline build: stream input with line and frame checks and a registered
  `vin_tready`, the same analysis units fed from the stream, a slot per input
  start of frame, the render from a source-line buffer with the newest
  complete warp, retire paced by the panel output and held behind every render
  unit's progress (counted in `CNT_OUT_WAIT`), the early end of a frame with a
  window clear behind every unit's frame-end token, and the panel-clock output
  path with its reset rules. Its top-level video tests do not pass yet (see
  Known issues).

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, and the `.f` file list of each build |
| `rtl/include/` | Localparam include files: sizes, number format, AXI, registers, unit records |
| `dv/` | Testbenches, bus-functional models, bound checkers, formal harnesses, mutants and the Python reference model (`dv/model`) |
| `doc/` | Specification and user guide (reStructuredText) |
| `sw/` | Register header and the microcode assembler, program and image |
| `syn/` | Timing constraints |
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
synthesizes and times each build at the slow corner, and the full-size
measurements below have targets of their own.

## Measured results

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Four solves at 192x108, every cell at the four-point cap, from the solve start to the last warp write response | 7.0 M cycles | 5,345,959 cycles | `make unit-solve_stage-full` |
| Warp vertices within 0.5 pixel of a float64 solution, 192x108 | 99.9 % | 100 % (82,944 of 82,944) | `make unit-solve_stage-full` |
| Warp vertices within 0.5 pixel, 32x18 grids (bit-exact warps against the model) | 99.9 % | 100 % | `make unit-solve_stage`, `make top-e2e_warp` |
| Assembly cycles per vertex at the four-point cap | 111 | 96 | `make unit-asm_feed_cap` |
| LDLT cycles per column at band 109, n = 20,736 | 111 | 110.8 | `make unit-ldlt_engine-full` |
| Backward substitution cycles per column | about 12, at most 16 | 14 | `make unit-back_sub` |
| Analysis of one 1080p side-by-side frame at 512x288 | 10.0 M cycles | 4,573,165 cycles | `make unit-analysis_stage-full` |
| Saliency of one 512x288 frame | 4.2 M cycles | 3,549,776 cycles | `make unit-saliency` |
| Rendered 10-bit subpixels within 2 codes of a float64 EWA model, 640x360 panel, nine views | 99 % | 99.956 % to 100 % | `make unit-render_stage` |
| Render cycles per 1080p input line of the unit with three views, 3840-wide panel, nine views | 8,889 cycles | 6,720 cycles (0.857 splats a cycle, 4.48 records a splat) | `make unit-render_stage-full` |
| Window bank load at full size, records and retires per bank and cycle | below about 60 % | 43.5 % | `make unit-render_stage-full` |
| Memory-to-memory frame time at full size, estimated from the measured band | 10.0 M cycles | 7.40 M cycles | `make unit-render_stage-full` |
| Inline render stage at 320x180, delays of 10 and 16 lines, panel-rate sink: late, early and output-wait counts | 0 | 0, 0 and 0 | `make unit-render_stage_inline` |
| The same for the warp interpolation and render units alone | 8,889 cycles | 5,763 cycles (0.999 splats a cycle) | `make unit-render_stage-full FULL_PLUSARGS=+frontend` |
| Output frames of the memory-to-memory build against the model, 320x180 clip, 32x18 grid, nine views | bit-exact | 0 wrong pixels, 99.96 % of subpixels within 2 codes of float64 | `make top-e2e_frames`, `make top-e2e_baseline2` |
| Core clock worst slack at the slow corner, memory-to-memory build | 0 ps | -111 ps | `make synth` |
| Core clock worst slack at the slow corner, inline build | 0 ps | -79 ps | `make synth` |
| Panel clock worst slack at the slow corner, inline build | 0 ps | 392 ps or more | `make synth` |

## Known issues

Tests that fail on the design as it stands are listed in
`dv/known_failures.txt`, run by `make test` and reported without failing it.
The list below also holds the missed targets, the features not built yet and
the weaknesses found so far.

| Issue | Kind | Reason or figure |
| --- | --- | --- |
| Inline early end with full caches | Failing | `make unit-render_stage_inline` ends case 1 early at a point where, with the rebuilt L1 cache's eviction ahead of need, every cache is already empty, so the test's condition for review case R12 (entries in every cache at the early end) is not met and the test fails. Every output frame of its four cases matches the bit-accurate model with zero late, early and output-wait counts. The early end must be moved to a point where the caches hold entries. |
| Inline target | Not measured | `make inline-target` (1080p geometry, delays of 10 and 16 lines, panel-rate sink) simulates two full frames before its first measured line and has not been run to its end. The output delay and zero late splats are met at 320x180 only (`make inline-delay_min`, `inline-delay_max`). |
| Core clock, memory-to-memory build | Missed timing | The third full `make synth`, after the full-rate render, gives -111 ps, on the L1 cache's path from its stale-group flag through the 24-lane compare to the miss count. That path now compares from its own registers (`make synth-module TOP=amv_l1_cache`: +16 ps, about 467 ps spare for a build for speed), and the full build has not been synthesized since. The earlier -226 ps in `amv_qft_stripe` is fixed. |
| Core clock, inline build | Missed timing | The first full `make synth` of the integrated inline build (4.56 M cells, 726 k registers, 2.54 M um2) gives -79 ps on the same L1 cache compare path as the memory-to-memory build, and was run before that path was registered. The panel clock has 392 ps or more before repair. |
| Multiplier margins | Open | Module runs (`make synth-module`) leave the lane multiplier, the FFT twiddle multiply and the saliency multipliers within about 20 ps of the clock, because synthesis spends spare time on area. A margin of 50 ps was reached only with a clock uncertainty raised by 50 ps in a scratch copy of the constraints, which only the lead of the project may change. |
| Inline blanking | Restriction | The last rows of an output frame are granted at the period of the last input line, so the input needs at least `OUT_DELAY[5:0]` blank lines between frames. |
| Inline frame without render | Weakness | A frame that starts no render (for example one dropped for a configuration error) fills the source-line buffer and stalls the input until a reset. An early end that arrives before the render of its frame has started is not handled, and the render then waits. |
| Interrupt status after reset, inline build | Failing | After a power-on or core reset `IRQ_STATUS` reads 0x00000X00: the `SCENE_CUT` bit is unknown where the register map gives 0 (`make inline-reg_reset`, `inline-core_reset`, `inline-panel_reset`, `inline-por`). Every other check of these tests passes. The video tests read only the bits they check, so they do not see it. |
| Inline deadline at a start of frame | Not covered | `make inline-deadline` aborts a solve through `WDOG_BUDGET`. A solve still running when the next input start of frame arrives is not reached at the test clip's frame rate, so that abort runs in no top-level test. |
| Inline padding | Weakness | After an early start of frame the stream input pads the rest of the frame at one pixel a cycle with `vin_tready` low, up to one frame's worth of cycles, so a source that cannot wait loses pixels of the next frame. |
| Inline analysis rate | Not measured | The analysis of a 1080p side-by-side stream is argued to keep pace from the saliency unit's measured rate (`doc/analysis.rst`), but no full-size inline run has checked it. |
| Source-line buffer area | Not measured | The inline source-line buffer holds 16,384 pixels in register-file macros and has not been synthesized. A single-port SRAM of two pixels a word would be smaller. |
| Place and route | Not run | `make pnr`, equivalence of routed netlists and the gate-level test from unknown state are not set up. |
| Formal proofs | Failing and undecided | `make formal`: the window's two proofs (bounded at 170 cycles) and the write arbiter's progress proof do not finish within their limit. The L1 cache proofs are bounded at 12 and 10 cycles and the port guard's at 16, and the window bank's at 16. The window's bank queue is proved in full. The L1 proofs were not rerun after the compare registers were added. |
| Coverage | Below target | `make coverage` reaches 98.6 % of lines and 97.4 % of branches over the RTL its runs compile, but several RTL files are compiled by no testbench that runs in Verilator, and `unit-asm_core` hangs and `unit-fp_fixed` mismatches under Verilator while both pass in the simulator. It has not been rerun on the new render path and inline build. |
| Array reads past the end | Weakness | Synthesis warns that reads of the shadow set (`amv_regs`), the warp-slot tables (`amv_frame_sched`), and arrays in `amv_ewa_lane`, `amv_ewa_setup` and `amv_warp_interp` can pass the end of their arrays. The indices stay in range by design, but simulation would give unknown values if one did not. |
| Saliency scale | Open | At 512x288 the saliency samples of the test clip saturate at 65535 in both views, in the model and the RTL alike. The fixed map scale of the saliency specification may need a larger shift at that size. |
| Backward substitution | Below plan | 14 cycles a column against the planned 12, inside the limit of 16 (`make unit-back_sub`). |
| Feeder bin reads | Weakness | The feeder reads each view's bins three times per solve (match count, x problem, y problem). |
| Memory macros | To confirm | The RAM wrappers assume that a register file returns the old word on a read and a write of one address and that enables and mask bits are active high, which the platform does not document. |
| Illegal AXI requests | Weakness | The arbiters flag a client's illegal request (unaligned, over 16 beats or across 4 KB) and stall that client, but the flag reaches no register or interrupt, so software sees only a stage that never finishes. |
| EWA frame start | Restriction | An EWA unit's frame start must come while it is idle, because its lattice tables are rebuilt at once. |
