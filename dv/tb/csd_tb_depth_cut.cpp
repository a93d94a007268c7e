// Frames cut short by missing lines on csd_depth_top, each followed by a whole frame

#include <algorithm>
#include <cstdio>
#include <map>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_cut.h"
#include "csd_tb_depth.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;
constexpr uint64_t kMapBase0 = 0x130000000ull;
constexpr uint64_t kMapBase1 = 0x140000000ull;

bool is_late(const EyeLineRec& line) {
  return line.err &&
         std::all_of(line.pix.begin(), line.pix.end(), [](uint32_t beat) { return beat == 0; });
}

}  // namespace

int test_depth_cut_short(Env& env, Depth& depth) {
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
    env.compare_frames();
    depth.compare();
    return env.finish("depth_cut_short");
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  depth.write(REG_IRQ_ENABLE, kIrqMapDone);

  // Whole, then each cut followed by a whole frame, and one more whole frame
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
    const int index = env.plan_frame(plan);
    cut_of_plan[index] = lines;
    depth.map_done_want[index] = false;
    whole();
  }
  whole();

  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  const auto late_disp =
      check_cut_lines(env, "disp", depth.sinks[DS_DISP].lines, cut_of_plan, is_late);
  const auto late_cmd = check_cut_lines(env, "cmd", depth.sinks[DS_CMD].lines, cut_of_plan, is_late);
  if (late_disp != late_cmd) {
    env.fail("disp and cmd have different late lines (%zu and %zu)", late_disp.size(),
             late_cmd.size());
  }
  check_cut_counters(env, late_disp.size());

  depth.check_latency(cfg, true);
  env.compare_frames();
  depth.compare();
  return env.finish("depth_cut_short");
}

}  // namespace tb
