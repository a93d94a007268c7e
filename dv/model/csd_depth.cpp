// Depth build outputs of the reference model

#include "csd_depth.h"

#include <stdexcept>

namespace csd {

std::vector<uint32_t> depth_disp_line(const std::vector<uint8_t>& cmds,
                                      const std::vector<uint32_t>& flags, int width, int offset,
                                      int d_max) {
  if (static_cast<int>(cmds.size()) != 2 * width - 2 ||
      static_cast<int>(flags.size()) * 32 < width) {
    throw std::invalid_argument("depth_disp_line: path or flags do not match the width");
  }
  // Right coordinate before each ML
  std::vector<int> r_of(width, 0);
  int l = 0, r = 0;
  for (uint8_t mr : cmds) {
    if (mr) {
      ++r;
    } else {
      r_of[l] = r;
      ++l;
    }
  }
  if (l != width - 1 || r != width - 1) {
    throw std::invalid_argument("depth_disp_line: path does not end at (W - 1, W - 1)");
  }
  r_of[width - 1] = r;

  std::vector<uint32_t> beats(width, 0);
  for (int x = 0; x < width; ++x) {
    const bool flag = (flags[x / 32] >> (x % 32)) & 1;
    const int d = x - r_of[x] - offset;
    if (flag && d >= 0 && d <= d_max) {
      beats[x] = (1u << 8) | static_cast<uint32_t>(d);
    }
  }
  return beats;
}

DepthFrame depth_frame(const Build& build, const Regs& regs, const FrameResult& res,
                       const FrameCtl& ctl) {
  DepthFrame out;
  const int width = regs.width;
  const int words = (2 * width - 2 + 31) / 32;
  out.width = width;
  out.height = regs.height;
  const int lines = static_cast<int>(res.eye[0].size());
  const FrameDetail& det = res.detail;
  for (int y = 0; y < lines; ++y) {
    DepthLine line;
    line.frame = res.eye[0][y].frame;
    line.line = y;
    const bool have_path = y < static_cast<int>(det.line_cmds.size()) &&
                           !det.line_cmds[y].empty() && !det.fused.empty();
    line.err = (ctl.bad && y >= ctl.bad_line) || !have_path;
    if (have_path) {
      line.disp = depth_disp_line(det.line_cmds[y], det.line_flags[y], width, regs.offset,
                                  build.d_max);
      line.cmds = stage::pack_bits(det.line_cmds[y], words);
    } else {
      line.disp.assign(width, 0);
      line.cmds.assign(words, 0);
    }
    out.lines.push_back(std::move(line));
  }
  if (!out.lines.empty()) {
    out.parity = out.lines.front().frame;
  }
  return out;
}

DepthLine depth_late_line(const DepthLine& line) {
  DepthLine late = line;
  late.err = true;
  late.disp.assign(line.disp.size(), 0);
  late.cmds.assign(line.cmds.size(), 0);
  return late;
}

int map_stride(int w_max) {
  int stride = 1;
  while (stride < 2 * w_max) {
    stride <<= 1;
  }
  return stride;
}

uint64_t map_line_addr(uint64_t base, int line, int w_max) {
  return base + static_cast<uint64_t>(line) * static_cast<uint64_t>(map_stride(w_max));
}

std::vector<uint8_t> map_line_bytes(const DepthLine& line) {
  std::vector<uint8_t> bytes(2 * line.disp.size());
  for (size_t x = 0; x < line.disp.size(); ++x) {
    bytes[2 * x] = static_cast<uint8_t>(line.disp[x] & 0xFF);
    bytes[2 * x + 1] = static_cast<uint8_t>((line.disp[x] >> 8) & 1);
  }
  return bytes;
}

bool map_done_expected(const DepthFrame& frame, bool map_en) {
  return map_en && static_cast<int>(frame.lines.size()) == frame.height;
}

}  // namespace csd
