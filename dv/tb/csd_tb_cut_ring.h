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

// Line starts of the frames of a plan from frame `first` on, its line 0 at
// cycle 0. Each cut frame is followed by the next line 0 as many cycles after
// its last line's start as that line has pixels, a whole frame by its
// blanking.
inline std::vector<std::vector<int64_t>> shape_starts(const Plan& plan, size_t first) {
  std::vector<std::vector<int64_t>> out;
  int64_t t = 0;
  for (size_t f = first; f < plan.shapes.size(); ++f) {
    const Shape& shape = plan.shapes[f];
    const int lines = shape.lines ? shape.lines : kHeight;
    std::vector<int64_t> starts;
    for (int y = 0; y < lines; ++y) {
      starts.push_back(t + static_cast<int64_t>(y) * plan.period);
    }
    out.push_back(starts);
    t += shape.lines ? static_cast<int64_t>(lines - 1) * plan.period + shape.pixels
                     : static_cast<int64_t>(kHeight + plan.gap_lines) * plan.period;
  }
  return out;
}

// The plan of a seed moved onto the ring bound. At OUT_DELAY = 49 P the
// third cut of a run always lands more than P - 2 W - 8 cycles past the bound
// and the second well before it, so the pixels of a cut cannot reach it, but
// OUT_DELAY moves the bound by one cycle a cycle. OUT_DELAY is lowered from
// 49 P so that the first frame past the bound comes exactly `over` cycles
// past it, with every frame before it sent. At 0 that frame is sent and its
// lines are the last that the bound lets into the ring, at 1 it is dropped.
inline bool edge_plan(uint64_t seed, int64_t over, Plan* out) {
  Plan plan = make_plan(seed);
  const std::vector<cut_fuzz::InputDecision> d =
      cut_fuzz::input_decisions(shape_starts(plan, 2), plan.width, plan.out_delay, true);
  size_t first = 0;
  while (first < d.size() && !(d[first].period_known && d[first].ring_over > over)) {
    ++first;
  }
  if (first == d.size()) {
    return false;
  }
  plan.out_delay -= static_cast<int>(d[first].ring_over - over);
  if (plan.out_delay < 46 * plan.period) {
    return false;
  }
  const std::vector<cut_fuzz::InputDecision> moved =
      cut_fuzz::input_decisions(shape_starts(plan, 2), plan.width, plan.out_delay, true);
  for (size_t k = 0; k < first; ++k) {
    if (moved[k].dropped) {
      return false;
    }
  }
  *out = plan;
  return moved[first].ring_over == over;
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

// The decisions from the planned line starts must be those that
// shape_starts gives, on which edge_plan relies
inline void check_shape_timing(Env& env, const Plan& plan, const std::vector<int>& plans,
                               bool ring_bound) {
  std::vector<std::vector<int64_t>> frames;
  for (int p : plans) {
    frames.push_back(cut_fuzz::line_starts(env, p));
  }
  const auto from_env =
      cut_fuzz::input_decisions(frames, plan.width, plan.out_delay, ring_bound);
  const auto from_shapes =
      cut_fuzz::input_decisions(shape_starts(plan, 2), plan.width, plan.out_delay, ring_bound);
  for (size_t k = 3; k < from_env.size(); ++k) {
    if (from_env[k].ring_over != from_shapes[k - 2].ring_over ||
        from_env[k].dropped != from_shapes[k - 2].dropped) {
      env.fail("frame %zu: ring bound %+lld cycles from the planned starts, %+lld from the shapes",
               k, static_cast<long long>(from_env[k].ring_over),
               static_cast<long long>(from_shapes[k - 2].ring_over));
    }
  }
}

// Cases of a run: each seed as drawn, at the ring bound and one cycle past it
struct Case {
  std::string name;
  Plan plan;
};

inline std::vector<Case> cases_of(const std::vector<uint64_t>& seeds, Env& env) {
  std::vector<Case> out;
  for (uint64_t seed : seeds) {
    const std::string name = "seed " + std::to_string(seed);
    out.push_back({name, make_plan(seed)});
    for (int64_t over : {0, 1}) {
      Plan plan;
      if (edge_plan(seed, over, &plan)) {
        out.push_back({name + (over ? " one cycle past the ring bound" : " at the ring bound"),
                       plan});
      } else {
        env.fail("%s: no OUT_DELAY from 46 P to 49 P puts a frame %lld cycles past the ring bound",
                 name.c_str(), static_cast<long long>(over));
      }
    }
  }
  return out;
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
