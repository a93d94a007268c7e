// Full-size run of csd_top (make top-full and make top-full-height): W 1920 at
// the 3,148-cycle line period, FRAME_H 128 or +height=N, OUT_DELAY at the
// minimum of 46 line periods, scenes of dv/tests/cases/scenes_full.json.
// Registered in the full-size build only.

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_extra.h"
#include "verilated.h"

namespace tb {

#ifdef CSD_TB_FULL

namespace {

constexpr int kResetCycles = 16;
constexpr int kFullW = 1920;
constexpr int kFullH = 128;     // eight block-rows
constexpr int kFullP = 3148;    // line period of design.rst's schedule
constexpr int kFullGap = 52;    // frame period H + 46 + 4 = 178 lines at least
constexpr int kLeastGap = 50;   // 46 + 4, the least the frame period allows

int test_full(Env& env) {
  const auto wall0 = std::chrono::steady_clock::now();
  TestCfg cfg;
  cfg.width = kFullW;
  // +height=N for taller frames, up to H_MAX (1440 at full size)
  cfg.height = std::atoi(plusarg(env, "height", std::to_string(kFullH)).c_str());
  if (cfg.height < 16 || cfg.height > kBuildH || cfg.height % 16) {
    env.fail("+height=%d is not a multiple of 16 from 16 to %d", cfg.height, kBuildH);
    return env.finish("full");
  }
  // +period=N for another line period (at least 3,086 at full size)
  cfg.period = std::atoi(plusarg(env, "period", std::to_string(kFullP)).c_str());
  cfg.out_delay = 46 * cfg.period;
  // +gap=N idle line periods after each frame, at least 46 + 4 (kLeastGap)
  cfg.gap_lines = std::atoi(plusarg(env, "gap", std::to_string(kFullGap)).c_str());
  if (cfg.gap_lines < kLeastGap) {
    env.fail("+gap=%d is below the least frame blanking of %d lines", cfg.gap_lines, kLeastGap);
    return env.finish("full");
  }
  cfg.prior_en = true;
  // Scenes in turn, each for a number of frames; a new OFFSET between two
  // scenes leaves the first frame of the next one without a prior
  std::vector<std::string> names;
  {
    const std::string list = plusarg(env, "scenes", "full_bars,full_bars_neg");
    size_t from = 0;
    while (from <= list.size()) {
      const size_t comma = std::min(list.find(',', from), list.size());
      if (comma > from) {
        names.push_back(list.substr(from, comma - from));
      }
      from = comma + 1;
    }
  }
  const int frame_count = std::max(2, std::atoi(plusarg(env, "frames", "2").c_str()));
  const int skew = std::atoi(plusarg(env, "skew", "24").c_str());

  env.cfg = cfg;
  env.reset_all(kResetCycles);
  std::vector<const csd::Scene*> scenes;
  for (const std::string& name : names) {
    const csd::Scene* scene =
        load_scene_config(env, "dv/tests/cases/scenes_full.json", name, cfg.width, cfg.height);
    if (!scene) {
      return env.finish("full");
    }
    if (scene->d_max != kBuildD) {
      env.fail("scene %s made for d_max %d, the build has %d", name.c_str(), scene->d_max,
               kBuildD);
    }
    scenes.push_back(scene);
  }
  if (scenes.empty()) {
    env.fail("no scene given");
    return env.finish("full");
  }
  cfg.regs = scenes[0]->regs;
  env.program(cfg);
  const int delay_max = 50 * cfg.period - cfg.width - 64;
  for (size_t i = 0; i < scenes.size(); ++i) {
    const csd::Regs& r = scenes[i]->regs;
    std::printf("full size: W %d, FRAME_H %d, P %d, OUT_DELAY %d (46 P; OUT_DELAY_MAX %d), "
                "%d frames of %s: OFFSET %d, DMAX %d, EYE_X %d, EYE_DIST %d; skew %d, gap %d lines\n",
                cfg.width, cfg.height, cfg.period, cfg.out_delay, delay_max, frame_count,
                names[i].c_str(), r.offset, r.dmax, r.eye_x, r.eye_dist, skew, cfg.gap_lines);
  }
  expect_reg_value(env, "FRAME_W", REG_FRAME_W, cfg.width);
  expect_reg_value(env, "FRAME_H", REG_FRAME_H, cfg.height);
  expect_reg_value(env, "OUT_DELAY", REG_OUT_DELAY, cfg.out_delay);
  expect_reg_value(env, "DMAX", REG_DMAX, cfg.regs.dmax);

  std::vector<int> first_plan;
  for (const csd::Scene* scene : scenes) {
    for (int f = 0; f < frame_count; ++f) {
      FramePlan plan;
      const size_t n = scene->frames.size();
      plan.image = &scene->frames[f % n];
      plan.truth = &scene->truth[f % n];
      plan.gap_lines = cfg.gap_lines;
      plan.skew = skew;
      const int index = env.plan_frame(plan);
      if (f == 0) {
        first_plan.push_back(index);
      }
    }
  }

  // Measured period and delay limit, once a few lines have entered
  const uint64_t probe = env.plans[0].start + 6ull * cfg.period;
  env.run_until([&]() { return env.cycle >= probe; }, probe + 1, "line 6 of frame 0");
  if (!env.stopped) {
    expect_reg_value(env, "LINE_PERIOD", REG_LINE_PERIOD, cfg.period);
    expect_reg_value(env, "OUT_DELAY_MAX", REG_OUT_DELAY_MAX, delay_max);
    const uint32_t status = env.apb_read(REG_STATUS);
    if (status & 1) {
      env.fail("STATUS.DELAY_OVER set with OUT_DELAY %d at the minimum", cfg.out_delay);
    }
  }

  // The next scene's registers, written in the gap before its first frame
  for (size_t i = 1; i < scenes.size() && !env.stopped; ++i) {
    const uint64_t when = env.plans[first_plan[i]].start - 8ull * cfg.period;
    env.run_until([&]() { return env.cycle >= when; }, when - env.cycle + 1, "a frame gap");
    const csd::Regs& r = scenes[i]->regs;
    env.apb_write(REG_OFFSET, static_cast<uint32_t>(r.offset) & 0x1FF);
    env.apb_write(REG_EYE_X, static_cast<uint32_t>(r.eye_x) & 0xFFFF);
    env.apb_write(REG_EYE_DIST, r.eye_dist);
    env.apb_write(REG_DMAX, r.dmax);
  }
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  const auto wall1 = std::chrono::steady_clock::now();
  const double sim_seconds = std::chrono::duration<double>(wall1 - wall0).count();

  env.check_latency(cfg, true);
  env.check_counters(true);
  // Eye lines: exactly H per frame and eye, none black with tuser[1]
  for (int eye = 0; eye < 2; ++eye) {
    for (const InFrame& frame : env.frames) {
      int lines = 0, flagged = 0;
      for (const EyeLineRec& line : env.sinks[eye].lines) {
        if (line.epoch == frame.epoch && line.frame == frame.ordinal) {
          ++lines;
          flagged += line.err ? 1 : 0;
        }
      }
      if (lines != cfg.height || flagged) {
        env.fail("eye%d frame %d.%d: %d lines (%d expected), %d with tuser[1]", eye, frame.epoch,
                 frame.ordinal, lines, cfg.height, flagged);
      }
    }
  }
  env.compare_frames();
  env.check_prior_memory();
  report_schedule(env, cfg.period);
  for (size_t f = 0; f < env.expected.size(); ++f) {
    const csd::FrameResult& res = env.expected[f];
    std::printf("load of frame %zu (model): prior %s, g_search %d g_keep %d, l_search %d l_keep %d, "
                "two-window searches %d\n",
                f, res.detail.prior_used ? "used" : "none", res.stats.g_search, res.stats.g_keep,
                res.stats.l_search, res.stats.l_keep, res.detail.split_windows);
  }
  env.check_accuracy(false);
  const double total = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall0).count();
  std::printf("run time: %.1f s simulation (%llu cycles, %.0f cycles/s), %.1f s in all\n",
              sim_seconds, static_cast<unsigned long long>(env.cycle), env.cycle / sim_seconds,
              total);
  return env.finish("full");
}

const TestRegistrar reg_full("full",
                             test_full,
                             "full size: W 1920, FRAME_H 128 (+height=N), P 3148, OUT_DELAY 46 P, "
                             "depth bars up to d 255 with OFFSET +16 and -24");

}  // namespace

#endif  // CSD_TB_FULL

}  // namespace tb
