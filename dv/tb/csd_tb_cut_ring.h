// Runs of frames closed early that bring the Y/C ring's overwrite forward,
// shared by both tops
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "csd_tb.h"
#include "csd_tb_cut_fuzz.h"

namespace tb {
namespace cut_ring {

using cut_fuzz::Plan;
using cut_fuzz::Shape;
using cut_fuzz::mark_input_drops;

constexpr int kHeight = cut_fuzz::kHeight;
constexpr int kWidth = 128;
constexpr int kDelayPeriods = 49;
constexpr int kRingLines = 52;  // YC_LINES of csd_pkg

inline Plan base_plan(uint64_t seed, int period) {
  Plan plan;
  plan.seed = seed;
  plan.width = kWidth;
  plan.period = period;
  plan.out_delay = kDelayPeriods * period;
  plan.gap_lines = (plan.out_delay + period - 1) / period + 4;
  return plan;
}

// Two whole frames, a frame of 19 to 23 lines, four or five frames of 5 to 9
// lines, each cut in its last line 1 to 8 pixels before its end by the next
// tuser[0], and a whole frame
inline Plan make_plan(uint64_t seed) {
  std::mt19937_64 rng(seed * 0x9E3779B97F4A7C15ull + 0x2545F4914F6CDD1Dull);
  auto pick = [&](int low, int high) {
    return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1));
  };
  const int least = cut_fuzz::least_period(kWidth);
  Plan plan = base_plan(seed, pick(least, least * 3 / 2));
  plan.shapes = {Shape(), Shape()};
  plan.shapes.push_back({pick(19, 23), kWidth - pick(1, 8)});
  const int short_frames = pick(4, 5);
  for (int k = 0; k < short_frames; ++k) {
    plan.shapes.push_back({pick(5, 9), kWidth - pick(1, 8)});
  }
  plan.shapes.push_back(Shape());
  return plan;
}

// Frames of the plan in order, each on an image of the scene
inline std::vector<int> plan_frames(Env& env, const Plan& plan, const csd::Scene& scene) {
  const size_t images = scene.frames.size();
  std::vector<int> plans;
  for (size_t f = 0; f < plan.shapes.size(); ++f) {
    const Shape& shape = plan.shapes[f];
    FramePlan frame;
    frame.image = &scene.frames[f % images];
    frame.truth = f % images < scene.truth.size() ? &scene.truth[f % images] : nullptr;
    if (shape.lines == 0) {
      frame.lines_sent = kHeight;
      frame.gap_lines = plan.gap_lines;
    } else {
      frame.lines_sent = shape.lines;
      frame.faults[shape.lines - 1] = {Fault::short_line, shape.pixels};
      frame.open_lines.insert(shape.lines - 1);
      frame.restart_after = shape.pixels;
      frame.late_lines_ok = shape.lines < 16;
    }
    plans.push_back(env.plan_frame(frame));
  }
  return plans;
}

// How close the run comes to the ring's limit: the least number of cycles
// from the end of a camera line's release (timestamp + OUT_DELAY + W) to the
// start of the camera line 51 lines after it. A ring that keeps each line
// until that start loses camera data where this is negative.
inline int64_t ring_slack(const Env& env, int* at_frame, int* at_line) {
  std::vector<std::pair<int, int>> where;
  std::vector<int64_t> ts;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& frame = env.frames[f];
    if (frame.epoch != env.epoch) {
      continue;
    }
    for (size_t y = 0; y < frame.line_ts.size(); ++y) {
      where.push_back({static_cast<int>(f), static_cast<int>(y)});
      ts.push_back(static_cast<int64_t>(frame.line_ts[y]));
    }
  }
  int64_t least = INT64_MAX;
  for (size_t z = 0; z + kRingLines - 1 < ts.size(); ++z) {
    const InFrame& frame = env.frames[where[z].first];
    const int64_t slack =
        ts[z + kRingLines - 1] - (ts[z] + frame.out_delay + frame.regs.width);
    if (slack < least) {
      least = slack;
      *at_frame = where[z].first;
      *at_line = where[z].second;
    }
  }
  return least;
}

inline std::string plan_text(const Plan& plan, const std::vector<bool>& dropped) {
  std::string text;
  for (size_t f = 0; f < plan.shapes.size(); ++f) {
    const Shape& shape = plan.shapes[f];
    text += shape.lines ? " " + std::to_string(shape.lines) + "/" + std::to_string(shape.pixels)
                        : " whole";
    text += f < dropped.size() && dropped[f] ? " (dropped)" : "";
  }
  return text;
}

}  // namespace cut_ring
}  // namespace tb
