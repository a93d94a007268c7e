# Clarkston-SDE

Version 1.0

Clarkston-SDE is a stereo depth and view-synthesis engine in synthesizable SystemVerilog. It takes two rectified 10-bit 4:2:2 camera streams, estimates dense disparity in both directions with hierarchical block matching, turns every estimated row into a disparity path, and renders one view per eye, line by line, without a frame buffer. Every eye line leaves a fixed number of cycles after its camera line entered, whatever the scene. A second top, the depth build, sends disparity and the paths instead of eye views and writes a depth map to DRAM.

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

- Two AXI4-Stream camera inputs that are never stalled, with a 64-pixel skid each, line pairing, timestamps and recovery from short, long, missing and extra lines and from lines without `tlast`. Every line error is counted.
- Interest operator, block peaks and a texture mask with isolated-block cleanup.
- A global matcher with a systolic array of D_MAX/2 + 1 cells on 16x16 decimated blocks, searching both directions with a consistency check.
- A local matcher with LANES lanes of 32 cells on the 4x4 grid. Its candidates come from the global results of two block-rows, the fine row above and the prior, and it searches one or two windows in both directions, with guard positions that expose aliases and a consistency check.
- A uniqueness test in both matchers (registers `MARGIN_G` and `MARGIN_L`), so flat and periodic areas keep no disparity.
- Temporal prior in DRAM through a 128-bit AXI4 master that never stalls the video.
- Dense fields with horizontal fill, a seven-tap vertical median and fusion of the two fields.
- Disparity paths interpolated between estimated rows, and two eye generators with blending, occlusion handling, shift and black borders.
- Independent output streams. A sink held off past its window drops the rest of its frame, and the other stream keeps its exact delay.
- Line, slot and row stores in one-port RAM macros, banked where two clients meet.
- APB4 registers with frame parameter sets, error counters, statistics and an interrupt. The C header is `sw/csd_regs.h`.

## Build sizes

A define selects the size of a build.

| build | define | W_MAX x H_MAX | D_MAX | LANES | use |
|---|---|---|---|---|---|
| full | none | 1920 x 1440 | 255 | 8 | the product |
| layout | `CSD_CFG_LAYOUT` | 640 x 480 | 63 | 2 | synthesis and layout on ASAP7 |
| test | `CSD_CFG_TEST` | 256 x 128 | 63 | 4 | simulation |

## Documents

