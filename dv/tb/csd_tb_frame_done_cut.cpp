// FRAME_DONE of frames closed early by a skid overflow, on both tops

#include <algorithm>
#include <cstdio>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#ifdef CSD_TB_DEPTH
#include "csd_tb_depth.h"
#endif

namespace tb {

#if defined(CSD_TB_DEPTH) || (!defined(CSD_TB_FULL) && !defined(CSD_TB_LAYOUT))

namespace {

constexpr int kResetCycles = 16;
constexpr uint32_t kFrameDone = 1u << 0;
constexpr int kStallLine = 20;
constexpr int kStallCycles = 100;

#ifdef CSD_TB_DEPTH
using Outputs = Depth;
#else
struct Outputs {};
#endif

void run_to(Env& env, Outputs* outputs, uint64_t at) {
  while (env.cycle < at && !env.stopped) {
#ifdef CSD_TB_DEPTH
    outputs->take_due();
#else
    (void)outputs;
#endif
    env.tick();
  }
}

// IRQ_STATUS.FRAME_DONE and the irq pin, then FRAME_DONE cleared
void expect_frame_done(Env& env, const char* when, int frame) {
  const uint32_t status = env.apb_read(REG_IRQ_STATUS);
  const bool pin = env.dut->irq != 0;
  const bool set = (status & kFrameDone) != 0;
  std::printf("IRQ_STATUS %s of frame %d (cycle %llu): 0x%x, irq %d\n", when, frame,
              static_cast<unsigned long long>(env.cycle), status, pin ? 1 : 0);
  if (!set) {
    env.fail("FRAME_DONE clear %s of frame %d", when, frame);
  } else if (!pin) {
    env.fail("irq low with FRAME_DONE set and enabled %s of frame %d", when, frame);
  }
  env.apb_write(REG_IRQ_STATUS, kFrameDone);
}

// The right camera stops for 100 cycles after pixel k of line 20 of frames
// 0 to 2, with k of 10, 30 and 49, so the left skid overflows and each of
// them closes with 21 lines. Their last lines leave long before the next
// frame starts a frame period later, and each must still raise FRAME_DONE
// once the cut is known, before the next frame's first line leaves. Frame 3
// is whole. W 128, H 32, the build's least line period, OUT_DELAY 47 P.
int run_frame_done_cut(Env& env, Outputs* outputs, const char* name) {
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
  env.apb_write(REG_IRQ_ENABLE, kFrameDone);
  env.dram.max_latency = 400;

  const std::vector<int> stall_pixels = {10, 30, 49};
  std::vector<int> plans;
  for (size_t f = 0; f <= stall_pixels.size(); ++f) {
    FramePlan plan;
    plan.image = &scene->frames[f % scene->frames.size()];
    plan.gap_lines = cfg.gap_lines;
    if (f < stall_pixels.size()) {
      plan.right_stall[kStallLine] = {stall_pixels[f], kStallCycles};
      plan.late_lines_ok = true;
    }
    plans.push_back(env.plan_frame(plan));
  }
  std::printf("%s: W %d, H %d, P %d, OUT_DELAY %d, right camera stopped for %d cycles after "
              "pixel 10, 30 and 49 of line %d of frames 0 to 2\n",
              name, cfg.width, cfg.height, cfg.period, cfg.out_delay, kStallCycles, kStallLine);

  // Each cut frame before the next frame's first line leaves, the whole one after its last
  for (size_t f = 0; f < plans.size() && !env.stopped; ++f) {
    uint64_t at = 0;
    const char* when = "";
    if (f + 1 < plans.size()) {
      at = env.plans[plans[f + 1]].start + cfg.out_delay - 2ull * cfg.period;
      when = "two line periods before the next frame's first line leaves, after the cut";
    } else {
      at = env.plans[plans[f]].start + static_cast<uint64_t>(cfg.height - 1) * cfg.period +
           cfg.out_delay + 2ull * cfg.period;
      when = "two line periods after the last line";
    }
    run_to(env, outputs, at);
    expect_frame_done(env, when, static_cast<int>(f));
  }

#ifdef CSD_TB_DEPTH
  outputs->stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
#else
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
#endif
  env.run(64);

  // One overrun per overflow, and no line error for the lines it completes or drops
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  const uint32_t overrun_want = static_cast<uint32_t>(stall_pixels.size());
  std::printf("CNT_OVERRUN %u (%u expected), CNT_LINE_ERR %u, CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u "
              "(0 expected)\n",
              overrun, overrun_want, line_err, late_prior, dram_err);
  if (overrun != overrun_want) {
    env.fail("CNT_OVERRUN reads %u, expected %u", overrun, overrun_want);
  }
  if (line_err || late_prior || dram_err) {
    env.fail("CNT_LINE_ERR %u, CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u, expected 0", line_err,
             late_prior, dram_err);
  }
#ifdef CSD_TB_DEPTH
  outputs->check_latency(cfg, true);
  env.compare_frames();
  outputs->compare();
#else
  env.check_latency(cfg, true);
  env.compare_frames();
#endif
  return env.finish(name);
}

#ifndef CSD_TB_DEPTH
int test_frame_done_cut(Env& env) { return run_frame_done_cut(env, nullptr, "frame_done_cut"); }

const TestRegistrar frame_done_cut_entry(
    "frame_done_cut", test_frame_done_cut,
    "FRAME_DONE of frames closed with 21 lines by a right camera stall in line 20, whose last "
    "line leaves before the next frame starts");
#endif

}  // namespace

#ifdef CSD_TB_DEPTH
int test_depth_frame_done_cut(Env& env, Depth& depth) {
  return run_frame_done_cut(env, &depth, "depth_frame_done_cut");
}
#endif

#endif

}  // namespace tb
