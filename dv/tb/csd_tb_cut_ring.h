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

constexpr int kHeight = cut_fuzz::kHeight;
constexpr int kWidth = 128;
constexpr int kDelayPeriods = 49;
constexpr int kRingLines = 52;  // YC_LINES of csd_pkg
constexpr int kWaitBound = 896;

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

// Line starts of every frame of the plan, as the cameras send them
inline std::vector<int64_t> line_starts(const Env& env, int plan) {
  std::vector<int64_t> out;
  const FramePlan& p = env.plans[plan];
  for (int y = 0; y < p.lines_sent; ++y) {
    out.push_back(static_cast<int64_t>(p.start) + static_cast<int64_t>(y) * env.cfg.period);
  }
  return out;
}

// Marks the frames that csd_in drops whole (interface.rst, Frames closed
// early in a row) and returns how many. E is the output end of the lines
// sent: each sent line of timestamp t moves it to max(E, t) + W. R is the
// ring bound: each sent line moves it to max(R + P, E), with P the spacing of
// the last two lines of one frame sent, unknown until there are two. A frame
// with line 0 at T is dropped when E - T exceeds 896 cycles (wait bound) or,
// with P known, when R + min(OUT_DELAY, 50 P - W - 64) exceeds T + 50 P
// (ring bound). A dropped frame moves neither. ring_bound false leaves the
// ring bound out, for a run against a csd_in without it.
inline int mark_input_drops(Env& env, const std::vector<int>& plans, bool ring_bound) {
  int dropped = 0;
  int64_t end = 0, ring = 0, period = 0;
  const int64_t width = env.cfg.width;
  for (int plan : plans) {
    const std::vector<int64_t> starts = line_starts(env, plan);
    const int64_t t0 = starts.front();
    const int64_t wait = end - t0;
    const int64_t delay = std::min<int64_t>(env.cfg.out_delay, 50 * period - width - 64);
    const int64_t ring_over = ring + delay - (t0 + 50 * period);
    const bool by_wait = wait > kWaitBound;
    const bool by_ring = ring_bound && period > 0 && ring_over > 0;
    if (period > 0) {
      std::printf("plan %d: line 0 waits %lld cycles, ring bound %+lld cycles from dropping it\n",
                  plan, static_cast<long long>(wait), static_cast<long long>(ring_over));
    }
    if (by_wait || by_ring) {
      env.plans[plan].dropped = true;
      ++dropped;
      std::printf("plan %d: dropped by the %s\n", plan,
                  by_wait && by_ring ? "wait and ring bounds" : by_wait ? "wait bound" : "ring bound");
      continue;
    }
    for (size_t y = 0; y < starts.size(); ++y) {
      if (y > 0) {
        period = starts[y] - starts[y - 1];
      }
      end = std::max(end, starts[y]) + width;
      ring = std::max(ring + period, end);
    }
  }
  return dropped;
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
