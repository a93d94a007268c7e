# Clarkston-SDE

Clarkston-SDE is a stereo depth and view-synthesis engine in synthesizable SystemVerilog. It takes two rectified 10-bit 4:2:2 camera streams, estimates dense disparity in both directions with hierarchical block matching, turns every estimated row into a disparity path, and renders one view per eye, line by line, without a frame buffer. Every eye line leaves a fixed number of cycles after its camera line entered, whatever the scene. A second top, the depth build, sends disparity and the paths instead of eye views.

```
 cam L ─┐             ┌──────────── csd_lbuf ────────────┐
 cam R ─┴─ csd_in ───►│ Y/C ring   decimated ring  window │
                      └──┬──────────────┬──────────┬──────┘
                         │ luma tiles   │ tiles    │ columns
                         │         csd_gmatch ◄── csd_interest
                         │              │ global rows
                         └──────── csd_lmatch ◄── prior ── csd_tstore ◄─► AXI4 (DRAM)
                                        │ sparse rows          ▲
                                   csd_dense ── prior rows ────┘
                                        │ fused rows
                                    csd_path
                                        │ line paths
          Y/C words ──────────────► csd_synth ──► eye 0, eye 1        (csd_top)
                                    csd_depth_out ─► disparity, paths, DRAM map (csd_depth_top)
 APB4 ── csd_csr (parameter sets, counters, interrupt) ── every unit
```

## Features

- Two AXI4-Stream camera inputs with a 64-pixel skid each, line pairing, timestamps and recovery from short, long, missing and extra lines; the cameras are never stalled.
- Interest operator, block peaks and a texture mask with isolated-block cleanup.
- Global matcher: a systolic array of D_MAX/2 + 1 cells on 16x16 decimated blocks, both directions with a consistency check.
- Local matcher: LANES lanes of 32 cells on the 4x4 grid, candidate sets, one or two search windows, both directions with a consistency check.
- Temporal prior in DRAM through a 128-bit AXI4 master that never stalls the video.
- Dense fields with horizontal fill, a seven-tap vertical median and fusion of the two fields.
- Disparity paths of 2W - 2 commands, interpolated between estimated rows with exact and rounded paths.
- Two eye generators with blending, occlusion handling, shift and black borders (passthrough build), or disparity, path and DRAM map outputs (depth build).
- APB4 registers with frame parameter sets, error counters, statistics and an interrupt. The C header is `sw/csd_regs.h`.

Build sizes are set by a define: none for full size (1920 x 1440, D_MAX 255, 8 lanes), `CSD_CFG_LAYOUT` for the layout build (640 x 480, D_MAX 63, 2 lanes) and `CSD_CFG_TEST` for simulation (256 x 128, D_MAX 63, 4 lanes).

## Documents

- `doc/interface.rst`: ports, streams, registers, resets and errors, as seen by a user.
- `doc/design.rst`: the microarchitecture and the exact arithmetic the reference model follows.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/known_issues.rst`: failing tests, missed targets and what is not built.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3 with NumPy, and for layout the OpenROAD flow scripts with the ASAP7 platform.

| command | what it does |
|---|---|
| `bash .ci/run` | the CI entry point: `make lint`, `make test` and `make elab` |
| `make lint` | Verilator -Wall and slang on each shipped build |
| `make test` | every unit test, the model's self-test and the top-level tests |
| `make elab` | Yosys structural checks on the whole design |
| `make pnr` | unit-by-unit layout of the layout build on ASAP7 (not in CI) |

## Measured results

See `doc/known_issues.rst` for what has not been measured yet.
