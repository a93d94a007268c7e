// OUT_DELAY at the specification's minimum of 46 line periods and at its
// maximum of 50 P - W - 64, test build: every eye line of every frame must
// leave exactly OUT_DELAY cycles after its camera line with the sinks always
// ready, with no late line, no overrun and bit-exact.

#include <algorithm>
#include <cstdio>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_extra.h"

namespace tb {

#ifndef CSD_TB_FULL

namespace {

constexpr int kResetCycles = 16;

int run_delay(Env& env, const char* name, bool at_max) {
  // The largest frame of the test build at the specification's minimum line
  // period for it, max(W + 64, ceil(90 W / (7 LANES))) = 823 cycles, with the
  // depth edge that makes csd_lmatch search two windows. +period=832 runs it
  // at the period of the other tests at this size.
  TestCfg cfg;
  cfg.width = 256;
  cfg.height = 128;
  const int min_period = std::max(cfg.width + 64, (90 * cfg.width + 7 * kBuildLanes - 1) / (7 * kBuildLanes));
  cfg.period = std::atoi(plusarg(env, "period", std::to_string(min_period)).c_str());
  cfg.out_delay = at_max ? 50 * cfg.period - cfg.width - 64 : 46 * cfg.period;
  cfg.gap_lines = 56;  // frame period H + 50 + 4 = 182 lines at least
  cfg.prior_en = true;
  const int frame_count = 3;
  const std::string scene_name = plusarg(env, "scene", "depth_edge_wide");

  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene(scene_name, cfg.width, cfg.height);
  if (!scene) {
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  expect_reg_value(env, "OUT_DELAY", REG_OUT_DELAY, cfg.out_delay);
  std::printf("W %d, H %d, P %d, OUT_DELAY %d (%s), %d frames of %s with the prior\n", cfg.width,
              cfg.height, cfg.period, cfg.out_delay, at_max ? "50 P - W - 64" : "46 P", frame_count,
              scene_name.c_str());
  for (int f = 0; f < frame_count; ++f) {
    FramePlan plan;
    const size_t n = scene->frames.size();
    plan.image = &scene->frames[f % n];
    plan.truth = &scene->truth[f % n];
    plan.gap_lines = cfg.gap_lines;
    plan.skew = f == 1 ? 50 : 0;
    env.plan_frame(plan);
  }
  const uint64_t probe = env.plans[0].start + 6ull * cfg.period;
  env.run_until([&]() { return env.cycle >= probe; }, probe + 1, "line 6 of frame 0");
  if (!env.stopped && (env.apb_read(REG_STATUS) & 1)) {
    env.fail("STATUS.DELAY_OVER set with OUT_DELAY at %d", cfg.out_delay);
  }
  if (!env.stopped && at_max) {
    const uint32_t limit = env.apb_read(REG_OUT_DELAY_MAX);
    if (limit != static_cast<uint32_t>(cfg.out_delay)) {
      env.fail("OUT_DELAY_MAX reads %u, expected %d", limit, cfg.out_delay);
    }
  }
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  // Every line of every frame, exactly
  for (int eye = 0; eye < 2; ++eye) {
    int exact = 0, off = 0;
    for (const InFrame& frame : env.frames) {
      int lines = 0;
      for (const EyeLineRec& line : env.sinks[eye].lines) {
        if (line.epoch != frame.epoch || line.frame != frame.ordinal) {
          continue;
        }
        ++lines;
        if (line.line >= static_cast<int>(frame.line_ts.size())) {
          continue;
        }
        const int64_t latency = static_cast<int64_t>(line.present) -
                                static_cast<int64_t>(frame.line_ts[line.line]);
        if (latency == frame.out_delay && !line.err) {
          ++exact;
          continue;
        }
        if (off++ < 6) {
          env.fail("eye%d frame %d.%d line %d: first pixel presented %lld cycles after its camera "
                   "line (OUT_DELAY %d)%s",
                   eye, frame.epoch, frame.ordinal, line.line, static_cast<long long>(latency),
                   frame.out_delay, line.err ? ", tuser[1] set" : "");
        }
      }
      if (lines != cfg.height) {
        env.fail("eye%d frame %d.%d: %d lines out of %d", eye, frame.epoch, frame.ordinal, lines,
                 cfg.height);
      }
    }
    std::printf("eye%d: %d lines exactly OUT_DELAY after their camera line, %d not\n", eye, exact,
                off);
    if (off > 6) {
      env.fail("eye%d: %d lines in all not exactly OUT_DELAY after their camera line", eye, off);
    }
  }
  env.check_latency(cfg, true);
  env.check_counters(true);
  env.compare_frames();
  env.check_prior_memory();
  report_schedule(env, cfg.period);
  return env.finish(name);
}

int test_min_delay(Env& env) { return run_delay(env, "min_delay", false); }
int test_max_delay(Env& env) { return run_delay(env, "max_delay", true); }

const TestRegistrar reg_min_delay("min_delay", test_min_delay,
                                  "OUT_DELAY 46 P at the minimum P, every eye line exactly on time");
const TestRegistrar reg_max_delay("max_delay", test_max_delay,
                                  "OUT_DELAY 50 P - W - 64 at the minimum P, every eye line exactly on time");

}  // namespace

#endif  // CSD_TB_FULL

}  // namespace tb