- `doc/interface.rst`: ports, streams, registers, resets and errors, as seen by a user.
- `doc/design.rst`: the microarchitecture and the exact arithmetic that the reference model follows.
- `doc/implementation.rst`: CI, synthesis, layout and the netlist runs, with their figures.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/known_issues.rst`: failing tests, missed targets, what is not built and known weaknesses.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible, Python 3 with NumPy, Icarus, and for synthesis and layout OpenSTA and the OpenROAD flow scripts with the ASAP7 platform.

| command | what it does |
|---|---|
| `bash .ci/run` | CI: `make lint`, `test`, `coverage`, `elab`, `formal` and `mutants` |
| `make lint` | Verilator, slang and Verible lint of both tops at every build size, and the Verible format check |
| `make test` | unit tests, the model's self-test and the top-level tests of both tops. Tests in `dv/known_failures.txt` run but do not fail it |
| `make coverage` | line, branch and cover point coverage over the top-level tests of `make test` |
| `make elab`, `make formal` | Yosys structural checks, SymbiYosys proofs |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree, against its unit test |
| `make test-<unit>`, `make top-<name>` | one unit test (`dv/unit/*/test.mk`) or top-level test (`dv/tests/top.mk`) |
| `make accuracy` | the reference model's accuracy on every scene at five sizes |
| `make top-full`, `make top-full-height`, `make top-full-cut_hold`, `make top-full-cut_chain`, `make top-full-cut_ring`, `make top-layout`, `make top-depth-layout` | top-level runs at full size (128 and 1,440 lines, one eye held across the check after a frame cut in mid-line, runs of one-line frames before such a frame, and frames closed early in a row with both eyes ready) and layout size, not in CI |
| `make top-cut_line0_keep_wide`, `make top-depth_cut_late_line0_wide` | wider sweeps of `top-cut_line0_keep` and `top-depth_cut_late_line0`, not in CI |
| `make fuzz-cut` | `top-cut_hold_random` and `top-depth_cut_hold_random` on the seeds in `SEEDS` (1 to 40 unless given), one process per seed, not in CI |
| `make synth`, `make synth-<unit>`, `make synth-tops` | ASAP7 synthesis and slow-corner timing, at full size or with `SYN_SIZE=layout` |
| `make hold-<unit>` | fast-corner hold at the RAM macro pins of a unit's layout-size netlist |
| `make synth-lbuf-blocks` | the layout blocks of `csd_lbuf`, each synthesized alone at the layout size, cell counts only |
| `make ports`, `make ports-<block>`, `make ports-blocks-<unit>` | the logic between every port of a unit or leaf block and its nearest flops, and the parent's side of every block pin of `csd_gmatch`, `csd_lmatch` or `csd_synth` |
| `make gls-reset` | the layout-size netlist of every unit in Icarus from X through reset |
| `make gls-top` | the layout-size top-level test with the units of `GLS_TOP_UNITS` as netlists, in Verilator |
| `make pnr`, `make harden-<block>` | hierarchical layout of `csd_top` at the layout size, or of one block |
| `make pnr-synth-<block>`, `make pnr-floorplan-<block>` | the layout flow's synthesis or floorplan of one block alone |

## Results

Simulation runs use the test build unless the row says otherwise, and the targets are the customer's. The last column says "current" when the RTL behind a figure has not changed since it was measured, and names the commit of the measurement otherwise.

| target | measured | make target | RTL |
|---|---|---|---|
| full-size throughput, one pixel per cycle per camera, no overrun | W = 1920, H = 1,440, P = 3,148 with the least frame blanking (1,490 P a frame), four frames of depth bars up to d = 255 with no overrun or late line and every stage equal to the model. The worst global block-row is done at 16g + 21.57 P against 16g + 23 P, every sparse row at least 2.20 P ahead of the schedule, and the worst line path at y + 41.76 P against y + 43 P. `make top-full` runs the same scenes at 128 lines | `make top-full-height` | 49bd38d |
| first output pixel at most 80 line periods after its camera line, constant within 8 cycles | every line of every passing top-level test leaves exactly `OUT_DELAY` after its camera line (0 cycles of spread), from 46 P to `OUT_DELAY_MAX` | `make test` | current |
| the same at full size | 46.00 line periods, 0 cycles of spread, on all 5,760 lines of each eye at H = 1,440 | `make top-full-height` | 49bd38d |
| at least 95% of kept disparities within one pixel, 80% of textured unoccluded pixels valid | not met on every scene. Every disparity beat of the depth build with its valid bit set counts, on every line and occluded pixels included, against the disparity of the surface that the left pixel shows, and the valid share is taken over the textured, unoccluded pixels of every line. Missed at 128x64 by `slanted_planes` (93.6% within one pixel), `slanted_box` (92.0% within one pixel, 61.2% valid) and `tiled_wall` (74.6% valid), at 256x64 by `tiled_wall` (68.6% valid), at every size by `repeated_texture` on the valid share (9.5% to 10.8%, with 100.0% within one pixel), and at every size by `stripes_box` on the valid share (2.1% to 10.2%) and at 128x64 and 1920x128 within one pixel (85.2% and 94.3%). Every other scene meets both at every size (table below) | `make accuracy` | current |
| RTL equal to the model | every stage bit-exact in the `top-scene_*` tests | `make test` | current |
| global matcher, 7 line periods per block-row at W = 1920 | 18,139 cycles against 22,036 | `make test-gmatch-full` | bd16baa |
| local matcher, 180 cycles per block | 143.4 cycles per block per lane in the worst full-size row, with tile contention | `make test-lmatch` | current |
| 425 MHz on ASAP7 in synthesis, slow corner | every unit met setup at the layout size when last synthesized. `csd_in` with its ring bound +944.4 ps on the current RTL. `csd_dense` +413.7 ps, `csd_synth` +520.8 ps, `csd_path` +739.8 ps and `csd_depth_out` +868.2 ps were measured on b09b99d and earlier, before the numbered path marks, the median rules for rows beside empty rows and the command reader change, and have not been measured since. The others have not changed since the run of all units at 4b2b031, whose worst was +338.6 ps (`csd_dense` then) | `make synth-<unit> SYN_SIZE=layout` | per unit, as given |
| the same at full size | every unit met setup when last synthesized. `csd_path` (+728.2 ps) and `csd_dense` (+378.8 ps) on b09b99d, before the numbered path marks and the median rules for rows beside empty rows, `csd_synth` (+646.0 ps) and `csd_depth_out` (+878.4 ps) on 1afc320, before their last change of the take-up after a drop, `csd_in`, `csd_csr`, `csd_interest` and `csd_tstore` on 4b2b031 (worst +463.3 ps over the eight units of that run), and `csd_lmatch`, `csd_gmatch` and `csd_lbuf` on 49bd38d | `make synth`, `make synth-<unit>` | per unit, as given |
| the same for the tops whole | +501.6 ps (`csd_top`), +835.8 ps (`csd_depth_top`) at the layout size | `make synth-tops SYN_SIZE=layout` | 49bd38d |
| 425 MHz on ASAP7 in layout, both corners | not met, because `csd_top` is not laid out. The hardened blocks pass with the figures of the layout table below | `make harden-<block>`, `make pnr` | per block, table below |
| line and branch coverage at least 90% | 98.0% of line points (1,263 of 1,289) and 98.3% of branch points (2,156 of 2,194), every unit at 92.9% or more, over the passing top-level tests of the CI run | `make coverage` | current |
| every cover point of the test plan hit | 81 of 83 in `dv/tests/cover_plan.tsv`. Two corrections of `csd_synth` for late eye reports are hit by `make test-synth` only and listed | `make coverage` | current |
| netlist leaves reset with every control output known | all 11 units | `make gls-reset` | 9c0bc49 and earlier |
| the synthesized netlist passes one top-level test | not met for the whole top. Six of the ten units as netlists (`csd_in`, `csd_interest`, `csd_dense`, `csd_path`, `csd_tstore`, `csd_csr`) pass two layout-size frames and seven (with `csd_lbuf`) one frame, and a build with all ten did not finish | `make gls-top` | 10c158b |
| proofs | interpolator, three of seven frame-end groups of `csd_path`, `csd_tstore` AXI channels and its register file queue, unbounded | `make formal` | current |
| mutation testing | 29 of 30 faults killed, one waived with its reason | `make mutants` | current |
| one CI run within half an hour | not met in the last run: 36.2 minutes on 8 cores. `make test` took 27.6 minutes of it and `make formal` 29.2 beside the other steps (`doc/implementation.rst`) | `bash .ci/run` | current |

Hierarchical layout of the layout build at 425 MHz (`make harden-<block>`) gives the slack after detailed routing at the slow (WC) and fast (BC) corners, taken from the flow's final reports by `syn/pnr_report.py`. A block that has not finished gives its figures from the last stage it reached, where the hold slack is the flow's worst after repair. The last column names the RTL of the run. 04b9d3a and 294d88a differ from the current RTL in `csd_in`, `csd_csr`, `csd_tstore`, `csd_dense`, `csd_path`, `csd_synth` and `csd_depth_out`, and "current" marks blocks whose RTL has not changed since their run.

| block | cells | macros | area (um2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | route DRC | state | RTL |
|---|---|---|---|---|---|---|---|---|---|
| csd_gmatch_cell | 4,428 | 0 | 482 | 52.2% | +915.3 / +1280.7 | +84.3 / +34.1 | 0 | pass | current |
| csd_lmatch_half | 27,140 | 0 | 3,441 | 43.0% | +790.4 / +1229.3 | +80.7 / +35.2 | 0 | pass | current |
| csd_lbuf_decbank | 29,007 | 32 | 13,668 | 45.6% | +241.0 / +617.6 | +101.5 / +24.2 | 0 | pass | current |
| csd_in | 27,126 | 0 | | 44.4% | +634.8 | +40.1 | | global routing passed, not routed | 04b9d3a |
| csd_synth_eye | 40,827 | 1 | | 45.4% | +442.7 | +40.0 | | global routing passed, not routed | 04b9d3a |
| csd_interest | 11,257 | 0 | 1,478 | 43.4% | +698.4 / +1204.9 | +75.1 / +35.8 | 0 | pass | 49bd38d |
| csd_csr | 29,651 | 0 | 3,398 | 48.3% | +246.8 / +974.0 | +67.1 / +29.8 | 0 | pass | current |
| csd_tstore | 32,208 | 14 | | 44.4% | +220.4 | +40.5 | | global routing passed, not routed | 294d88a |
| csd_path | 21,958 | 10 | | 32.3% | +2.1 | +40.1 | | global routing passed, not routed | 04b9d3a |
| csd_lbuf_ycbank | 34,716 | 25 | | 64.3% | +83.7 | -106.4 | | missed in two attempts: hold after clock tree synthesis, and global routing still in overflow when stopped | current |
| csd_gmatch | 61,031 | 34 | | 52.1% | +390.0 | +25.4 | | global routing passed, not routed, above the 40,000-cell aim | 49bd38d |
| csd_dense | 47,475 | 32 | | 64.7% | +243.1 | +35.8 | | global routing passed, not routed, above the 40,000-cell aim | 294d88a |
| csd_lmatch_lane | | | | | | | | global routing running when the runs were stopped | current |
| csd_synth | | | | | | | | missed in two attempts: the flow's macro placer failed (MPL-0045), then global placement diverged (GPL-0305) with the eyes placed by macro_place.tcl | 04b9d3a |
| csd_lbuf | | | | | | | | in placement when the runs were stopped, on abstracts of its blocks from clock tree synthesis and global routing | 49bd38d |
| csd_lmatch, csd_top | | | | | | | | not run | |

Accuracy of the reference model per scene, valid disparities within one pixel / textured unoccluded pixels valid, in percent, over every line of the depth build's disparity stream (`make accuracy`). Figures in bold miss the target.

| scene | 128x64 | 256x64 | 256x128 | 640x128 | 1920x128 |
|---|---|---|---|---|---|
| const_plane | 100.0 / 97.4 | 100.0 / 98.8 | 100.0 / 98.8 | 100.0 / 99.5 | 100.0 / 99.8 |
| slanted_planes | **93.6** / 80.3 | 95.9 / 88.0 | 99.5 / 92.1 | 99.6 / 94.3 | 99.7 / 96.0 |
| slanted_box | **92.0** / **61.2** | 97.0 / 86.2 | 99.3 / 90.1 | 99.7 / 94.6 | 99.7 / 95.4 |
| occluding_box | 98.2 / 89.2 | 99.8 / 91.4 | 99.9 / 93.9 | 100.0 / 96.3 | 100.0 / 97.2 |
| box | 99.1 / 86.2 | 99.7 / 87.2 | 100.0 / 93.4 | 100.0 / 95.6 | 100.0 / 96.8 |
| box_aligned | 99.1 / 85.2 | 99.8 / 87.3 | 99.8 / 89.0 | 100.0 / 94.5 | 100.0 / 95.6 |
| depth_edge_wide | 100.0 / 90.2 | 100.0 / 97.7 | 100.0 / 97.7 | 100.0 / 99.2 | 100.0 / 99.7 |
| mask_mixed | 100.0 / 98.4 | 100.0 / 99.2 | 100.0 / 99.2 | 100.0 / 99.7 | 100.0 / 99.9 |
| plane_d0 | 100.0 / 94.5 | 100.0 / 97.3 | 100.0 / 97.3 | 100.0 / 98.9 | 100.0 / 99.6 |
| plane_dmax | 100.0 / 97.3 | 100.0 / 98.6 | 100.0 / 98.8 | 100.0 / 99.3 | 100.0 / 99.8 |
| offset_pos | 97.8 / 88.0 | 98.4 / 85.2 | 99.8 / 93.4 | 100.0 / 95.5 | 100.0 / 97.1 |
| offset_neg | 100.0 / 96.0 | 100.0 / 98.0 | 100.0 / 98.0 | 100.0 / 99.2 | 100.0 / 99.8 |
| repeated_texture | 100.0 / **10.6** | 100.0 / **9.5** | 100.0 / **10.8** | 100.0 / **10.6** | 100.0 / **10.6** |
| stripes_box | **85.2** / **2.1** | 100.0 / **2.8** | 98.5 / **7.8** | 98.4 / **8.1** | **94.3** / **10.2** |
| tiled_wall | 95.3 / **74.6** | 96.4 / **68.6** | 96.9 / 86.8 | 99.5 / 90.5 | 99.9 / 92.7 |
| tiles | 97.9 / 82.1 | 99.4 / 83.3 | 99.7 / 89.5 | 99.8 / 93.3 | 99.9 / 94.5 |
| flat (no texture) | nothing kept | nothing kept | nothing kept | nothing kept | nothing kept |

Open items are in `doc/known_issues.rst`.
