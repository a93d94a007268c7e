// Frames cut short or closed early on csd_top

#include <cstdint>
#include <cstdio>
#include <map>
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

int test_cut_short(Env& env) {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  cfg.prior_en = true;

  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish("cut_short");
  }
  cfg.regs = scene->regs;
  env.program(cfg);

  // Whole, then each cut followed by a whole frame, and one more whole frame
  // that takes its prior from a whole frame again
  std::map<int, int> cut_of_plan;
  int image = 0;
  auto whole = [&]() {
    FramePlan plan;
    plan.image = &scene->frames[image++ % scene->frames.size()];
    plan.gap_lines = cfg.gap_lines;
    env.plan_frame(plan);
  };
  whole();
  for (int lines : cut_lengths()) {
    FramePlan plan;
    plan.image = &scene->frames[image++ % scene->frames.size()];
    plan.lines_sent = lines;
    plan.gap_lines = cfg.gap_lines + cfg.height - lines;
    plan.late_lines_ok = true;
    cut_of_plan[env.plan_frame(plan)] = lines;
    whole();
  }
  whole();

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  // Every eye line exactly OUT_DELAY after its camera line
  for (int eye = 0; eye < 2; ++eye) {
    int off_time = 0;
    for (const EyeLineRec& line : env.sinks[eye].lines) {
      for (const InFrame& frame : env.frames) {
        if (frame.epoch != line.epoch || frame.ordinal != line.frame ||
            line.line >= static_cast<int>(frame.line_ts.size())) {
          continue;
        }
        const int64_t offset = static_cast<int64_t>(line.present) -
                               static_cast<int64_t>(frame.line_ts[line.line]) - frame.out_delay;
        if (offset != 0 && off_time++ < 4) {
          std::printf("  eye%d frame %d line %d presented %+lld cycles from OUT_DELAY\n", eye,
                      line.frame, line.line, static_cast<long long>(offset));
        }
      }
    }
    if (off_time) {
      env.fail("eye%d: %d lines not presented exactly OUT_DELAY after their camera line", eye,
               off_time);
    }
  }
  env.check_latency(cfg, true);

  const auto late0 = check_cut_lines(env, "eye0", env.sinks[0].lines, cut_of_plan, is_late);
  const auto late1 = check_cut_lines(env, "eye1", env.sinks[1].lines, cut_of_plan, is_late);
  if (late0 != late1) {
    env.fail("eye0 and eye1 have different late lines (%zu and %zu)", late0.size(), late1.size());
  }
  check_cut_counters(env, late0.size());

  env.compare_frames();
  return env.finish("cut_short");
}

// Frames closed early and followed closely by the next, every sink ready.
// Every line leaves at its release time, equal to the model, and only frames
// without a complete block-row send late lines.
int run_close(Env& env, const char* name, int width, int period,
              const std::vector<CloseStep>& steps, int height = 32) {
  TestCfg cfg = close_cfg(width, period);
  cfg.height = height;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  std::printf("W %d, H %d, P %d, OUT_DELAY %d (47 P), prior off\n", cfg.width, cfg.height,
              cfg.period, cfg.out_delay);
  env.per_frame_width = true;
  const std::map<int, int> closed = plan_closes(env, steps);
  write_close_sizes(env, steps, [&](uint64_t until) {
    while (env.cycle < until && !env.stopped) {
      env.tick();
    }
  });

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  // A line after a tuser[0] in mid-line may wait for the cut line to leave
  env.check_latency(cfg, false);
  check_exact_delay(env);
  const char* const names[2] = {"eye0", "eye1"};
  const std::vector<EyeLineRec>* const lines[2] = {&env.sinks[0].lines, &env.sinks[1].lines};
  const size_t late = check_close_lines(env, names, lines, closed, is_late);
  if (env.stopped) {
    std::printf("counters not checked, because the run stopped early\n");
  } else {
    check_close_counters(env, steps, late);
  }
  env.compare_frames();
  return env.finish(name);
}

// At the least line period of W 64, a frame closed by missing lines and
// frames cut by a tuser[0] in mid-line, each followed at once by a whole frame
int test_cut_min_period(Env& env) {
  return run_close(env, "cut_min_period", 64, 206,
                   {missing_lines(17, true), whole_frame(), sof_mid_line(19, 54), whole_frame(),
                    sof_mid_line(23, 54), whole_frame(), sof_mid_line(27, 54), whole_frame(),
                    sof_mid_line(31, 54), whole_frame()});
}

// Two frames closed by missing lines in a row, the second one below and at or
// above one block-row, then a whole frame, all at once
int test_cut_twice(Env& env) {
  return run_close(env, "cut_twice", 64, 300,
                   {missing_lines(30, true), missing_lines(4, true), whole_frame(),
                    missing_lines(20, true), missing_lines(2, true), whole_frame(),
                    missing_lines(20, true), missing_lines(18, true), whole_frame()});
}

// A 64 x 48 frame closed after 46 lines, then a 64 x 32 frame cut by a
// tuser[0] in its line 17 and a whole 32 x 16 frame, all at once, and a whole
// 64 x 32 frame. Each frame's size is written while the frame before comes in.
int test_cut_twice_sizes(Env& env) {
  return run_close(env, "cut_twice_sizes", 64, 300,
                   {missing_lines(46, true), sized(sof_mid_line(18, 40), 64, 32),
                    sized(whole_frame(), 32, 16), sized(whole_frame(), 64, 32)},
                   48);
}

// Frames that stop after 17, 24 and 31 lines, the next frame at its usual time
int test_cut_stop(Env& env) {
  return run_close(env, "cut_stop", 64, 300,
                   {missing_lines(17, false), whole_frame(), missing_lines(24, false),
                    whole_frame(), missing_lines(31, false), whole_frame()});
}

// A tuser[0] in mid-line of lines 17, 23 and 30 at W 96, the next frame whole
int test_cut_mid_line(Env& env) {
  return run_close(env, "cut_mid_line", 96, 310,
                   {sof_mid_line(18, 43), whole_frame(), sof_mid_line(24, 70), whole_frame(),
                    sof_mid_line(31, 94), whole_frame()});
}

const TestRegistrar reg_cut_min_period(
    "cut_min_period", test_cut_min_period,
    "W 64 at P 206: cut after 17 lines and by a mid-line tuser[0] after 19, 23, 27 and 31 lines, "
    "each followed at once by a whole frame");
const TestRegistrar reg_cut_twice(
    "cut_twice", test_cut_twice,
    "two frames closed by missing lines in a row (30 and 4, 20 and 2, 20 and 18 lines), then a "
    "whole frame, all at once");
const TestRegistrar reg_cut_twice_sizes(
    "cut_twice_sizes", test_cut_twice_sizes,
    "64 x 48 closed after 46 lines, 64 x 32 cut by a mid-line tuser[0] in line 17, then 32 x 16 "
    "and 64 x 32 whole, the first three at once");
const TestRegistrar reg_cut_stop("cut_stop", test_cut_stop,
                                 "frames that stop after 17, 24 and 31 lines, the next frame at "
                                 "its usual time");
const TestRegistrar reg_cut_mid_line("cut_mid_line", test_cut_mid_line,
                                     "W 96 at P 310: tuser[0] in mid-line of lines 17, 23 and 30, "
                                     "the next frame whole");
const TestRegistrar reg_cut_short("cut_short", test_cut_short,
                                  "frames cut after 16, 17, 31, 5 and 15 lines with the prior on");

}  // namespace

#endif

}  // namespace tb
