// One eye held off for six line periods while the other eye's sink stays
// ready, then the other way round. The ready eye must keep every line exactly
// OUT_DELAY after its camera line, and the held eye ends that frame early as
// interface.rst describes under output backpressure.

#include <cstdio>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_stall.h"

namespace tb {

#ifndef CSD_TB_FULL

namespace {

constexpr int kResetCycles = 16;
constexpr int kStallPeriods = 6;
constexpr int kEndStallPeriods = 3;

bool run_to_line(Env& env, int plan, int line) {
  const uint64_t when = env.plans[plan].start + static_cast<uint64_t>(line) * env.cfg.period;
  if (when > env.cycle) {
    env.run_until([&]() { return env.cycle >= when; }, when - env.cycle + 1,
                  "a point in the frame");
  }
  return !env.stopped;
}

int test_eye_stall(Env& env) {
  // Test build timing of the other tests. OUT_DELAY 48 P is below 48 P plus
  // the eye's lead, so the Y/C ring keeps every camera line an eye within its
  // window still renders.
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  constexpr int kLead = kBuildD / 2 + 160;

  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish("eye_stall");
  }
  cfg.regs = scene->regs;
  cfg.prior_en = cfg.prior_en || scene->regs.prior_en;
  env.program(cfg);
  // The frame after each stalled one shows where that one ends. check_stall, not
  // compare_frames, judges the eye lines.
  env.frames_may_end_early = true;
  env.stall_checked[0] = true;
  env.stall_checked[1] = true;
  env.watchdog_extra_periods = cfg.height + cfg.gap_lines;
  int plan_index[4] = {0, 0, 0, 0};
  for (int f = 0; f < 4; ++f) {
    FramePlan plan;
    const size_t n = scene->frames.size();
    plan.image = &scene->frames[f % n];
    plan.truth = static_cast<size_t>(f) % n < scene->truth.size() ? &scene->truth[f % n] : nullptr;
    plan.gap_lines = cfg.gap_lines;
    plan_index[f] = env.plan_frame(plan);
  }

  // Each stall starts at the release time of line 12 of its frame
  env.sinks[0].ready_always = false;
  env.sinks[1].ready_always = false;
  for (int eye = 0; eye < 2; ++eye) {
    if (!run_to_line(env, plan_index[eye], 60)) {
      env.compare_frames();
      return env.finish("eye_stall");
    }
    env.sinks[eye].ready_percent = 0;
    env.run(kStallPeriods * cfg.period);
    env.sinks[eye].ready_percent = 100;
  }

  // Eye 0 again at the end of the third frame, for three line periods from
  // the release time of line 61. Line 61 is next needed at the check of line
  // 0 of the fourth frame, so lines 61 to 63 leave late but whole.
  if (!run_to_line(env, plan_index[2], 61 + 48)) {
    env.compare_frames();
    return env.finish("eye_stall");
  }
  env.sinks[0].ready_percent = 0;
  env.run(kEndStallPeriods * cfg.period);
  env.sinks[0].ready_percent = 100;

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, false);
  env.compare_frames();

  // Both eyes line by line against the model
  int overruns = 0;
  for (int eye = 0; eye < 2; ++eye) {
    StallStream stream;
    stream.stream = eye;
    stream.name = eye == 0 ? "eye0" : "eye1";
    stream.lines = &env.sinks[eye].lines;
    stream.lead = kLead;
    stream.check_ahead = cfg.width + 64;
    stream.lost_beat = kBlack;
    auto line_of = [&, eye](int f, int y, std::vector<uint32_t>* beats, bool* err) {
      if (f >= static_cast<int>(env.expected.size()) || !env.frames[f].compare ||
          y >= static_cast<int>(env.expected[f].eye[eye].size())) {
        return false;
      }
      *beats = env.expected[f].eye[eye][y].pix;
      *err = env.expected[f].eye[eye][y].err;
      return true;
    };
    overruns += check_stall(env, stream, line_of);
  }
  check_stall_counters(env, overruns);
  return env.finish("eye_stall");
}

const TestRegistrar reg_eye_stall(
    "eye_stall", test_eye_stall,
    "each eye stopped for six line periods while the other's sink is ready");

}  // namespace

#endif  // CSD_TB_FULL

}  // namespace tb
