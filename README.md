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
 input ─► features ─► matcher ─► asm_feeder ─► asm_core x2 ─► ldlt_engine x2 ─►   warp_fetch ─► warp_interp
 unpack   corner/NMS   binner x2  ▲ bins, warp   microcode      solver_mem ◄─►      ─► ewa_unit x4 ─► l1_cache x4
 scaler   WH descr.      │        │ map store                   back_sub x2          ─► window ─► normalize
   │      saliency/FFT ──┼────────┘                                                    ─► frame writer / panel FIFO
   │      Sobel, cut     ▼                                         ▼
   └──────────────► amv_axi_rd_arb / amv_axi_wr_arb ─► amv_axi_guard ─► AXI4 256-bit master (DRAM)
```

Two builds share the core: `amv_m2m_top` reads stereo frames from DRAM and
writes the interleaved frame back, and `amv_inline_top` takes AXI4-Stream video
and drives the panel stream on its own clock. The ports, registers and DRAM
layout are specified in [doc/interface.rst](doc/interface.rst).

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, and the `.f` file list of each build |
| `rtl/include/` | Localparam include files: sizes, number format, AXI, registers, unit records |
| `dv/` | Testbench, bus-functional models, bound checkers, unit tests and the Python reference model |
| `doc/` | Specification (reStructuredText) |
| `sw/` | Register header and microcode assembler |
| `syn/` | Constraints and layout settings |
| `tools/` | Everything that names the team's EDA tools; see [tools/README.rst](tools/README.rst) |

## Build and test

The test command is `make ci`, which runs three targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint.vlt` with their reasons |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Reference model tests, unit tests and top-level tests on fixed seeds, with assertions on |

`make unit-NAME` runs one unit test and `make top-NAME` one top-level test.
The Python packages are NumPy, SciPy and pytest, and the clip generator needs
Debian's `ffmpeg`. `.ci/run` installs them.

## Known issues

Tests that fail on the design as it stands are listed in
`dv/known_failures.txt`, run by `make test` and reported without failing it.
