# Reference model

The reference model is a C++17 transaction model of Clarkston-SDE written from `doc/design.rst` and `doc/interface.rst`. It runs one frame at a time and returns every observation point of `interface.rst` as the RTL sends it: block peaks, global rows, sparse rows, dense samples on the grid, fused rows, line path words and both eye streams, with the frame parity in each transaction. The mask decision and the prior carry over from one `run_frame` call to the next, and `reset()` stands for `rst_n`.

| file | contents |
| --- | --- |
| `csd_model.h`, `csd_model.cpp` | `Model`, frame sequencing, mask and prior across frames |
| `csd_stages.h`, `csd_stages.cpp` | the arithmetic of each stage as free functions |
| `csd_check.h`, `csd_check.cpp` | path, fused-row and pair invariants, frame checks, accuracy against ground truth |
| `csd_scene.h`, `csd_scene.cpp` | reader of the scene files of `dv/tests/cases/scenes.py` |
| `csd_depth.h`, `csd_depth.cpp` | disparity and command streams of the depth build and its DRAM map, from the line paths and flags of a frame result |
| `test/` | the model's own self-test (`make test-model`) and the accuracy report (`make accuracy`) |

A harness builds the four `.cpp` files with `-O2 -std=c++17`, reads a scene with `read_scene`, and calls `run_frame(regs, frame, ctl)` for each frame. `Regs` holds the register fields, MARGIN_G and MARGIN_L included, and `GresTx.amb` is the ambiguity bit of the global row. `Stats` holds the event counts of a frame. They stay far below the 20-bit saturation of the STAT registers, because a full-size frame has 172,800 local blocks. `FrameCtl` carries what only the testbench knows: the first bad line for `tuser[1]`, prior rows that arrive late or with a read error, and a failed prior write. A 256 by 128 frame takes a few tens of milliseconds. The specification rules out a right-to-left search without a legal position, so `judge_pair` throws on one.

`make accuracy` runs every scene of `dv/tests/cases/scenes.json` at 128x64, 256x64 and 256x128 on the test build, at 640x128 on the layout build and at 1920x128 on the full-size build (D_MAX 255, 128 global cells). It prints, per scene, the share of valid disparity beats within one pixel and of textured unoccluded pixels valid, both over every line of the depth build's disparity stream, the share of kept sparse samples within one pixel, and the targets each scene misses, and it fails only when a scene cannot be generated or run. A frame without any texture must keep nothing, so there every kept disparity counts as wrong. Scenes that miss a target at a size are listed under `accuracy_known` in `scenes.json` with the reason, and `make test-model` fails both on an unlisted miss and on a listed scene that meets the targets.

## Readings of the specification

The model takes these readings where the specification leaves a choice. The RTL should agree with them or the specification should say otherwise.

- An invalid dense sample still carries the median value in `d`.
- `PeakTx.textured` is the class after cleanup.
- A frame writes its prior only while its own prior enable is set, and a bad frame still writes it.
- A truncated frame is estimated over its complete block-rows, and eye lines are produced only for the complete lines. With no complete block-row there is no path, so every line is a late line: black on the eyes, zero on the depth streams, with `tuser[1]` set.
- A depth line's disparity is valid in [0, D_MAX] of the build. The `DMAX` register sets only the eyes' shift and borders and has no effect on the depth outputs (`top-depth_map` runs with `DMAX` 32).
- A depth line that leaves late goes to the DRAM map as it left, every pixel zero.
- The global results of the block-row above only add local candidates. An ambiguous block there vetoes nothing, because only the block's own global block in block-row `j >> 2` can.
- The local range and its 32-position guard window lie within D_MAX of the build, not within the `DMAX` register.
- A kept local pair is dropped when any one of the kept samples of fine row j - 1 at b - 1, b or b + 1 differs from d1 by more than 4. Only d1 is compared, and the prior sample never drops a pair. Fine row 0 has no row above and drops nothing.
- The drop looks at fine row j - 1 as it was sent, after its own drops, which are the same samples that serve as spatial candidates. A pair that row j - 1 dropped neither adds a candidate nor drops anything in row j.
- A dropped pair writes neither field, so its d2 takes no part when two right-to-left samples meet. A consistency reject still counts `l_reject`, whatever the row above holds.
- A frame with map enable writes every line that entered, including those of a frame closed by missing lines. `MAP_DONE` is expected for a frame only when all `FRAME_H` lines were written.
