// Layout-size run of csd_top (make top-layout), registered in the layout build only

#include <chrono>
#include <cstdint>
#include <cstdio>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_extra.h"
#include "csd_tb_layout.h"
#include "verilated.h"

namespace tb {

#ifdef CSD_TB_LAYOUT

namespace {

// Every eye line presented exactly OUT_DELAY after its camera line, and H
// lines per frame and eye, none with tuser[1]
void check_eye_lines(Env& env, const TestCfg& cfg) {
  for (int eye = 0; eye < 2; ++eye) {
    int off = 0, lines_total = 0;
    for (const EyeLineRec& line : env.sinks[eye].lines) {
      const InFrame* frame = nullptr;
      for (const InFrame& f : env.frames) {
        if (f.epoch == line.epoch && f.ordinal == line.frame) {
          frame = &f;
        }
      }
      if (!frame || line.line >= static_cast<int>(frame->line_ts.size())) {
        continue;  // reported by check_latency
      }
      ++lines_total;
      const int64_t offset = static_cast<int64_t>(line.present) -
                             static_cast<int64_t>(frame->line_ts[line.line]) - frame->out_delay;
      if (offset != 0) {
        if (off < 4) {
          std::printf("  latency eye%d frame %d.%d line %d: presented %+lld cycles from OUT_DELAY\n",
                      eye, line.epoch, line.frame, line.line, static_cast<long long>(offset));
        }
        ++off;
      }
    }
    std::printf("eye%d: %d of %d lines presented exactly OUT_DELAY after their camera line\n", eye,
                lines_total - off, lines_total);
    if (off) {
      env.fail("eye%d: %d lines not presented exactly OUT_DELAY after their camera line", eye, off);
    }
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
}

int test_layout(Env& env) {
  const auto wall0 = std::chrono::steady_clock::now();
  LayoutRun run;
  if (!layout_start(env, run, "csd_top")) {
    return env.finish("layout");
  }
  const TestCfg& cfg = run.cfg;
  layout_frames(env, run, [&]() { env.tick(); });
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  const double sim_seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - wall0).count();

  env.check_latency(cfg, true);
  check_eye_lines(env, cfg);
  env.check_counters(true);
  layout_frame_names(env, run);
  env.compare_frames();
  env.check_prior_memory();
  report_schedule(env, cfg.period);
  layout_load(env);
  env.check_accuracy(false);
  const double total = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall0).count();
  std::printf("run time: %.1f s simulation (%llu cycles, %.0f cycles/s), %.1f s in all\n",
              sim_seconds, static_cast<unsigned long long>(env.cycle), env.cycle / sim_seconds,
              total);
  return env.finish("layout");
}

const TestRegistrar reg_layout("layout", test_layout,
                               "layout build: W 640, FRAME_H 80, P 4115, OUT_DELAY 46 P, slanted "
                               "planes, occluding box, OFFSET +16, d 63 and depth bars");

}  // namespace

#endif  // CSD_TB_LAYOUT

}  // namespace tb
