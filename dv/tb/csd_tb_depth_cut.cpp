// Frames cut short or closed early on csd_depth_top

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <vector>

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

namespace {

// Frames closed early and followed closely by the next, both sinks ready and
// the map off. Every line leaves at its release time, equal to the model, and
// only frames without a complete block-row send late lines.
int run_close(Env& env, Depth& depth, const char* name, int width, int period,
              const std::vector<CloseStep>& steps, int height = 32) {
  TestCfg cfg = close_cfg(width, period);
  cfg.height = height;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    env.compare_frames();
    depth.compare();
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  std::printf("W %d, H %d, P %d, OUT_DELAY %d (47 P), prior and map off\n", cfg.width,
              cfg.height, cfg.period, cfg.out_delay);
  env.per_frame_width = true;
  const std::map<int, int> closed = plan_closes(env, steps);
  write_close_sizes(env, steps, [&](uint64_t until) {
    while (env.cycle < until && !env.stopped) {
      depth.take_due();
      env.tick();
    }
  });

  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  // A line after a tuser[0] in mid-line may wait for the cut line to leave
  depth.check_latency(cfg, false);
  const char* const names[2] = {"disp", "cmd"};
  const std::vector<EyeLineRec>* const lines[2] = {&depth.sinks[DS_DISP].lines,
                                                   &depth.sinks[DS_CMD].lines};
  const size_t late = check_close_lines(env, names, lines, closed, is_late);
  if (env.stopped) {
    std::printf("counters not checked, because the run stopped early\n");
  } else {
    check_close_counters(env, steps, late);
  }
  env.compare_frames();
  depth.compare();
  return env.finish(name);
}

}  // namespace

int test_depth_cut_min_period(Env& env, Depth& depth) {
  return run_close(env, depth, "depth_cut_min_period", 64, 206,
                   {missing_lines(17, true), whole_frame(), sof_mid_line(19, 54), whole_frame(),
                    sof_mid_line(23, 54), whole_frame(), sof_mid_line(27, 54), whole_frame(),
                    sof_mid_line(31, 54), whole_frame()});
}

int test_depth_cut_twice(Env& env, Depth& depth) {
  return run_close(env, depth, "depth_cut_twice", 64, 300,
                   {missing_lines(30, true), missing_lines(4, true), whole_frame(),
                    missing_lines(20, true), missing_lines(2, true), whole_frame(),
                    missing_lines(20, true), missing_lines(18, true), whole_frame()});
}

int test_depth_cut_twice_sizes(Env& env, Depth& depth) {
  return run_close(env, depth, "depth_cut_twice_sizes", 64, 300,
                   {missing_lines(46, true), sized(sof_mid_line(18, 40), 64, 32),
                    sized(whole_frame(), 32, 16), sized(whole_frame(), 64, 32)},
                   48);
}

int test_depth_cut_stop(Env& env, Depth& depth) {
  return run_close(env, depth, "depth_cut_stop", 64, 300,
                   {missing_lines(17, false), whole_frame(), missing_lines(24, false),
                    whole_frame(), missing_lines(31, false), whole_frame()});
}

int test_depth_cut_mid_line(Env& env, Depth& depth) {
  return run_close(env, depth, "depth_cut_mid_line", 96, 310,
                   {sof_mid_line(18, 43), whole_frame(), sof_mid_line(24, 70), whole_frame(),
                    sof_mid_line(31, 94), whole_frame()});
}

}  // namespace tb
