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

- Two AXI4-Stream camera inputs with a 64-pixel skid each, line pairing, timestamps and recovery from short, long, missing and extra lines. The cameras are never stalled, and every line error of either camera is counted.
- Interest operator, block peaks and a texture mask with isolated-block cleanup.
- Global matcher: a systolic array of D_MAX/2 + 1 cells on 16x16 decimated blocks, both directions with a consistency check.
- Local matcher: LANES lanes of 32 cells on the 4x4 grid, candidate sets, one or two search windows, both directions with a consistency check.
- A uniqueness test in every search direction of both matchers (registers `MARGIN_G` and `MARGIN_L`), so flat and periodic areas keep no disparity, and an ambiguous global block vetoes its local blocks.
- Temporal prior in DRAM through a 128-bit AXI4 master that never stalls the video.
- Dense fields with horizontal fill, a seven-tap vertical median and fusion of the two fields.
- Disparity paths of 2W - 2 commands, interpolated between estimated rows with exact and rounded paths, stored in banked RAM macros.
- Two eye generators with blending, occlusion handling, shift and black borders (passthrough build), or disparity, path and DRAM map outputs (depth build).
- APB4 registers with frame parameter sets, error counters, statistics and an interrupt. The C header is `sw/csd_regs.h`.

Build sizes are set by a define: none for full size (1920 x 1440, D_MAX 255, 8 lanes), `CSD_CFG_LAYOUT` for the layout build (640 x 480, D_MAX 63, 2 lanes) and `CSD_CFG_TEST` for simulation (256 x 128, D_MAX 63, 4 lanes).

The depth build keeps only 8-bit luma in its line ring, and only the 28 lines that the local matcher can still read under the schedule, instead of the 52 lines of 20-bit Y/C that the renderer needs. That saves 3,133,440 bits at full size and 1,044,480 bits at the layout size. Line metadata for the release of each line stays in its own FIFO in both builds.

## Documents

