// Layout-size run of csd_depth_top (make top-depth-layout), registered in the
// depth test table of the layout build only

#include <chrono>
#include <cstdint>
#include <cstdio>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"
#include "csd_tb_extra.h"
#include "csd_tb_layout.h"
#include "verilated.h"

namespace tb {

#ifdef CSD_TB_LAYOUT

namespace {

constexpr uint64_t kMapBase0 = 0x130000000ull;
constexpr uint64_t kMapBase1 = 0x140000000ull;

}  // namespace

int test_depth_layout(Env& env, Depth& depth) {
  const auto wall0 = std::chrono::steady_clock::now();
  LayoutRun run;
  if (!layout_start(env, run, "csd_depth_top")) {
    env.compare_frames();
    depth.compare();
    return env.finish("depth_layout");
  }
  const TestCfg& cfg = run.cfg;
  depth.program_map(true, kMapBase0, kMapBase1);
  std::printf("map to 0x%llx and 0x%llx, MAP_STRIDE %d bytes\n",
              static_cast<unsigned long long>(kMapBase0), static_cast<unsigned long long>(kMapBase1),
              csd::map_stride(kBuildW));
  layout_frames(env, run, [&]() {
    depth.take_due();
    env.tick();
  });
  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  const double sim_seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - wall0).count();

  depth.check_latency(cfg, true);
  env.check_counters(true);
  layout_frame_names(env, run);
  env.compare_frames();
  depth.compare();
  env.check_prior_memory();
  report_schedule(env, cfg.period);
  layout_load(env);
  env.check_accuracy(false);
  const double total = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall0).count();
  std::printf("run time: %.1f s simulation (%llu cycles, %.0f cycles/s), %.1f s in all\n",
              sim_seconds, static_cast<unsigned long long>(env.cycle), env.cycle / sim_seconds,
              total);
  return env.finish("depth_layout");
}

#endif  // CSD_TB_LAYOUT

}  // namespace tb
