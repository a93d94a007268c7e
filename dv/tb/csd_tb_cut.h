// Frames cut short by missing lines, shared by top-cut_short and top-depth_cut_short
#pragma once

#include <cstdio>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "csd_tb.h"

namespace tb {

// Lines sent in each cut frame. Every cut frame is followed by a whole one.
// The frames without a complete block-row come last, so that a fault they
// leave behind cannot hide how the design handles the others.
inline const std::vector<int>& cut_lengths() {
  static const std::vector<int> lengths = {16, 17, 31, 5, 15};
  return lengths;
}

// Late lines of one output stream, as (input frame index, line)
//
// The next frame starts at the usual cadence, and csd_in closes a cut frame
// once no left line has started for OUT_DELAY / 16 cycles. A cut frame may
// have late lines, a frame without a complete block-row has only late lines,
// and a whole frame has none. tuser[1] stays set from the first late line on.
inline std::vector<std::pair<int, int>> check_cut_lines(Env& env, const char* stream,
                                                        const std::vector<EyeLineRec>& lines,
                                                        const std::map<int, int>& cut_of_plan,
                                                        bool (*is_late)(const EyeLineRec&)) {
  std::vector<std::pair<int, int>> late;
  std::map<int, bool> late_seen;
  int whole_late = 0, not_late = 0, err_clear = 0;
  for (const EyeLineRec& line : lines) {
    int index = -1;
    for (size_t f = 0; f < env.frames.size(); ++f) {
      if (env.frames[f].epoch == line.epoch && env.frames[f].ordinal == line.frame) {
        index = static_cast<int>(f);
      }
    }
    if (index < 0) {
      env.fail("%s line %d of frame %d.%d has no input frame", stream, line.line, line.epoch,
               line.frame);
      continue;
    }
    const bool late_now = is_late(line);
    if (late_now) {
      late.push_back({index, line.line});
    }
    const auto cut = cut_of_plan.find(env.frames[index].plan);
    if (cut == cut_of_plan.end()) {
      if (late_now && whole_late++ < 4) {
        std::printf("  %s frame %d line %d of a whole frame left as a late line\n", stream,
                    line.frame, line.line);
      }
      continue;
    }
    if (!late_now && cut->second < 16 && not_late++ < 4) {
      std::printf("  %s frame %d line %d (cut after %d lines, no block-row) is not a late line\n",
                  stream, line.frame, line.line, cut->second);
    }
    if (late_seen[index] && !line.err && err_clear++ < 4) {
      std::printf("  %s frame %d line %d (cut after %d lines) has tuser[1] clear after a late line\n",
                  stream, line.frame, line.line, cut->second);
    }
    late_seen[index] = late_seen[index] || late_now;
  }
  if (whole_late) {
    env.fail("%s: %d lines of whole frames left as late lines", stream, whole_late);
  }
  if (not_late) {
    env.fail("%s: %d lines of frames cut below one block-row are not late lines", stream, not_late);
  }
  if (err_clear) {
    env.fail("%s: %d lines of cut frames have tuser[1] clear after a late line", stream, err_clear);
  }

  for (const auto& cut : cut_of_plan) {
    for (size_t f = 0; f < env.frames.size(); ++f) {
      if (env.frames[f].plan != cut.first) {
        continue;
      }
      std::string text;
      for (const auto& entry : late) {
        if (entry.first == static_cast<int>(f)) {
          text += " " + std::to_string(entry.second);
        }
      }
      std::printf("frame %d cut after %d lines: late lines on %s:%s\n", env.frames[f].ordinal,
                  cut.second, stream, text.empty() ? " none" : text.c_str());
    }
  }
  return late;
}

// Error counters after a run of cut frames: one line error per cut, one late
// line count per late line, nothing else
inline void check_cut_counters(Env& env, size_t late_lines) {
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t late_count = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  const uint32_t line_err_want = static_cast<uint32_t>(cut_lengths().size());
  std::printf("CNT_LINE_ERR %u (%u expected), CNT_OVERRUN %u, CNT_LATE_LINE %u (%zu late lines "
              "per stream), CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u\n",
              line_err, line_err_want, overrun, late_count, late_lines, late_prior, dram_err);
  if (line_err != line_err_want) {
    env.fail("CNT_LINE_ERR reads %u, expected %u", line_err, line_err_want);
  }
  if (overrun || late_prior || dram_err) {
    env.fail("CNT_OVERRUN %u, CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u, expected 0", overrun, late_prior,
             dram_err);
  }
  if (late_count != late_lines) {
    env.fail("CNT_LATE_LINE reads %u with %zu late lines", late_count, late_lines);
  }
}

}  // namespace tb
