// Depth build outputs: disparity stream, command stream and DRAM map
#pragma once

#include <cstdint>
#include <vector>

#include "csd_model.h"

namespace csd {

// One line on both depth streams
struct DepthLine {
  int frame = 0;
  int line = 0;
  bool err = false;
  std::vector<uint32_t> disp;  // W beats of {valid, d}
  std::vector<uint32_t> cmds;  // (2W - 2 + 31) / 32 words, bit set for MR
};

struct DepthFrame {
  int parity = 0;
  int width = 0;
  int height = 0;  // FRAME_H of the frame's set
  std::vector<DepthLine> lines;
};

// Disparity beats read off a line's rounded path. r(x) is the right
// coordinate of the last path point whose left coordinate is x, and the beat
// is {1, x - r(x) - offset} when the flag of x is set and the value lies in
// [0, d_max], else 0. cmds holds 2W - 2 commands (1 for MR), flags W / 32 words.
std::vector<uint32_t> depth_disp_line(const std::vector<uint8_t>& cmds,
                                      const std::vector<uint32_t>& flags, int width, int offset,
                                      int d_max);

// Every line of a frame that entered. A frame cut below one block-row has no
// path, so its lines are late lines: every beat zero and tuser[1] set.
DepthFrame depth_frame(const Build& build, const Regs& regs, const FrameResult& res,
                       const FrameCtl& ctl);

// A line whose path came too late
DepthLine depth_late_line(const DepthLine& line);

// DRAM map, pixel x of line y as the little-endian word {7'b0, valid, d} at
// MAP_BASEp + y * MAP_STRIDE + 2x
int map_stride(int w_max);
uint64_t map_line_addr(uint64_t base, int line, int w_max);
std::vector<uint8_t> map_line_bytes(const DepthLine& line);

// MAP_DONE with map enable set and all FRAME_H lines written. The harness
// checks it only for a clean frame whose lines all left on time, because the
// specification leaves cut frames, input errors and late lines open.
bool map_done_expected(const DepthFrame& frame, bool map_en);

}  // namespace csd
