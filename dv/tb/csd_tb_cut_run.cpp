// Frames closed early in a row on csd_top, each frame with its own parameter set

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_cut.h"
#include "csd_tb_extra.h"

namespace tb {

#if !defined(CSD_TB_FULL) && !defined(CSD_TB_DEPTH)

namespace {

constexpr int kResetCycles = 16;

bool is_late(const EyeLineRec& line) {
  if (!line.err) {
    return false;
  }
  for (uint32_t pixel : line.pix) {
    if (pixel != kBlack) {
      return false;
    }
  }
  return true;
}

// Eye settings of one frame
struct EyeSet {
  int offset = 0;
  int eye_x = 0;
  int eye_dist = 64;
  int dmax = 32;
};

struct RunFrame {
  CloseStep step;
  EyeSet set;
};

RunFrame frame_of(CloseStep step, int width, int height, int offset, int eye_x, int eye_dist,
                  int dmax) {
  RunFrame frame;
  frame.step = sized(step, width, height);
  frame.set = {offset, eye_x, eye_dist, dmax};
  return frame;
}

void apply_set(csd::Regs* regs, const EyeSet& set) {
  regs->offset = set.offset;
  regs->eye_x = set.eye_x;
  regs->eye_dist = set.eye_dist;
  regs->dmax = set.dmax;
}

// Last cycle after the tuser[0] of frame f in which a write still goes into
// the set of frame f. When that tuser[0] closes frame f - 1 early, the copy
// waits 6 cycles, one more for every black pixel that completes frame f - 1's
// cut line and one for every pixel still waiting in the skid. Pixels wait
// there when frame f - 1's own start was held by such a copy, and only a
// one-line frame has no blanking to drain them before its cut.
uint64_t copy_limit(const Env& env, const std::vector<RunFrame>& run, size_t f) {
  if (f == 0) {
    return 2;
  }
  const CloseStep& before = run[f - 1].step;
  if (before.pixels >= 0) {
    const uint64_t waiting = before.lines == 1 ? copy_limit(env, run, f - 1) - 2 : 0;
    return 6 + static_cast<uint64_t>(close_width(env, before) - before.pixels) + waiting;
  }
  return before.lines > 0 && before.at_once ? 6 : 2;
}

// Writes the size and eye settings of frame f while frame f - 1 comes in.
// The writes start a quarter of the way to the next start of frame, at most
// 200 cycles in and never before frame f - 1's set is copied, and must end 3
// cycles before the next start of frame, so that every write lands in the set
// of frame f.
void write_sets(Env& env, const std::vector<RunFrame>& run) {
  for (size_t f = 1; f < run.size() && f < env.plans.size() && !env.stopped; ++f) {
    const uint64_t from = env.plans[f - 1].start;
    const uint64_t to = env.plans[f].start;
    const uint64_t at = from + std::max(std::clamp<uint64_t>((to - from) / 4, 4, 200),
                                        copy_limit(env, run, f - 1) + 1);
    while (env.cycle < at && !env.stopped) {
      env.tick();
    }
    if (env.cycle > at) {
      env.fail("writes for frame %zu start at cycle %llu, after their slot at %llu", f,
               static_cast<unsigned long long>(env.cycle), static_cast<unsigned long long>(at));
    }
    const EyeSet& set = run[f].set;
    env.apb_write(REG_FRAME_W, static_cast<uint32_t>(close_width(env, run[f].step)));
    env.apb_write(REG_FRAME_H, static_cast<uint32_t>(close_height(env, run[f].step)));
    env.apb_write(REG_OFFSET, static_cast<uint32_t>(set.offset) & 0x1FF);
    env.apb_write(REG_EYE_X, static_cast<uint32_t>(set.eye_x) & 0xFFFF);
    env.apb_write(REG_EYE_DIST, static_cast<uint32_t>(set.eye_dist));
    env.apb_write(REG_DMAX, static_cast<uint32_t>(set.dmax));
    if (env.cycle + 3 > to) {
      env.fail("writes for frame %zu end at cycle %llu, less than 3 cycles before its start of "
               "frame at %llu",
               f, static_cast<unsigned long long>(env.cycle), static_cast<unsigned long long>(to));
    }
  }
}

// Each frame took the size and eye settings written for it
void check_sets(Env& env, const std::vector<RunFrame>& run) {
  for (const InFrame& frame : env.frames) {
    if (frame.plan < 0 || frame.plan >= static_cast<int>(run.size())) {
      env.fail("input frame %d has no plan in the run", frame.ordinal);
      continue;
    }
    const RunFrame& want = run[frame.plan];
    const csd::Regs& r = frame.regs;
    std::printf("frame %d: FRAME_W %d FRAME_H %d OFFSET %d EYE_X %d EYE_DIST %d DMAX %d\n",
                frame.ordinal, r.width, r.height, r.offset, r.eye_x, r.eye_dist, r.dmax);
    if (r.width != close_width(env, want.step) || r.height != close_height(env, want.step) ||
        r.offset != want.set.offset || r.eye_x != want.set.eye_x ||
        r.eye_dist != want.set.eye_dist || r.dmax != want.set.dmax) {
      env.fail("frame %d took another parameter set than the one written for it", frame.ordinal);
    }
  }
  if (env.frames.size() != run.size()) {
    env.fail("%zu input frames started, %zu planned", env.frames.size(), run.size());
  }
}

// The first frame after each run of frames closed early is whole, without
// tuser[1], and equal to the model on both eyes
void check_clean_after(Env& env, const std::map<int, int>& closed) {
  for (size_t f = 1; f < env.frames.size() && f < env.expected.size(); ++f) {
    const InFrame& frame = env.frames[f];
    if (closed.count(frame.plan) || !closed.count(env.frames[f - 1].plan)) {
      continue;
    }
    for (int eye = 0; eye < 2; ++eye) {
      int lines = 0, err = 0, differ = 0;
      for (const EyeLineRec& line : env.sinks[eye].lines) {
        if (line.epoch != frame.epoch || line.frame != frame.ordinal) {
          continue;
        }
        const auto& want = env.expected[f].eye[eye];
        err += line.err ? 1 : 0;
        if (line.line >= static_cast<int>(want.size()) || line.pix != want[line.line].pix) {
          ++differ;
        }
        ++lines;
      }
      std::printf("frame %d after the run: eye%d %d of %d lines, %d with tuser[1], %d differ\n",
                  frame.ordinal, eye, lines, frame.regs.height, err, differ);
      if (lines != frame.regs.height || err || differ) {
        env.fail("frame %d after frames closed early is not whole and equal on eye%d (%d of %d "
                 "lines, %d with tuser[1], %d differ)",
                 frame.ordinal, eye, lines, frame.regs.height, err, differ);
      }
    }
  }
}

// Frames closed early in a row at P with OUT_DELAY 47 P and the prior off,
// every sink ready. Every frame takes its own size and eye settings, written
// while the frame before comes in.
int run_frames(Env& env, const char* name, int period, const std::vector<RunFrame>& run) {
  TestCfg cfg = close_cfg(run[0].step.width, period);
  cfg.height = run[0].step.height;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  apply_set(&cfg.regs, run[0].set);
  env.program(cfg);
  std::printf("P %d, OUT_DELAY %d (47 P), prior off\n", cfg.period, cfg.out_delay);
  env.per_frame_width = true;
  env.records_in_order = true;

  std::vector<CloseStep> steps;
  for (const RunFrame& frame : run) {
    steps.push_back(frame.step);
  }
  const std::map<int, int> closed = plan_closes(env, steps);
  if (env.plans.size() != run.size()) {
    env.fail("%zu of %zu frames planned", env.plans.size(), run.size());
    return env.finish(name);
  }
  write_sets(env, run);

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  check_sets(env, run);
  env.check_latency(cfg, false);
  check_exact_delay(env);
  const char* const names[2] = {"eye0", "eye1"};
  const std::vector<EyeLineRec>* const lines[2] = {&env.sinks[0].lines, &env.sinks[1].lines};
  const size_t late = check_close_lines(env, names, lines, closed, is_late);
  size_t late_want = 0;
  for (const auto& entry : closed) {
    late_want += entry.second < 16 ? static_cast<size_t>(entry.second) : 0;
  }
  if (late != late_want) {
    env.fail("%zu late lines per eye, the frames of fewer than 16 lines have %zu", late, late_want);
  }
  if (env.stopped) {
    std::printf("counters not checked, because the run stopped early\n");
  } else {
    check_close_counters(env, steps, late);
  }
  env.compare_frames();
  check_clean_after(env, closed);
  return env.finish(name);
}

// 64 x 48 closed in the slot of line 30, 32 x 32 closed after 4 lines, then
// whole 96 x 32 and 64 x 32 frames
int test_cut_tiny_sizes(Env& env) {
  return run_frames(env, "cut_tiny_sizes", 310,
                    {frame_of(missing_lines(30, true), 64, 48, 0, 0, 64, 32),
                     frame_of(missing_lines(4, true), 32, 32, 2, 40, 96, 12),
                     frame_of(whole_frame(), 96, 32, -2, -64, 128, 48),
                     frame_of(whole_frame(), 64, 32, 1, 96, 32, 24)});
}

// As above, with the second frame cut by a tuser[0] after pixel 20 of its
// line 16, so that it keeps 17 lines and one block-row
int test_cut_long_sizes(Env& env) {
  return run_frames(env, "cut_long_sizes", 310,
                    {frame_of(missing_lines(30, true), 64, 48, 0, 0, 64, 32),
                     frame_of(sof_mid_line(17, 20), 32, 32, 2, 40, 96, 12),
                     frame_of(whole_frame(), 96, 32, -2, -64, 128, 48),
                     frame_of(whole_frame(), 64, 48, 1, 96, 32, 24)});
}

// 64 x 48 closed after 30 lines, seven frames of one to three lines closed
// by the next tuser[0], three of them in mid-line, a 64 x 32 frame closed
// after 20 lines and two whole frames, a new set at every frame
int test_cut_burst(Env& env) {
  return run_frames(env, "cut_burst", 310,
                    {frame_of(missing_lines(30, true), 64, 48, 0, 0, 64, 32),
                     frame_of(missing_lines(2, true), 32, 32, 1, 16, 80, 10),
                     frame_of(sof_mid_line(1, 40), 64, 32, -1, -32, 48, 20),
                     frame_of(missing_lines(3, true), 96, 48, 2, 64, 112, 40),
                     frame_of(sof_mid_line(2, 50), 64, 48, -2, -80, 24, 16),
                     frame_of(missing_lines(1, true), 32, 16, 3, 8, 144, 8),
                     frame_of(sof_mid_line(3, 30), 32, 32, 0, 120, 60, 14),
                     frame_of(missing_lines(2, true), 64, 32, -3, -16, 200, 36),
                     frame_of(missing_lines(20, true), 64, 32, 1, 48, 72, 28),
                     frame_of(whole_frame(), 96, 32, -1, -40, 100, 44),
                     frame_of(whole_frame(), 64, 48, 2, 24, 56, 30)});
}

// Seeded sequences of whole frames and frames closed early at a random line,
// in mid-line now and then, each of a random size and eye settings, every
// sequence ending with two whole frames
int test_cut_random(Env& env) {
  const int period = 420;
  const int widths[] = {32, 64, 96, 128};
  const int heights[] = {16, 32, 48};
  const unsigned seeds[] = {7, 19, 31, 43, 57};
  std::vector<RunFrame> run;
  for (unsigned seed : seeds) {
    std::mt19937 rng(seed);
    auto pick = [&](int low, int high) {
      return std::uniform_int_distribution<int>(low, high)(rng);
    };
    const int frames = pick(6, 10);
    for (int f = 0; f < frames + 2; ++f) {
      const int width = widths[pick(0, 3)];
      const int height = heights[pick(0, 2)];
      CloseStep step = whole_frame();
      if (f < frames && pick(0, 3) != 0) {
        const int lines = pick(0, 2) == 0 ? pick(1, std::min(15, height - 1)) : pick(1, height - 1);
        step = pick(0, 2) == 0 ? sof_mid_line(lines, pick(std::max(24, width - 64), width - 1))
                               : missing_lines(lines, true);
        // A one-line frame cut in mid-line right after another cut in
        // mid-line would start its successor while the first cut line is
        // still being completed, so it is closed at its line end instead
        if (step.pixels >= 0 && lines == 1 && !run.empty() && f > 0 &&
            run.back().step.pixels >= 0) {
          step = missing_lines(1, true);
        }
      }
      run.push_back(frame_of(step, width, height, pick(-4, 4), pick(-160, 160), pick(0, 256),
                             pick(4, std::min(63, width - 8))));
    }
  }
  std::printf("%zu frames in %zu sequences (seeds 7, 19, 31, 43 and 57)\n", run.size(),
              sizeof seeds / sizeof seeds[0]);
  return run_frames(env, "cut_random", period, run);
}

const TestRegistrar reg_cut_tiny_sizes(
    "cut_tiny_sizes", test_cut_tiny_sizes,
    "64 x 48 closed after 30 lines, 32 x 32 after 4, then 96 x 32 and 64 x 32 whole, all at "
    "once and each with its own eye settings");
const TestRegistrar reg_cut_long_sizes(
    "cut_long_sizes", test_cut_long_sizes,
    "64 x 48 closed after 30 lines, 32 x 32 cut by a mid-line tuser[0] in line 16, then 96 x 32 "
    "and 64 x 48 whole, each with its own eye settings");
const TestRegistrar reg_cut_burst(
    "cut_burst", test_cut_burst,
    "a frame closed after 30 lines, seven frames of one to three lines, one closed after 20 "
    "lines and two whole frames, a new size or eye set at every frame");
const TestRegistrar reg_cut_random(
    "cut_random", test_cut_random,
    "five seeded sequences of whole frames and frames closed early at random lines, random "
    "sizes and eye settings per frame");

}  // namespace

#endif

}  // namespace tb