- `doc/interface.rst`: ports, streams, registers, resets and errors, as seen by a user.
- `doc/design.rst`: the microarchitecture and the exact arithmetic the reference model follows.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/known_issues.rst`: failing tests, missed targets, what is not built and known weaknesses.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3 with NumPy, and for synthesis and layout OpenSTA and the OpenROAD flow scripts with the ASAP7 platform.

| command | what it does |
|---|---|
| `bash .ci/run` | the CI entry point: `make lint`, `make test`, `make elab`, `make formal` and `make mutants` |
| `make lint` | Verilator -Wall and slang on each shipped build of both tops |
| `make test` | every unit test, the model's self-test and the top-level tests of both tops |
| `make elab` | Yosys structural checks on the whole design |
| `make formal` | SymbiYosys proofs of the path interpolator and the prior store's AXI channel logic |
| `make mutants` | each fault of `dv/mutants/mutants.tsv` (deliberate test bugs) on a copy of the tree against its unit test |
| `make coverage` | line and branch coverage of the RTL over every top-level test, by unit and in total, against 90% (not in CI, about 31 minutes with two jobs) |
| `make accuracy` | the reference model's accuracy on every scene at 128x64, 256x128, 640x128 and 1920x128 (not in CI) |
| `make top-full` | `csd_top` at full size, W = 1920 and P = 3,148 (not in CI; about 12 minutes to build with two jobs and 4 minutes to run) |
| `make top-layout` | `csd_top` in the layout build, W = 640, H = 80 and P = 4,115, two frames each of five scenes (not in CI; about 3 minutes to build with two jobs and 4 minutes to run) |
| `make top-depth-layout` | the same for `csd_depth_top` with the DRAM map on (not in CI; about 3 minutes to build with two jobs and 3 minutes to run) |
| `make synth` | synthesis of every unit on ASAP7 and slow-corner timing, at full size or with `SYN_SIZE=layout` at the layout size (not in CI) |
| `make synth-tops` | the same for `csd_top` and `csd_depth_top` whole, so that the glue between units is timed (not in CI) |
| `make gls-reset` | each unit's layout-size netlist in Icarus with the ASAP7 cell and RAM macro models, from X through reset. In the 128 cycles from the second edge after the release every control output must be known, and every payload output in the cycles in which its qualifier is asserted. It synthesizes the netlists it lacks (not in CI; about 3 minutes with the netlists present, and 2 GB for the csd_lmatch netlist in Icarus. From scratch the synthesis adds about 18 minutes, 6 of them csd_lmatch) |
| `make pnr` | unit-by-unit layout of the layout build on ASAP7 at both corners, with a table of the results (not in CI) |

## Measured results

Simulation runs use the test build (W = 128 or 256, line period 512 to 832 cycles) unless the row says otherwise. Targets are the customer's.

| target | measured | make target |
|---|---|---|
| throughput: full-size frames at one pixel per cycle per camera, no overrun while the outputs are ready | W = 1920, P = 3,148, four frames of depth bars up to d = 255 with OFFSET +16 and -24, two search windows on about 60% of the local blocks: no overrun, no late line, every stage bit-exact with the model. Worst global block-row 16g + 21.57 line periods against 16g + 23 in the schedule, worst sparse row 2.54 line periods ahead of the schedule, worst line path y + 41.76 against y + 43 | `make top-full` |
| first output pixel at most 80 line periods after its camera line, constant within 8 cycles | every eye, disparity and command line of every passing top-level test leaves exactly ``OUT_DELAY`` after its camera line when its sink is ready (0 cycles of spread), at the minimum (46 P) and maximum (50 P - W - 64) ``OUT_DELAY`` and at full size (46.00 line periods) | `make test` (`top-*`), `make top-full` |
| at least 95% of kept disparities within one pixel, at least 80% of textured unoccluded pixels valid | met on every generated scene at every size but ``repeated_texture`` (all sizes) and ``offset_pos`` (128x64 only); see the table below. The RTL equals the model on every stage in the ``top-scene_*`` tests, and reaches 97.1% and 99.4% on the full-size bars | `make accuracy`, `make test`, `make top-full` |
| global matcher budget, 7 line periods per block-row at W = 1920 | 18,098 cycles against 22,036, full-size build | `make test-gmatch-full` |
| local matcher budget, 180 cycles per block | 143.4 cycles per block per lane in the worst row at full size | `make test-lmatch` |
| 425 MHz on ASAP7 | every unit meets setup at the slow corner at full size (worst +145.7 ps, ``csd_path``) and at the layout size (worst +173.6 ps), and so do ``csd_top`` (+882.9 ps) and ``csd_depth_top`` (+891.4 ps) synthesized whole at the layout size; see the synthesis table below | `make synth`, `make synth SYN_SIZE=layout`, `make synth-tops SYN_SIZE=layout` |
| layout at 425 MHz, both corners | see the layout table below | `make pnr` |
| interpolator invariants | proved at W = 4 (bounded to 24 cycles and unbounded by PDR) | `make formal` |
| no AXI write beat lost, duplicated or reordered in csd_tstore | proved for four-word queues and four-beat bursts, bounded at 14 cycles | `make formal` |
| line and branch coverage of the RTL at least 90% | 97.9% of line points (896 of 915) and 98.3% of branch points (1,594 of 1,622) over the top-level tests of both tops, without waivers, every unit at 93.5% or more; checkers, monitors and the testbench are not counted. Measured on the tree before the last ``csd_path`` change | `make coverage` |
| mutation testing | 29 of the 30 drawn faults killed by their unit tests, one waived with its reason in the table | `make mutants` |

Accuracy of the reference model per scene, kept disparities within one pixel / textured unoccluded pixels valid, in percent (`make accuracy`). The RTL matched the model bit for bit on every stage wherever these scenes ran at the top level (the ``top-scene_*`` tests at 128x64).

| scene | 128x64 | 256x128 | 640x128 | 1920x128 |
|---|---|---|---|---|
| const_plane | 100.0 / 97.4 | 100.0 / 98.8 | 100.0 / 98.7 | 100.0 / 99.8 |
| slanted_planes | 97.5 / 96.3 | 99.5 / 96.9 | 99.4 / 99.4 | 99.5 / 99.8 |
| occluding_box | 98.3 / 96.0 | 99.9 / 97.5 | 99.9 / 99.5 | 100.0 / 99.7 |
| depth_edge_wide | 97.1 / 96.7 | 98.9 / 98.6 | 100.0 / 99.5 | 100.0 / 99.8 |
| mask_mixed | 100.0 / 98.4 | 100.0 / 99.2 | 100.0 / 99.7 | 100.0 / 99.9 |
| plane_d0 | 100.0 / 94.5 | 100.0 / 97.3 | 100.0 / 98.9 | 100.0 / 99.6 |
| plane_dmax | 100.0 / 98.5 | 100.0 / 99.2 | 100.0 / 99.5 | 100.0 / 99.8 |
| offset_pos | **94.4** / 96.2 | 99.2 / 97.7 | 99.6 / 99.1 | 100.0 / 99.7 |
| offset_neg | 100.0 / 96.0 | 100.0 / 98.0 | 100.0 / 99.2 | 100.0 / 99.8 |
| repeated_texture | **47.6 / 43.4** | **46.1 / 33.9** | **69.7 / 22.8** | **74.5 / 20.8** |
| flat (no texture) | nothing kept | nothing kept | nothing kept | nothing kept |

Synthesis of each unit on ASAP7 RVT, setup at the slow corner, no wire parasitics, at full size (W_MAX 1920, D_MAX 255, eight lanes, `make synth`) and at the layout size (W_MAX 640, D_MAX 63, two lanes, `make synth SYN_SIZE=layout`), and of the tops whole at the layout size (`make synth-tops SYN_SIZE=layout`, with the reset synchronizers' fan-out cut as `syn/synth/tops.sdc` explains). Flop bits count every flop and macro bits the bits of the RAM macros. The unit runs were made on the tree before the last two ``csd_path`` changes, which touched its frame-end logic and not its storage. The csd_lbuf row was measured later, with its decimated ring in banked macros (`make synth-csd_lbuf`, with and without `SYN_SIZE=layout`), and replaces 116,458 cells, 7,957 flop bits, 5,468,160 macro bits and +348.4 ps at full size and 822,946 cells, 175,753 flop bits, 4,276,224 macro bits and +300.8 ps at the layout size. The totals and the rows of the whole tops still contain the earlier csd_lbuf.

| unit | full: cells | flop bits | macro bits | setup WS (ps) | layout: cells | flop bits | macro bits | setup WS (ps) |
|---|---|---|---|---|---|---|---|---|
| csd_in | 20,518 | 4,224 | 0 | +1136.9 | 20,393 | 4,198 | 0 | +1199.8 |
| csd_lbuf | 107,866 | 8,067 | 4,943,872 | +347.3 | 99,432 | 7,925 | 4,538,368 | +317.2 |
| csd_interest | 17,490 | 3,068 | 0 | +1036.8 | 8,791 | 1,447 | 0 | +1074.5 |
| csd_gmatch | 367,884 | 49,921 | 159,744 | +979.6 | 143,430 | 22,136 | 0 | +907.5 |
| csd_lmatch | 754,324 | 107,203 | 798,720 | +497.0 | 273,706 | 42,806 | 0 | +559.0 |
| csd_dense | 51,554 | 5,968 | 1,916,928 | +413.4 | 31,023 | 3,344 | 548,864 | +469.8 |
| csd_tstore | 63,068 | 11,271 | 131,072 | +489.2 | 165,124 | 32,171 | 0 | +480.3 |
| csd_path | 22,827 | 3,503 | 294,912 | +145.7 | 11,647 | 1,737 | 114,688 | +173.6 |
| csd_synth | 62,781 | 10,793 | 65,536 | +768.7 | 61,486 | 10,555 | 32,768 | +708.0 |
| csd_csr | 10,987 | 1,933 | 0 | +585.4 | 10,809 | 1,923 | 0 | +575.1 |
| all units | 1,487,891 | 205,841 | 8,835,072 | | 1,549,355 | 296,070 | 4,972,544 | |
| csd_depth_top whole | not run | | | | 1,417,073 | 282,892 | 1,597,440 | +891.4 |
| csd_top whole | not run | | | | 1,481,176 | 286,989 | 4,972,544 | +882.9 |

Layout of the layout build, unit by unit, at 425 MHz with a slow (WC) and a fast (BC) corner (`make pnr`, whose report prints this table).

| unit | cells | macros | area (um2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | route DRC | verdict |
|---|---|---|---|---|---|---|---|---|
| csd_interest | 9576 | 0 | 1299 | 41.8% | 817.5 / 1155.4 | 47.0 / 7.2 | 0 | pass (second attempt; the first ended with hold -24.9 ps at BC) |
| csd_csr | 18437 | 0 | 2141 | 53.4% | 679.2 / 1090.0 | 70.2 / 15.0 | 0 | pass (second attempt; the first, with a 25 ps hold repair margin, ended with hold -1.8 ps at BC) |
| csd_tstore | | | | | | | | not finished: the run was still in clock tree synthesis when the session's time ran out |
| csd_lbuf | | | | | | | | not run to the end with the decimated ring in flops (822,946 cells at this size), too large for the machine, and not run since the ring went into macros (99,432 cells) |
| csd_in, csd_gmatch, csd_lmatch, csd_dense, csd_path, csd_synth, csd_depth_out | | | | | | | | not run this time |

`syn/pnr/config.mk` now repairs hold with a 40 ps margin, the setting of the second csd_csr run. The csd_interest run used 25 ps. Both layouts use the SDC of `syn/pnr/constraint.sdc`, with 50 ps of setup and 20 ps of hold uncertainty.

The tests that still fail are listed in `dv/known_failures.txt` and in `doc/known_issues.rst`, with every other open item.
