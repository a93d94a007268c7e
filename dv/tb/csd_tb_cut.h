// Frames cut short or closed early, shared by the cut tests of both tops
#pragma once

#include <cstdio>
#include <functional>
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
// The next frame starts at the usual cadence, so a cut is known only long
// after most of the cut frame's lines are due, and which of them still get
// their path in time depends on the schedule. A cut frame may therefore have
// late lines, a frame without a complete block-row has only late lines, and a
// whole frame has none. tuser[1] stays set from the first late line on.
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

// Frames closed early at short spacing, at H 32 and OUT_DELAY 47 P with the
// prior off. A whole frame is followed by the least frame period.
inline TestCfg close_cfg(int width, int period) {
  TestCfg cfg;
  cfg.width = width;
  cfg.height = 32;
  cfg.period = period;
  cfg.out_delay = 47 * period;
  cfg.gap_lines = 47 + 4;
  return cfg;
}

// How one frame ends. A frame with pixels of -1 stops after its lines, and
// the next frame comes at once (in the slot of the next line) or one least
// frame period after its start. Otherwise its last line ends after that many
// pixels without tlast and the next frame's tuser[0] comes on the next beat.
// A width or height of 0 keeps the test's own.
struct CloseStep {
  int lines = 0;
  int pixels = -1;
  bool at_once = false;
  int width = 0;
  int height = 0;
};

inline CloseStep whole_frame() { return CloseStep(); }
inline CloseStep missing_lines(int lines, bool at_once) { return {lines, -1, at_once}; }
inline CloseStep sof_mid_line(int lines, int pixels) { return {lines, pixels, true}; }
inline CloseStep sized(CloseStep step, int width, int height) {
  step.width = width;
  step.height = height;
  return step;
}

inline int close_width(const Env& env, const CloseStep& step) {
  return step.width ? step.width : env.cfg.width;
}
inline int close_height(const Env& env, const CloseStep& step) {
  return step.height ? step.height : env.cfg.height;
}
inline int close_lines(const Env& env, const CloseStep& step) {
  return step.lines ? step.lines : close_height(env, step);
}

// Plans the steps in order, slanted_planes at each frame's size, and returns
// the lines of each frame closed early by plan index. Only frames without a
// complete block-row may have late lines.
inline std::map<int, int> plan_closes(Env& env, const std::vector<CloseStep>& steps) {
  const TestCfg base = env.cfg;
  std::map<int, int> closed;
  int image = 0;
  for (const CloseStep& step : steps) {
    env.cfg.width = close_width(env, step);
    env.cfg.height = close_height(env, step);
    const int lines = close_lines(env, step);
    const csd::Scene* scene = nullptr;
    for (const auto& loaded : env.scenes) {
      if (loaded->width == env.cfg.width && loaded->height == env.cfg.height) {
        scene = loaded.get();
      }
    }
    if (!scene) {
      scene = env.load_scene("slanted_planes", env.cfg.width, env.cfg.height);
    }
    if (!scene) {
      break;
    }
    FramePlan plan;
    plan.image = &scene->frames[image++ % scene->frames.size()];
    plan.lines_sent = lines;
    plan.late_lines_ok = lines < 16;
    if (step.pixels >= 0) {
      plan.faults[lines - 1] = {Fault::short_line, step.pixels};
      plan.open_lines.insert(lines - 1);
      plan.restart_after = step.pixels;
    } else if (step.at_once) {
      plan.gap_lines = 0;
    } else {
      plan.gap_lines = env.cfg.height + base.gap_lines - lines;
    }
    const int index = env.plan_frame(plan);
    if (lines < env.cfg.height || step.pixels >= 0) {
      closed[index] = lines;
    }
    std::string how;
    if (step.pixels >= 0) {
      how = ", the last cut after " + std::to_string(step.pixels) + " pixels by the next tuser[0]";
    } else if (lines < env.cfg.height) {
      how = step.at_once ? ", the next frame at once" : ", the next frame a frame period after";
    }
    std::printf("frame %d: %d x %d, %d lines%s, first line at cycle %llu\n", index, env.cfg.width,
                env.cfg.height, lines, how.c_str(),
                static_cast<unsigned long long>(env.plans[index].start));
  }
  env.cfg.width = base.width;
  env.cfg.height = base.height;
  return closed;
}

// Writes the size and set of each frame that changes them while the frame
// before comes in, 200 cycles after its first line and so away from both
// starts of frame. advance runs the harness to a cycle.
inline void write_close_sizes(Env& env, const std::vector<CloseStep>& steps,
                              const std::function<void(uint64_t)>& advance) {
  int width = env.cfg.width, height = env.cfg.height;
  for (size_t f = 1; f < steps.size() && f < env.plans.size() && !env.stopped; ++f) {
    const int next_width = close_width(env, steps[f]);
    const int next_height = close_height(env, steps[f]);
    if (next_width == width && next_height == height) {
      continue;
    }
    advance(env.plans[f - 1].start + 200);
    for (const auto& loaded : env.scenes) {
      if (loaded->width != next_width || loaded->height != next_height) {
        continue;
      }
      const csd::Regs& r = loaded->regs;
      env.apb_write(REG_FRAME_W, static_cast<uint32_t>(next_width));
      env.apb_write(REG_FRAME_H, static_cast<uint32_t>(next_height));
      env.apb_write(REG_OFFSET, static_cast<uint32_t>(r.offset) & 0x1FF);
      env.apb_write(REG_EYE_X, static_cast<uint32_t>(r.eye_x) & 0xFFFF);
      env.apb_write(REG_EYE_DIST, static_cast<uint32_t>(r.eye_dist));
      env.apb_write(REG_DMAX, static_cast<uint32_t>(r.dmax));
    }
    std::printf("cycle %llu: FRAME_W %d and FRAME_H %d written for frame %zu\n",
                static_cast<unsigned long long>(env.cycle), next_width, next_height, f);
    width = next_width;
    height = next_height;
  }
}

// Late lines of both streams after frames closed early, which must be the same
inline size_t check_close_lines(Env& env, const char* const names[2],
                                const std::vector<EyeLineRec>* const lines[2],
                                const std::map<int, int>& closed,
                                bool (*is_late)(const EyeLineRec&)) {
  const auto late0 = check_cut_lines(env, names[0], *lines[0], closed, is_late);
  const auto late1 = check_cut_lines(env, names[1], *lines[1], closed, is_late);
  if (late0 != late1) {
    env.fail("%s and %s have different late lines (%zu and %zu)", names[0], names[1],
             late0.size(), late1.size());
  }
  return late0.size();
}

// Counters after frames closed early. A tuser[0] in mid-line counts one line
// error per camera, and a frame closed by missing lines one more.
inline void check_close_counters(Env& env, const std::vector<CloseStep>& steps, size_t late_lines) {
  uint32_t line_err_want = 0;
  for (const CloseStep& step : steps) {
    line_err_want += step.pixels >= 0 ? 2 : 0;
    line_err_want += close_lines(env, step) < close_height(env, step) ? 1 : 0;
  }
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t late_count = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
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
