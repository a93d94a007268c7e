// The input of top-cut_ring on csd_depth_top, whose streams read no camera
// line, with both sinks ready and the map on

#include <cstdint>
#include <cstdio>
#include <exception>
#include <filesystem>
#include <map>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_cut_fuzz.h"
#include "csd_tb_cut_ring.h"
#include "csd_tb_depth.h"
#include "verilated.h"

namespace tb {

namespace {

using namespace cut_ring;

constexpr int kResetCycles = 16;
constexpr uint64_t kMapBase0 = 0x160000000ull;
constexpr uint64_t kMapBase1 = 0x170000000ull;

struct Model {
  Env& env;
  std::map<int, csd::DepthFrame> frames;
  const csd::DepthLine* line(int f, int y) {
    if (f >= static_cast<int>(env.expected.size())) {
      return nullptr;
    }
    auto it = frames.find(f);
    if (it == frames.end()) {
      csd::Build build;
      build.w_max = kBuildW;
      build.h_max = kBuildH;
      build.d_max = kBuildD;
      build.lanes = kBuildLanes;
      try {
        it = frames.emplace(f, csd::depth_frame(build, env.frames[f].regs, env.expected[f],
                                                env.frames[f].ctl)).first;
      } catch (const std::exception& error) {
        env.fail("depth model refused frame %d: %s", f, error.what());
        return nullptr;
      }
    }
    return y < static_cast<int>(it->second.lines.size()) ? &it->second.lines[y] : nullptr;
  }
};

bool run_plan(Env& env, Depth& depth, const Plan& plan, const char* name, bool ring_bound) {
  const int errors_before = env.errors;
  TestCfg cfg;
  cfg.width = plan.width;
  cfg.height = kHeight;
  cfg.period = plan.period;
  cfg.out_delay = plan.out_delay;
  cfg.gap_lines = plan.gap_lines;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", plan.width, kHeight);
  if (!scene) {
    env.fail("%s: no scene", name);
    return false;
  }
  cfg.regs = scene->regs;
  cfg.regs.prior_en = false;
  cfg.prior_en = false;
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  env.frames_may_end_early = true;
  env.per_frame_width = false;
  env.records_in_order = true;
  env.stall_checked[DS_DISP] = env.stall_checked[DS_CMD] = true;
  env.watchdog_extra_periods = 16 * (kHeight + plan.gap_lines);
  env.dram.max_latency = 200;
  for (EyeSink& sink : env.sinks) {
    sink.ready_always = false;
    sink.ready_percent = 100;
  }
  const std::vector<int> plans = plan_frames(env, plan, *scene);
  for (int p : plans) {
    depth.frames_by_test.insert(p);
  }
  if (!ring_bound) {
    std::printf("ring bound of csd_in left out of the plan (+ring_bound=0)\n");
  }
  const int input_drops = mark_input_drops(env, plans, ring_bound);
  check_shape_timing(env, plan, plans, ring_bound);
  std::vector<bool> dropped;
  for (int p : plans) {
    dropped.push_back(env.plans[p].dropped);
  }
  std::printf("%s: W %d, H %d, P %d (least %d), OUT_DELAY %d (%.2f P), blanking %d lines, prior "
              "off, map on, both sinks ready, frames:%s\n",
              name, plan.width, kHeight, plan.period, cut_fuzz::least_period(plan.width),
              plan.out_delay, static_cast<double>(plan.out_delay) / plan.period, plan.gap_lines,
              plan_text(plan, dropped).c_str());
  const uint32_t frames_before = env.apb_read(REG_FRAME_COUNT);

  const uint64_t end = env.plans.back().start + static_cast<uint64_t>(kHeight + 16) * plan.period +
                       static_cast<uint64_t>(plan.out_delay);
  if (end > env.cycle) {
    env.run(end - env.cycle);
  }
  env.compare_frames();

  size_t entered = 0;
  size_t shape = 0;
  for (const InFrame& frame : env.frames) {
    if (frame.epoch != env.epoch) {
      continue;
    }
    while (shape < plan.shapes.size() && dropped[shape]) {
      ++shape;
    }
    if (shape == plan.shapes.size()) {
      env.fail("%s: frame %zu entered past the plan", name, entered);
      break;
    }
    const int want = plan.shapes[shape].lines ? plan.shapes[shape].lines : kHeight;
    if (static_cast<int>(frame.line_ts.size()) != want) {
      env.fail("%s: frame %zu entered with %zu lines, %d planned", name, entered,
               frame.line_ts.size(), want);
    }
    ++entered;
    ++shape;
  }
  const size_t kept = plan.shapes.size() - static_cast<size_t>(input_drops);
  if (entered != kept) {
    env.fail("%s: %zu frames entered, %zu planned", name, entered, kept);
    return false;
  }
  int slack_frame = -1, slack_line = -1;
  const int64_t slack = ring_slack(env, &slack_frame, &slack_line);
  std::printf("%s: %lld cycles from the end of the release of frame %d line %d to the start of "
              "the camera line %d lines after it, the least over the frames the plan sends\n",
              name, static_cast<long long>(slack), slack_frame, slack_line, kRingLines - 1);

  Model model{env, {}};
  const std::vector<cut_fuzz::Entry> entries = cut_fuzz::entries_of(env, plan.width / 2 + 64);
  const std::vector<cut_fuzz::Hold> no_holds;
  cut_fuzz::StreamResult results[DS_COUNT];
  for (int s = 0; s < DS_COUNT; ++s) {
    cut_fuzz::StreamRule rule;
    rule.name = depth.name(s);
    rule.stream = s;
    rule.fill = 0;
    rule.wait_cycles = s == DS_CMD ? 2 : 1;
    rule.ring_loss = false;
    rule.want = [&model, s](int frame, int line) {
      cut_fuzz::WantLine want;
      const csd::DepthLine* got = model.line(frame, line);
      if (got) {
        want.beats = s == DS_DISP ? &got->disp : &got->cmds;
        want.err = got->err;
      }
      return want;
    };
    const std::vector<EyeLineRec>& recs = depth.sinks[s].lines;
    const cut_fuzz::Walk w = cut_fuzz::walk(entries, recs);
    results[s] = cut_fuzz::judge(env, rule, entries, w, recs, no_holds);
    cut_fuzz::print_frames(rule.name.c_str(), entries, w);
  }

  // Counters as in top-cut_ring
  uint32_t line_errors = 0, late_lines = 0;
  for (size_t f = 0; f < plan.shapes.size(); ++f) {
    const Shape& s = plan.shapes[f];
    if (dropped[f] || !s.lines) {
      continue;
    }
    line_errors += 3;
    late_lines += s.lines < 16 ? static_cast<uint32_t>(s.lines) : 0;
  }
  const uint32_t frames_started = env.apb_read(REG_FRAME_COUNT) - frames_before;
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  std::printf("  counters: FRAME_COUNT +%u (%zu), CNT_OVERRUN %u (%d), CNT_LINE_ERR %u (%u), "
              "CNT_LATE_LINE %u (%u), CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u\n",
              frames_started, kept, overrun, input_drops, line_err, line_errors, late, late_lines,
              late_prior, dram_err);
  if (frames_started != kept) {
    env.fail("FRAME_COUNT rose by %u, expected %zu", frames_started, kept);
  }
  if (overrun != static_cast<uint32_t>(input_drops)) {
    env.fail("CNT_OVERRUN reads %u, expected %d", overrun, input_drops);
  }
  if (line_err != line_errors) {
    env.fail("CNT_LINE_ERR reads %u, expected %u", line_err, line_errors);
  }
  if (late != late_lines) {
    env.fail("CNT_LATE_LINE reads %u, expected %u", late, late_lines);
  }
  if (late_prior || dram_err) {
    env.fail("CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u, expected 0", late_prior, dram_err);
  }
  depth.compare();

  const int new_errors = env.errors - errors_before;
  std::printf("%s: %s, disp %d failures, cmd %d failures\n", name, new_errors ? "FAIL" : "pass",
              results[DS_DISP].failures, results[DS_CMD].failures);
  return new_errors == 0;
}

}  // namespace

// The cases of top-cut_ring, the first on the test's own environment and
// every later one on a model and harness of its own
int test_depth_cut_ring(Env& env, Depth& depth) {
  const std::string arg = env.context->commandArgsPlusMatch("fuzz_seeds=");
  const std::vector<uint64_t> seeds =
      cut_fuzz::seeds_of(arg.empty() ? arg : arg.substr(arg.find('=') + 1), {1, 2, 3, 4, 5, 6});
  const bool ring_bound =
      std::string(env.context->commandArgsPlusMatch("ring_bound=0")) != "+ring_bound=0";
  const std::vector<Case> cases = cases_of(seeds, env);
  std::vector<std::string> failed;
  for (size_t k = 0; k < cases.size(); ++k) {
    const Plan& plan = cases[k].plan;
    const std::string& name = cases[k].name;
    if (k == 0) {
      if (!run_plan(env, depth, plan, name.c_str(), ring_bound)) {
        failed.push_back(name);
      }
      continue;
    }
    VerilatedContext context;
    context.fatalOnError(false);
    context.errorLimit(1000000);
    const std::string run_dir = env.run_dir + "/depth_ring_case" + std::to_string(k);
    std::filesystem::create_directories(run_dir);
    const std::string cov_arg = "+verilator+coverage+file+" + run_dir + "/coverage.dat";
    const char* args[] = {"csd_tb", "+verilator+rand+reset+2", "+verilator+seed+1",
                          cov_arg.c_str()};
    context.commandArgs(4, args);
    Env seed_env(&context, plan.seed, run_dir);
    Depth seed_depth(seed_env);
    const bool ok = run_plan(seed_env, seed_depth, plan, name.c_str(), ring_bound);
    const int result = seed_env.finish(("depth_cut_ring " + name).c_str());
    if (!ok || result) {
      failed.push_back(name);
    }
  }
  g_env = &env;
  g_depth = &depth;
  std::string text;
  for (const std::string& name : failed) {
    text += (text.empty() ? " " : ", ") + name;
  }
  std::printf("%zu cases run, %zu failed%s\n", cases.size(), failed.size(),
              failed.empty() ? "" : (":" + text).c_str());
  if (!failed.empty()) {
    env.fail("cases failed:%s", text.c_str());
  }
  return env.finish("depth_cut_ring");
}

}  // namespace tb
