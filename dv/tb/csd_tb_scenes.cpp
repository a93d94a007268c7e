// Top-level tests of the hard scenes with the accuracy targets enforced

#include <cstdio>

#include "csd_tb.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;

// Every frame of the scene at W 128, H 64, with the prior
int scene_run(Env& env, const char* test, const char* scene_name) {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene(scene_name, cfg.width, cfg.height);
  if (!scene) {
    return env.finish(test);
  }
  cfg.regs = scene->regs;
  cfg.prior_en = scene->regs.prior_en;
  env.program(cfg);

  for (size_t f = 0; f < scene->frames.size(); ++f) {
    FramePlan plan;
    plan.image = &scene->frames[f];
    plan.truth = &scene->truth[f];
    plan.gap_lines = cfg.gap_lines;
    env.plan_frame(plan);
  }
  std::printf("scene %s: %zu frames, MARGIN_G %d, MARGIN_L %d\n", scene_name,
              scene->frames.size(), scene->regs.margin_g, scene->regs.margin_l);

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, true);
  env.check_counters(true);
  env.compare_frames();
  if (cfg.prior_en) {
    env.check_prior_memory();
  }
  env.check_accuracy(true);
  return env.finish(test);
}

int test_repeated_texture(Env& env) {
  return scene_run(env, "scene_repeated_texture", "repeated_texture");
}

int test_mask_mixed(Env& env) { return scene_run(env, "scene_mask_mixed", "mask_mixed"); }

int test_occluding_box(Env& env) { return scene_run(env, "scene_occluding_box", "occluding_box"); }

int test_depth_edge_wide(Env& env) {
  return scene_run(env, "scene_depth_edge_wide", "depth_edge_wide");
}

int test_offset_pos(Env& env) { return scene_run(env, "scene_offset_pos", "offset_pos"); }

int test_offset_neg(Env& env) { return scene_run(env, "scene_offset_neg", "offset_neg"); }

int test_flat(Env& env) { return scene_run(env, "scene_flat", "flat"); }

int test_tiled_wall(Env& env) { return scene_run(env, "scene_tiled_wall", "tiled_wall"); }

int test_box(Env& env) { return scene_run(env, "scene_box", "box"); }

int test_box_aligned(Env& env) { return scene_run(env, "scene_box_aligned", "box_aligned"); }

int test_tiles(Env& env) { return scene_run(env, "scene_tiles", "tiles"); }

int test_slanted_box(Env& env) { return scene_run(env, "scene_slanted_box", "slanted_box"); }

int test_stripes_box(Env& env) { return scene_run(env, "scene_stripes_box", "stripes_box"); }

const TestRegistrar kScenes[] = {
    {"scene_repeated_texture", test_repeated_texture, "stripes of period 8 and a box, accuracy enforced"},
    {"scene_mask_mixed", test_mask_mixed, "half flat, half textured with the mask, accuracy enforced"},
    {"scene_occluding_box", test_occluding_box, "moving box over a plane, accuracy enforced"},
    {"scene_depth_edge_wide", test_depth_edge_wide, "depth edge of 36 pixels, accuracy enforced"},
    {"scene_offset_pos", test_offset_pos, "OFFSET 16 with a box, accuracy enforced"},
    {"scene_offset_neg", test_offset_neg, "OFFSET -20 on a slanted plane, accuracy enforced"},
    {"scene_flat", test_flat, "no texture at d 20, nothing may be kept"},
    {"scene_tiled_wall", test_tiled_wall, "brick-bond tiles of period 16 on noise, accuracy enforced"},
    {"scene_box", test_box, "box at d 28 over d 6 with camera noise, accuracy enforced"},
    {"scene_box_aligned", test_box_aligned, "the box on the block grid, accuracy enforced"},
    {"scene_tiles", test_tiles, "wall of 16 by 8 tiles at d 26 over d 8, accuracy enforced"},
    {"scene_slanted_box", test_slanted_box, "slanted box on a slanted plane, accuracy enforced"},
    {"scene_stripes_box", test_stripes_box, "stripes and a value-noise box, accuracy enforced"},
};

}  // namespace

}  // namespace tb
