// Set-up shared by the layout-size runs of both tops
#pragma once

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "csd_tb.h"
#include "csd_tb_extra.h"

namespace tb {

#ifdef CSD_TB_LAYOUT

constexpr int kLayoutResetCycles = 16;
constexpr int kLayoutW = 640;
// Least line period, max(W + 64, ceil(90 W / (7 LANES))): 4,115 cycles
constexpr int kLayoutPeriod =
    std::max(kLayoutW + 64, (90 * kLayoutW + 7 * kBuildLanes - 1) / (7 * kBuildLanes));
constexpr int kLayoutH = 80;
constexpr int kLayoutFrames = 2;
constexpr int kLayoutSkew = 24;
constexpr const char* kLayoutScenes = "slanted_planes,occluding_box,offset_pos,plane_dmax,layout_bars";
// Scenes named layout_* come from their own list, the rest from scenes.json
constexpr const char* kLayoutConfig = "dv/tests/cases/scenes_layout.json";

struct LayoutRun {
  TestCfg cfg;
  std::vector<std::string> names;
  std::vector<const csd::Scene*> scenes;
  std::vector<int> first_plan;  // first frame plan of each scene
  int frame_count = kLayoutFrames;
  int skew = kLayoutSkew;
  int delay_max = 0;
};

inline std::vector<std::string> split_names(const std::string& list) {
  std::vector<std::string> names;
  size_t from = 0;
  while (from <= list.size()) {
    const size_t comma = std::min(list.find(',', from), list.size());
    if (comma > from) {
      names.push_back(list.substr(from, comma - from));
    }
    from = comma + 1;
  }
  return names;
}

inline void write_scene_regs(Env& env, const csd::Regs& r) {
  env.apb_write(REG_OFFSET, static_cast<uint32_t>(r.offset) & 0x1FF);
  env.apb_write(REG_EYE_X, static_cast<uint32_t>(r.eye_x) & 0xFFFF);
  env.apb_write(REG_EYE_DIST, r.eye_dist);
  env.apb_write(REG_DMAX, r.dmax);
  env.apb_write(REG_ALPHA, (r.alpha_l << 8) | r.alpha_g);
  env.apb_write(REG_TEX_THRESH, r.tex_thresh);
  env.apb_write(REG_MASK_MIN, r.mask_min);
  env.apb_write(REG_MASK_MAX, r.mask_max);
  env.apb_write(REG_MARGIN,
                (static_cast<uint32_t>(r.margin_l) << 16) | static_cast<uint32_t>(r.margin_g));
}

// Reset, scenes, registers and the frame plans. The sizes come from
// +height, +period, +frames, +skew and +scenes, the defaults above.
inline bool layout_start(Env& env, LayoutRun& run, const char* top) {
  TestCfg& cfg = run.cfg;
  cfg.width = kLayoutW;
  cfg.height = std::atoi(plusarg(env, "height", std::to_string(kLayoutH)).c_str());
  cfg.period = std::atoi(plusarg(env, "period", std::to_string(kLayoutPeriod)).c_str());
  cfg.out_delay = 46 * cfg.period;
  // Frame period H + OUT_DELAY / P + 4 lines, the least the specification allows
  cfg.gap_lines = cfg.out_delay / cfg.period + 4;
  cfg.prior_en = true;
  run.names = split_names(plusarg(env, "scenes", kLayoutScenes));
  run.frame_count = std::max(1, std::atoi(plusarg(env, "frames", std::to_string(kLayoutFrames)).c_str()));
  run.skew = std::atoi(plusarg(env, "skew", std::to_string(kLayoutSkew)).c_str());
  run.delay_max = 50 * cfg.period - cfg.width - 64;

  env.cfg = cfg;
  env.reset_all(kLayoutResetCycles);
  // Reset frame size is W_MAX by H_MAX of the build
  expect_reg_value(env, "FRAME_W", REG_FRAME_W, kBuildW);
  expect_reg_value(env, "FRAME_H", REG_FRAME_H, kBuildH);
  for (const std::string& name : run.names) {
    const csd::Scene* scene = name.compare(0, 7, "layout_") == 0
                                  ? load_scene_config(env, kLayoutConfig, name, cfg.width, cfg.height)
                                  : env.load_scene(name, cfg.width, cfg.height);
    if (!scene) {
      return false;
    }
    if (scene->d_max != kBuildD) {
      env.fail("scene %s made for d_max %d, the build has %d", name.c_str(), scene->d_max, kBuildD);
    }
    run.scenes.push_back(scene);
  }
  if (run.scenes.empty()) {
    env.fail("no scene given");
    return false;
  }
  cfg.regs = run.scenes[0]->regs;
  env.program(cfg);
  write_scene_regs(env, cfg.regs);

  for (size_t i = 0; i < run.scenes.size(); ++i) {
    const csd::Regs& r = run.scenes[i]->regs;
    std::printf("layout size (%s): W %d, FRAME_H %d, P %d, OUT_DELAY %d (46 P; OUT_DELAY_MAX %d), "
                "%d frames of %s: OFFSET %d, DMAX %d, EYE_X %d, EYE_DIST %d; skew %d, gap %d lines\n",
                top, cfg.width, cfg.height, cfg.period, cfg.out_delay, run.delay_max,
                run.frame_count, run.names[i].c_str(), r.offset, r.dmax, r.eye_x, r.eye_dist,
                run.skew, cfg.gap_lines);
  }
  expect_reg_value(env, "FRAME_W", REG_FRAME_W, cfg.width);
  expect_reg_value(env, "FRAME_H", REG_FRAME_H, cfg.height);
  expect_reg_value(env, "OUT_DELAY", REG_OUT_DELAY, cfg.out_delay);

  for (const csd::Scene* scene : run.scenes) {
    for (int f = 0; f < run.frame_count; ++f) {
      FramePlan plan;
      const size_t n = scene->frames.size();
      plan.image = &scene->frames[f % n];
      plan.truth = &scene->truth[f % n];
      plan.gap_lines = cfg.gap_lines;
      plan.skew = run.skew;
      const int index = env.plan_frame(plan);
      if (f == 0) {
        run.first_plan.push_back(index);
      }
    }
  }
  return true;
}

// Runs with step() to a cycle, false when the run stopped on the way
inline bool layout_run_to(Env& env, uint64_t when, const std::function<void()>& step) {
  while (env.cycle < when && !env.stopped) {
    step();
  }
  return !env.stopped;
}

// The measured period and delay limit once a few lines have entered, then
// each later scene's registers in the gap before its first frame
inline void layout_frames(Env& env, LayoutRun& run, const std::function<void()>& step) {
  const TestCfg& cfg = run.cfg;
  if (!layout_run_to(env, env.plans[0].start + 6ull * cfg.period, step)) {
    return;
  }
  expect_reg_value(env, "LINE_PERIOD", REG_LINE_PERIOD, cfg.period);
  expect_reg_value(env, "OUT_DELAY_MAX", REG_OUT_DELAY_MAX, run.delay_max);
  if (env.apb_read(REG_STATUS) & 1) {
    env.fail("STATUS.DELAY_OVER set with OUT_DELAY %d at the minimum", cfg.out_delay);
  }
  for (size_t i = 1; i < run.scenes.size(); ++i) {
    if (!layout_run_to(env, env.plans[run.first_plan[i]].start - 8ull * cfg.period, step)) {
      return;
    }
    write_scene_regs(env, run.scenes[i]->regs);
  }
}

// Scene and frame of each compared input frame, for reading the report
inline void layout_frame_names(const Env& env, const LayoutRun& run) {
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const int plan = env.frames[f].plan;
    size_t scene = 0;
    while (scene + 1 < run.first_plan.size() && run.first_plan[scene + 1] <= plan) {
      ++scene;
    }
    std::printf("frame %d.%d: %s frame %d\n", env.frames[f].epoch, env.frames[f].ordinal,
                run.names[scene].c_str(), plan - run.first_plan[scene]);
  }
}

// Model load of each frame
inline void layout_load(const Env& env) {
  for (size_t f = 0; f < env.expected.size(); ++f) {
    const csd::FrameResult& res = env.expected[f];
    std::printf("load of frame %zu (model): prior %s, g_search %d g_keep %d, l_search %d l_keep %d, "
                "two-window searches %d\n",
                f, res.detail.prior_used ? "used" : "none", res.stats.g_search, res.stats.g_keep,
                res.stats.l_search, res.stats.l_keep, res.detail.split_windows);
  }
}

#endif  // CSD_TB_LAYOUT

}  // namespace tb
