// Runs of frames closed early on csd_top with both eye sinks ready, fast
// enough that the Y/C ring would overwrite camera lines before the eyes read
// them if it kept each line for 51 line starts only

#include <cstdint>
#include <cstdio>
#include <filesystem>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_cut_fuzz.h"
#include "csd_tb_cut_ring.h"
#include "csd_tb_extra.h"
#include "verilated.h"

namespace tb {

#if !defined(CSD_TB_DEPTH) && !defined(CSD_TB_LAYOUT)

namespace {

using namespace cut_ring;

constexpr int kResetCycles = 16;
constexpr int kLead = kBuildD / 2 + 160;

bool run_plan(Env& env, const Plan& plan, const char* name, bool ring_bound) {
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
  env.per_frame_width = false;
  env.records_in_order = true;
  env.frames_may_end_early = true;
  env.stall_checked[0] = env.stall_checked[1] = true;
  env.err_rise_ok[0] = env.err_rise_ok[1] = true;
  env.watchdog_extra_periods = 16 * (kHeight + plan.gap_lines);
  for (EyeSink& sink : env.sinks) {
    sink.ready_always = false;
    sink.ready_percent = 100;
  }
  const std::vector<int> plans = plan_frames(env, plan, *scene);
  if (!ring_bound) {
    std::printf("ring bound of csd_in left out of the plan (+ring_bound=0)\n");
  }
  const int input_drops = mark_input_drops(env, plans, ring_bound);
  check_shape_timing(env, plan, plans, ring_bound);
  std::vector<bool> dropped;
  for (int p : plans) {
    dropped.push_back(env.plans[p].dropped);
  }
  const int out_delay_max = 50 * plan.period - plan.width - 64;
  std::printf("%s: W %d, H %d, P %d (least %d), OUT_DELAY %d (%.2f P, OUT_DELAY_MAX %d), blanking "
              "%d lines, prior off, both sinks ready, frames:%s\n",
              name, plan.width, kHeight, plan.period, cut_fuzz::least_period(plan.width),
              plan.out_delay, static_cast<double>(plan.out_delay) / plan.period, out_delay_max,
              plan.gap_lines,
              plan_text(plan, dropped).c_str());
  if (plan.out_delay > out_delay_max) {
    env.fail("%s: OUT_DELAY %d above OUT_DELAY_MAX %d", name, plan.out_delay, out_delay_max);
    return false;
  }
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

  const std::vector<cut_fuzz::Entry> entries = cut_fuzz::entries_of(env, kLead);
  const std::vector<cut_fuzz::Hold> no_holds;
  cut_fuzz::StreamResult results[2];
  for (int eye = 0; eye < 2; ++eye) {
    cut_fuzz::StreamRule rule;
    rule.name = "eye" + std::to_string(eye);
    rule.stream = eye;
    rule.fill = kBlack;
    rule.wait_cycles = 1;
    rule.ring_loss = false;
    rule.want = [&env, eye](int frame, int line) {
      cut_fuzz::WantLine want;
      if (frame < static_cast<int>(env.expected.size()) &&
          line < static_cast<int>(env.expected[frame].eye[eye].size())) {
        want.beats = &env.expected[frame].eye[eye][line].pix;
        want.err = env.expected[frame].eye[eye][line].err;
      }
      return want;
    };
    const std::vector<EyeLineRec>& recs = env.sinks[eye].lines;
    const cut_fuzz::Walk w = cut_fuzz::walk(entries, recs);
    results[eye] = cut_fuzz::judge(env, rule, entries, w, recs, no_holds);
    cut_fuzz::print_frames(rule.name.c_str(), entries, w);
  }

  // Counters: per cut frame that entered one line error per camera for its
  // cut line and one for the missing lines, one late line per line of a
  // frame under 16 lines, one overrun per frame dropped at the input and
  // nothing else, because no line leaves its window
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

  const int new_errors = env.errors - errors_before;
  std::printf("%s: %s, eye0 %d failures, eye1 %d failures\n", name, new_errors ? "FAIL" : "pass",
              results[0].failures, results[1].failures);
  return new_errors == 0;
}

#ifndef CSD_TB_FULL

// The first case runs on the test's own environment and every later one on
// a model and harness of its own, as in top-cut_hold_random
int test_cut_ring(Env& env) {
  const std::vector<uint64_t> seeds =
      cut_fuzz::seeds_of(plusarg(env, "fuzz_seeds", ""), {1, 2, 3, 4, 5, 6});
  const bool ring_bound = plusarg(env, "ring_bound", "1") != "0";
  const std::vector<Case> cases = cases_of(seeds, env);
  std::vector<std::string> failed;
  for (size_t k = 0; k < cases.size(); ++k) {
    const Plan& plan = cases[k].plan;
    const std::string& name = cases[k].name;
    if (k == 0) {
      if (!run_plan(env, plan, name.c_str(), ring_bound)) {
        failed.push_back(name);
      }
      continue;
    }
    VerilatedContext context;
    context.fatalOnError(false);
    context.errorLimit(1000000);
    const std::string run_dir = env.run_dir + "/ring_case" + std::to_string(k);
    std::filesystem::create_directories(run_dir);
    const std::string cov_arg = "+verilator+coverage+file+" + run_dir + "/coverage.dat";
    const char* args[] = {"csd_tb", "+verilator+rand+reset+2", "+verilator+seed+1",
                          cov_arg.c_str()};
    context.commandArgs(4, args);
    Env seed_env(&context, plan.seed, run_dir);
    const bool ok = run_plan(seed_env, plan, name.c_str(), ring_bound);
    const int result = seed_env.finish(("cut_ring " + name).c_str());
    if (!ok || result) {
      failed.push_back(name);
    }
  }
  g_env = &env;
  std::string text;
  for (const std::string& name : failed) {
    text += (text.empty() ? " " : ", ") + name;
  }
  std::printf("%zu cases run, %zu failed%s\n", cases.size(), failed.size(),
              failed.empty() ? "" : (":" + text).c_str());
  if (!failed.empty()) {
    env.fail("cases failed:%s", text.c_str());
  }
  return env.finish("cut_ring");
}

const TestRegistrar reg_cut_ring(
    "cut_ring", test_cut_ring,
    "W 128, P from the least line period to 1.5 times it, OUT_DELAY 49 P, both sinks ready: two "
    "whole frames, a frame of 19 to 23 lines and four or five of 5 to 9 lines, each cut 1 to 8 "
    "pixels before the end of its last line by the next tuser[0], then a whole frame, each seed as "
    "drawn, then with OUT_DELAY lowered so that a frame comes exactly at csd_in's ring bound "
    "and one cycle past it, on fixed seeds or +fuzz_seeds=A,B");

#else

// W 128, P 293, OUT_DELAY 49 P: frames 0 and 1 whole, frame 2 cut in line 19
// after 121 pixels, frames 3 to 6 cut in lines 4, 6, 6 and 8 after 117, 126,
// 126 and 127 pixels, frame 7 whole
int test_full_cut_ring(Env& env) {
  Plan plan = base_plan(0, 293);
  plan.shapes = {Shape(), Shape(), {20, 121}, {5, 117}, {7, 126}, {7, 126}, {9, 127}, Shape()};
  run_plan(env, plan, "full_cut_ring", plusarg(env, "ring_bound", "1") != "0");
  return env.finish("full_cut_ring");
}

const TestRegistrar reg_full_cut_ring(
    "full_cut_ring", test_full_cut_ring,
    "full size, W 128, P 293, OUT_DELAY 49 P, both sinks ready: two whole frames, frames cut "
    "after 20, 5, 7, 7 and 9 lines, each in its last line by the next tuser[0], then a whole "
    "frame");

#endif

}  // namespace

#endif

}  // namespace tb
