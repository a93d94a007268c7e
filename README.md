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
| `bash .ci/run` | the CI entry point: `make lint`, `make test`, `make elab`, `make formal` and `make mutants` |
| `make lint` | Verilator -Wall and slang on each shipped build |
| `make test` | every unit test, the model's self-test and the top-level tests |
| `make elab` | Yosys structural checks on the whole design |
| `make coverage` | line and branch coverage of the RTL over every top-level test, by unit and in total, against 90% (not in CI, about 31 minutes with two jobs) |
| `make accuracy` | the reference model's accuracy on every scene at 128x64, 256x128, 640x128 and 1920x128 (not in CI) |
| `make formal` | SymbiYosys proofs of the path interpolator and the prior store's AXI channel logic |
| `make mutants` | each fault of `dv/mutants/mutants.tsv` (deliberate test bugs) on a copy of the tree against its unit test |
| `make synth` | full-size synthesis of every unit on ASAP7 and slow-corner timing (not in CI) |
| `make pnr` | unit-by-unit layout of the layout build on ASAP7 (not in CI) |

## Measured results

Simulation runs use the test build (W = 128 or 256, line period 512 or 823 cycles, ``OUT_DELAY`` 48 line periods) unless the row says otherwise. Targets are the customer's.

| target | measured | make target |
|---|---|---|
| first eye pixel at most 80 line periods after its camera line, constant within 8 cycles | every eye line of every passing top-level test leaves exactly ``OUT_DELAY`` (48.00 line periods) after its camera line when the sink is ready, with 0 cycles of spread | `make test` (`top-*`) |
| at least 95% of kept disparities within one pixel, at least 80% of textured unoccluded pixels valid | 99.5% and 98.6% on slanted planes over three frames; harder scenes are in the known issues | `make test` (`top-planes`) |
| bit-exact stages | peaks, global, sparse, dense, fused, path and eye transactions equal the reference model in every passing top-level test | `make test` |
| global matcher budget, 7 line periods per block-row at W = 1920 | 18,097 cycles against 22,036, full-size build | `make test-gmatch-full` |
| local matcher budget, 180 cycles per block | 143.3 cycles per block per lane in the worst row at full size | `make test-lmatch` |
| 425 MHz on ASAP7 | every unit synthesized at full size meets setup at the slow corner except ``csd_lbuf`` (-113 ps, see known issues); 1.89 million cells and 734 RAM macros in all | `make synth` |
| layout | no unit layout has finished; see known issues | `make pnr` |
| interpolator invariants | proved at W = 4 (bounded to 24 cycles and unbounded by PDR) | `make formal` |
| no AXI write beat lost, duplicated or reordered in csd_tstore | proved for four-word queues and four-beat bursts, bounded at 14 cycles | `make formal` |
| line and branch coverage of the RTL at least 90% | 97.7% of line points (894 of 915) and 98.0% of branch points (1,577 of 1,610) over the 34 top-level tests, without waivers; every unit at 93.5% or more. Checkers, monitors and the testbench are not counted, and most of those runs failed (see known issues) | `make coverage` |
| mutation testing | 29 of 30 drawn faults killed by their unit tests, one waived with its reason | `make mutants` |

The top-level test that still fails is listed in `dv/known_failures.txt` and in `doc/known_issues.rst`, with every other open item.
