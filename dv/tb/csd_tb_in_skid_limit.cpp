// A frame cut by the next tuser[0] 50 to 64 pixels before the end of a line, on both tops

#include <algorithm>
#include <cstdio>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#ifdef CSD_TB_DEPTH
#include "csd_tb_depth.h"
#else
#include "csd_tb_extra.h"
#endif

namespace tb {

#if defined(CSD_TB_DEPTH) || (!defined(CSD_TB_FULL) && !defined(CSD_TB_LAYOUT))

namespace {

constexpr int kResetCycles = 16;

#ifdef CSD_TB_DEPTH
using Outputs = Depth;
#else
struct Outputs {};
#endif

struct Cut {
  int line;
  int pixel;  // tuser[0] of the next frame comes where this pixel would
};

// Lines of each stream presented within the release times of a frame's lines
int lines_in(const std::vector<EyeLineRec>& lines, uint64_t first, uint64_t last) {
  int count = 0;
  for (const EyeLineRec& rec : lines) {
    count += rec.present >= first && rec.present <= last;
  }
  return count;
}

// After a whole frame, frames cut in line 20, 16, 22 and 29 by the next
// frame's tuser[0] where pixel 78, 64, 66 and 68 would come, each followed
// by a whole frame. The cut line lacks tlast and is completed with black,
// 50 to 64 pixels, which is within the skids, so every next frame must start
// at its tuser[0] and leave whole at its release times, with no overrun. The
// first cut, 50 pixels short, is the control. W 128, H 32, the build's least
// line period, OUT_DELAY 47 P, no skew.
int run_skid_limit(Env& env, Outputs* outputs, const char* name) {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 32;
  cfg.period = std::max(cfg.width + 64, (90 * cfg.width + 7 * kBuildLanes - 1) / (7 * kBuildLanes));
  cfg.out_delay = 47 * cfg.period;
  cfg.gap_lines = cfg.out_delay / cfg.period + 4;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  env.dram.max_latency = 400;

  // A dropped frame would shift the harness's frame numbers, so the run goes
  // on past it and the frames are also judged by their release times
  env.frames_may_end_early = true;
  env.watchdog_extra_periods = 6 * (cfg.height + cfg.gap_lines);

  const std::vector<Cut> cuts = {{20, 78}, {16, 64}, {22, 66}, {29, 68}};
  std::vector<int> cut_plans, after;
  int image = 0;
  auto whole = [&]() {
    FramePlan plan;
    plan.image = &scene->frames[image++ % scene->frames.size()];
    plan.gap_lines = cfg.gap_lines;
    return env.plan_frame(plan);
  };
  whole();
  for (const Cut& cut : cuts) {
    FramePlan plan;
    plan.image = &scene->frames[image++ % scene->frames.size()];
    plan.lines_sent = cut.line + 1;
    plan.faults[cut.line] = {Fault::short_line, cut.pixel};
    plan.open_lines.insert(cut.line);
    plan.restart_after = cut.pixel;
    plan.late_lines_ok = true;
    cut_plans.push_back(env.plan_frame(plan));
    after.push_back(whole());
  }
  for (const Cut& cut : cuts) {
    std::printf("frame cut in line %d by the next tuser[0] at pixel %d, %d pixels missing\n",
                cut.line, cut.pixel, cfg.width - cut.pixel);
  }

  // Frames started and overruns across each cut, so that every cut is judged
  // on its own even when an earlier one went wrong
  auto run_to = [&](uint64_t at) {
    while (env.cycle < at && !env.stopped) {
#ifdef CSD_TB_DEPTH
      outputs->take_due();
#endif
      env.tick();
    }
  };
  for (size_t k = 0; k < cuts.size(); ++k) {
    run_to(env.plans[cut_plans[k]].start - cfg.period);
    const uint32_t frames_before = env.apb_read(REG_FRAME_COUNT);
    const uint32_t overruns_before = env.apb_read(REG_CNT_OVERRUN);
    run_to(env.plans[after[k]].start + 2ull * cfg.period);
    const uint32_t started = env.apb_read(REG_FRAME_COUNT) - frames_before;
    const uint32_t overruns = env.apb_read(REG_CNT_OVERRUN) - overruns_before;
    std::printf("cut %d pixels short in line %d: %u frames started (2 expected), %u overruns (0 "
                "expected)\n",
                cfg.width - cuts[k].pixel, cuts[k].line, started, overruns);
    if (started != 2 || overruns != 0) {
      env.fail("cut %d pixels short in line %d: %u frames started and %u overruns, expected 2 "
               "and 0",
               cfg.width - cuts[k].pixel, cuts[k].line, started, overruns);
    }
  }

#ifdef CSD_TB_DEPTH
  outputs->stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  const std::vector<EyeLineRec>* streams[2] = {&outputs->sinks[DS_DISP].lines,
                                               &outputs->sinks[DS_CMD].lines};
  const char* names[2] = {"disp", "cmd"};
#else
  (void)outputs;
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  const std::vector<EyeLineRec>* streams[2] = {&env.sinks[0].lines, &env.sinks[1].lines};
  const char* names[2] = {"eye0", "eye1"};
#endif
  env.run(64);

  // The frame after each cut, by its release times
  for (size_t k = 0; k < cuts.size(); ++k) {
    const FramePlan& plan = env.plans[after[k]];
    const uint64_t first = plan.start + cfg.out_delay;
    const uint64_t last = first + static_cast<uint64_t>(cfg.height - 1) * cfg.period;
    for (int s = 0; s < 2; ++s) {
      const int got = lines_in(*streams[s], first, last);
      std::printf("%s: %d lines of the frame after the cut %d pixels short presented at their "
                  "release times (%d expected)\n",
                  names[s], got, cfg.width - cuts[k].pixel, cfg.height);
      if (got != cfg.height) {
        env.fail("%s: the frame after the cut %d pixels short sent %d lines at its release "
                 "times, expected %d",
                 names[s], cfg.width - cuts[k].pixel, got, cfg.height);
      }
    }
  }

  // Each cut counts its short line on both cameras and the missing lines
  const uint32_t cut_count = static_cast<uint32_t>(cuts.size());
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t frame_count = env.apb_read(REG_FRAME_COUNT);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t frames_want = 1 + 2 * cut_count;
  std::printf("CNT_OVERRUN %u (0 expected), CNT_LINE_ERR %u (%u expected), FRAME_COUNT %u (%u "
              "expected), CNT_LATE_LINE %u\n",
              overrun, line_err, 3 * cut_count, frame_count, frames_want, late);
  if (overrun != 0) {
    env.fail("CNT_OVERRUN reads %u, expected 0", overrun);
  }
  if (line_err != 3 * cut_count) {
    env.fail("CNT_LINE_ERR reads %u, expected %u", line_err, 3 * cut_count);
  }
  if (frame_count != frames_want) {
    env.fail("FRAME_COUNT reads %u, expected %u", frame_count, frames_want);
  }
#ifdef CSD_TB_DEPTH
  outputs->check_latency(cfg, false);
  env.compare_frames();
  outputs->compare();
#else
  env.check_latency(cfg, false);
  check_exact_delay(env);
  env.compare_frames();
#endif
  return env.finish(name);
}

#ifndef CSD_TB_DEPTH
int test_in_sof_skid_limit(Env& env) { return run_skid_limit(env, nullptr, "in_sof_skid_limit"); }

const TestRegistrar in_sof_skid_limit_entry(
    "in_sof_skid_limit", test_in_sof_skid_limit,
    "frames cut by the next tuser[0] 50, 64, 62 and 60 pixels before the end of a line without "
    "tlast, each next frame whole");
#endif

}  // namespace

#ifdef CSD_TB_DEPTH
int test_depth_in_sof_skid_limit(Env& env, Depth& depth) {
  return run_skid_limit(env, &depth, "depth_in_sof_skid_limit");
}
#endif

#endif

}  // namespace tb
