// Frames cut short by missing lines on csd_top, each followed by a whole frame

#include <cstdio>
#include <map>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_cut.h"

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

const TestRegistrar reg_cut_short("cut_short", test_cut_short,
                                  "frames cut after 16, 17, 31, 5 and 15 lines with the prior on");

}  // namespace

#endif

}  // namespace tb
