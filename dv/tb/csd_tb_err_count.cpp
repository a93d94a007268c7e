// Exact line-error counts at the top level (interface.rst, "Registers" and
// "Input errors"): one count per camera line affected. Short and long lines
// on one camera or on both, on consecutive and on alternating lines; the
// frames are marked bad from the first affected line, and the next frame is
// clean again.

#include <cstdio>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_extra.h"

namespace tb {

#ifndef CSD_TB_FULL

namespace {

constexpr int kResetCycles = 16;

struct LineFault {
  int line;
  Fault left;
  int left_count;
  Fault right;
  int right_count;
};

// Camera lines affected by a list of faults
int events(const std::vector<LineFault>& faults) {
  int n = 0;
  for (const LineFault& f : faults) {
    n += (f.left != Fault::none) + (f.right != Fault::none);
  }
  return n;
}

void apply(FramePlan* plan, const std::vector<LineFault>& faults) {
  plan->cams_split = true;
  for (const LineFault& f : faults) {
    if (f.left != Fault::none) {
      plan->faults[f.line] = {f.left, f.left_count};
    }
    if (f.right != Fault::none) {
      plan->faults_right[f.line] = {f.right, f.right_count};
    }
  }
}

const char* fault_name(Fault f) {
  return f == Fault::short_line ? "short" : f == Fault::long_line ? "long" : "-";
}

int test_err_count(Env& env) {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  const int W = cfg.width;
  constexpr Fault S = Fault::short_line;
  constexpr Fault L = Fault::long_line;
  constexpr Fault N = Fault::none;

  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish("err_count");
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  env.apb_write(REG_IRQ_ENABLE, 1u << 1);

  // Consecutive lines 8 to 17: each camera alone, both with one kind, both
  // with different kinds
  const std::vector<LineFault> consecutive = {
      {8, S, W / 2, N, 0},      {9, N, 0, S, W / 4},      {10, S, 40, S, 90},
      {11, L, W + 17, N, 0},    {12, N, 0, L, W + 9},     {13, L, W + 3, L, W + 30},
      {14, S, 64, L, W + 5},    {15, L, W + 12, S, 20},   {16, S, W - 1, S, W - 1},
      {17, L, W + 1, L, W + 1},
  };
  // Alternating lines 20 to 36, the right camera 20 cycles behind
  const std::vector<LineFault> alternating = {
      {20, S, 100, N, 0},       {22, N, 0, S, 33},        {24, S, 7, S, 7},
      {26, L, W + 40, N, 0},    {28, N, 0, L, W + 2},     {30, L, W + 8, L, W + 16},
      {32, S, 50, L, W + 4},    {34, L, W + 6, S, 120},   {36, S, 1, N, 0},
  };
  // The frame's edges: its first line, a tail that runs almost to the next
  // line, and its last two lines, so that the clean frame after it starts
  // right after a faulty line
  const std::vector<LineFault> edges = {
      {0, S, 3, N, 0},          {1, N, 0, L, W + 300},    {2, L, W + 1, S, W / 2},
      {62, S, 16, S, 17},       {63, L, W + 60, S, 5},
  };
  const std::vector<std::vector<LineFault>> frame_faults = {{}, consecutive, alternating, edges, {}};
  std::vector<int> plans;
  for (size_t f = 0; f < frame_faults.size(); ++f) {
    FramePlan plan;
    plan.image = &scene->frames[f % scene->frames.size()];
    plan.gap_lines = cfg.gap_lines;
    plan.skew = f == 2 ? 20 : 0;
    apply(&plan, frame_faults[f]);
    plans.push_back(env.plan_frame(plan));
  }
  for (size_t f = 0; f < frame_faults.size(); ++f) {
    std::string text;
    for (const LineFault& lf : frame_faults[f]) {
      text += " " + std::to_string(lf.line) + ":" + fault_name(lf.left) + "/" + fault_name(lf.right);
    }
    std::printf("frame %zu faults (line:left/right):%s -> %d line errors\n", f,
                text.empty() ? " none" : text.c_str(), events(frame_faults[f]));
  }

  // The cumulative count, read in the gap after each frame's last line and
  // cleared by a write after frame 2
  int want = 0;
  for (size_t f = 0; f < frame_faults.size(); ++f) {
    want += events(frame_faults[f]);
    const uint64_t when = env.plans[plans[f]].start + static_cast<uint64_t>(cfg.height + 2) * cfg.period;
    env.run_until([&]() { return env.cycle >= when; }, when - env.cycle + 1, "the frame gap");
    if (env.stopped) {
      break;
    }
    const uint32_t seen = env.apb_read(REG_CNT_LINE_ERR);
    std::printf("after frame %zu: CNT_LINE_ERR %u (%d expected)\n", f, seen, want);
    if (seen != static_cast<uint32_t>(want)) {
      env.fail("CNT_LINE_ERR reads %u after frame %zu, expected %d (%d from this frame)", seen, f,
               want, events(frame_faults[f]));
    }
    if (f == 1) {
      const uint32_t irq = env.apb_read(REG_IRQ_STATUS);
      if (!(irq & 2) || !env.dut->irq) {
        env.fail("IRQ_STATUS 0x%x, irq %d after line errors: ERROR not raised", irq, env.dut->irq);
      }
    }
    // Any write clears the counter, and the edge frame counts from zero
    if (f == 2) {
      env.apb_write(REG_CNT_LINE_ERR, 0x1234);
      const uint32_t cleared = env.apb_read(REG_CNT_LINE_ERR);
      std::printf("written: CNT_LINE_ERR %u (0 expected)\n", cleared);
      if (cleared != 0) {
        env.fail("CNT_LINE_ERR reads %u after a write, expected 0", cleared);
      }
      want = 0;
    }
  }
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  const uint32_t final_count = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  std::printf("end: CNT_LINE_ERR %u (%d expected), CNT_OVERRUN %u, CNT_LATE_LINE %u\n", final_count,
              want, overrun, late);
  if (final_count != static_cast<uint32_t>(want)) {
    env.fail("CNT_LINE_ERR reads %u at the end, expected %d", final_count, want);
  }
  if (overrun || late) {
    env.fail("CNT_OVERRUN %u, CNT_LATE_LINE %u: line errors alone must cause neither", overrun, late);
  }

  // tuser[1] from the first affected line on, and the clean frames clean
  for (int eye = 0; eye < 2; ++eye) {
    for (const EyeLineRec& line : env.sinks[eye].lines) {
      if (line.frame < 0 || line.frame >= static_cast<int>(frame_faults.size())) {
        continue;
      }
      const auto& faults = frame_faults[line.frame];
      const bool want_err = !faults.empty() && line.line >= faults.front().line;
      if (line.err != want_err) {
        env.fail("eye%d frame %d line %d: tuser[1] %d, expected %d", eye, line.frame, line.line,
                 line.err ? 1 : 0, want_err ? 1 : 0);
        break;
      }
    }
  }
  env.check_latency(cfg, true);
  env.compare_frames();
  return env.finish("err_count");
}

const TestRegistrar reg_err_count("err_count", test_err_count,
                                  "exact CNT_LINE_ERR for short and long lines on one or both cameras");

}  // namespace

#endif  // CSD_TB_FULL

}  // namespace tb
