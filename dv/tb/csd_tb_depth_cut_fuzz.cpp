// Random runs of frames closed early on csd_depth_top, with one stream held
// at a time

#include <algorithm>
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
#include "csd_tb_depth.h"
#include "verilated.h"

namespace tb {

namespace {

using namespace cut_fuzz;

constexpr int kCatchUpPeriods = 10;
constexpr uint64_t kMapBase0 = 0x160000000ull;
constexpr uint64_t kMapBase1 = 0x170000000ull;

int lead_of(int width) { return width / 2 + 64; }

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

// Frames of the plan, then the holds that keep one stream held at a time
std::vector<int> plan_frames(Env& env, Depth& depth, Plan* plan, const csd::Scene& scene) {
  const size_t images = scene.frames.size();
  std::vector<int> plans;
  for (size_t f = 0; f < plan->shapes.size(); ++f) {
    const Shape& shape = plan->shapes[f];
    FramePlan frame;
    frame.image = &scene.frames[f % images];
    frame.truth = f % images < scene.truth.size() ? &scene.truth[f % images] : nullptr;
    if (shape.lines == 0) {
      frame.lines_sent = kHeight;
      frame.gap_lines = plan->gap_lines;
    } else {
      frame.lines_sent = shape.lines;
      frame.faults[shape.lines - 1] = {Fault::short_line, shape.pixels};
      frame.open_lines.insert(shape.lines - 1);
      frame.restart_after = shape.pixels;
      frame.late_lines_ok = shape.lines < 16;
    }
    const int index = env.plan_frame(frame);
    depth.frames_by_test.insert(index);
    plans.push_back(index);
  }

  for (Hold& hold : plan->holds) {
    hold.from = env.plans[plans[hold.frame]].start +
                static_cast<uint64_t>(hold.line) * plan->period + plan->out_delay + hold.offset;
    hold.until = hold.from + hold.length;
  }
  std::stable_sort(plan->holds.begin(), plan->holds.end(),
                   [](const Hold& a, const Hold& b) { return a.from < b.from; });
  std::vector<Hold> kept;
  int64_t free_after[2] = {0, 0};
  for (const Hold& hold : plan->holds) {
    const int other = 1 - hold.stream;
    if (static_cast<int64_t>(hold.from) < free_after[other]) {
      std::printf("hold of %s in frame %d line %d not run: %s may still be catching up\n",
                  depth.name(hold.stream), hold.frame, hold.line, depth.name(other));
      continue;
    }
    free_after[hold.stream] = std::max<int64_t>(
        free_after[hold.stream], static_cast<int64_t>(hold.until) + kCatchUpPeriods * plan->period);
    kept.push_back(hold);
  }
  plan->holds = kept;
  for (const Hold& hold : plan->holds) {
    std::printf("hold: %s from %llu (frame %d line %d release %+d) for %d cycles\n",
                depth.name(hold.stream), static_cast<unsigned long long>(hold.from), hold.frame,
                hold.line, hold.offset, hold.length);
  }
  return plans;
}

bool run_seed(Env& env, Depth& depth, uint64_t seed) {
  const int errors_before = env.errors;
  Plan plan = make_plan(seed);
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
    env.fail("seed %llu: no scene", static_cast<unsigned long long>(seed));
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
  std::printf("seed %llu: W %d, H %d, P %d (least %d), OUT_DELAY %d (%.2f P), blanking %d lines, "
              "prior off, map on, frames:%s\n",
              static_cast<unsigned long long>(seed), plan.width, kHeight, plan.period,
              least_period(plan.width), plan.out_delay,
              static_cast<double>(plan.out_delay) / plan.period, plan.gap_lines,
              shape_text(plan).c_str());
  if (std::string(env.context->commandArgsPlusMatch("fuzz_holds=0")) == "+fuzz_holds=0") {
    plan.holds.clear();
    std::printf("every hold left out (+fuzz_holds=0)\n");
  }
  const std::vector<int> plans = plan_frames(env, depth, &plan, *scene);

  // Frames that csd_in drops whole by its wait and ring bounds
  const int input_drops = mark_input_drops(env, plans, true);
  std::vector<bool> dropped;
  for (int p : plans) {
    dropped.push_back(env.plans[p].dropped);
  }

  const uint64_t end = env.plans.back().start + static_cast<uint64_t>(kHeight + 16) * plan.period +
                       static_cast<uint64_t>(plan.out_delay);
  while (env.cycle < end && !env.stopped) {
    bool low[DS_COUNT] = {false, false};
    for (const Hold& hold : plan.holds) {
      low[hold.stream] = low[hold.stream] || (env.cycle >= hold.from && env.cycle < hold.until);
    }
    env.sinks[DS_DISP].ready_percent = low[DS_DISP] ? 0 : 100;
    env.sinks[DS_CMD].ready_percent = low[DS_CMD] ? 0 : 100;
    env.tick();
  }
  env.compare_frames();

  size_t entered = 0, shape = 0;
  for (const InFrame& frame : env.frames) {
    if (frame.epoch != env.epoch) {
      continue;
    }
    while (shape < plan.shapes.size() && dropped[shape]) {
      ++shape;
    }
    if (shape == plan.shapes.size()) {
      env.fail("frame %zu entered past the plan", entered);
      break;
    }
    const int want = plan.shapes[shape].lines ? plan.shapes[shape].lines : kHeight;
    if (static_cast<int>(frame.line_ts.size()) != want) {
      env.fail("frame %zu entered with %zu lines, %d planned", entered, frame.line_ts.size(),
               want);
    }
    ++entered;
    ++shape;
  }
  const size_t kept = plan.shapes.size() - static_cast<size_t>(input_drops);
  if (entered != kept) {
    env.fail("%zu frames entered, %zu planned", entered, kept);
    return false;
  }

  Model model{env, {}};
  const std::vector<Entry> entries = entries_of(env, lead_of(plan.width));
  StreamResult results[DS_COUNT];
  for (int s = 0; s < DS_COUNT; ++s) {
    StreamRule rule;
    rule.name = depth.name(s);
    rule.stream = s;
    rule.fill = 0;
    rule.wait_cycles = s == DS_CMD ? 2 : 1;
    rule.ring_loss = false;
    rule.want = [&model, s](int frame, int line) {
      WantLine want;
      const csd::DepthLine* got = model.line(frame, line);
      if (got) {
        want.beats = s == DS_DISP ? &got->disp : &got->cmds;
        want.err = got->err;
      }
      return want;
    };
    const std::vector<EyeLineRec>& recs = depth.sinks[s].lines;
    const Walk w = walk(entries, recs);
    find_catch_up(&plan.holds, s, entries, w, recs);
    results[s] = judge(env, rule, entries, w, recs, plan.holds);
    print_frames(rule.name.c_str(), entries, w);
  }
  for (size_t k = 1; k < plan.holds.size(); ++k) {
    for (size_t j = 0; j < k; ++j) {
      if (plan.holds[j].stream != plan.holds[k].stream &&
          static_cast<int64_t>(plan.holds[k].from) <= plan.holds[j].caught_up) {
        std::printf("  holds %zu and %zu of both streams overlap: %s had not caught up\n", j, k,
                    depth.name(plan.holds[j].stream));
      }
    }
  }

  // Counters: one line error per camera for each cut line and one for the
  // missing lines, one late line for each line of a frame under 16 lines,
  // and the overruns of the dropped lines and zero tails, none for a frame
  // that csd_in drops and one overrun for it
  uint32_t line_errors = 0, late_lines = 0;
  for (size_t f = 0; f < plan.shapes.size(); ++f) {
    const Shape& s = plan.shapes[f];
    if (dropped[f]) {
      continue;
    }
    line_errors += s.lines ? 3 : 0;
    late_lines += s.lines && s.lines < 16 ? static_cast<uint32_t>(s.lines) : 0;
  }
  int low = input_drops, high = input_drops;
  for (const StreamResult& res : results) {
    low += res.dropped + res.lost_low;
    high += res.dropped + res.lost_high;
  }
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  std::printf("  counters: CNT_OVERRUN %u (%d to %d), CNT_LINE_ERR %u (%u), CNT_LATE_LINE %u (%u), "
              "CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u\n",
              overrun, low, high, line_err, line_errors, late, late_lines, late_prior, dram_err);
  if (overrun < static_cast<uint32_t>(low) || overrun > static_cast<uint32_t>(high)) {
    env.fail("CNT_OVERRUN reads %u, expected %d to %d", overrun, low, high);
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
  std::printf("seed %llu: %s, %d holds, disp %d failures (%d under its own hold) and %d dropped, "
              "cmd %d failures (%d under its own hold) and %d dropped\n",
              static_cast<unsigned long long>(seed), new_errors ? "FAIL" : "pass",
              static_cast<int>(plan.holds.size()), results[DS_DISP].failures,
              results[DS_DISP].held_failures, results[DS_DISP].dropped, results[DS_CMD].failures,
              results[DS_CMD].held_failures, results[DS_CMD].dropped);
  return new_errors == 0;
}

}  // namespace

// The first seed runs on the test's own environment and every later one on
// a model and harness of its own, because a reset does not let the sinks and
// the frame records start afresh at another size
int test_depth_cut_hold_random(Env& env, Depth& depth) {
  const std::string arg = env.context->commandArgsPlusMatch("fuzz_seeds=");
  const std::vector<uint64_t> seeds =
      seeds_of(arg.empty() ? arg : arg.substr(arg.find('=') + 1), {1, 2, 3, 4, 5, 6, 7, 8});
  std::vector<uint64_t> failed;
  for (size_t k = 0; k < seeds.size(); ++k) {
    if (k == 0) {
      if (!run_seed(env, depth, seeds[k])) {
        failed.push_back(seeds[k]);
      }
      continue;
    }
    VerilatedContext context;
    context.fatalOnError(false);
    context.errorLimit(1000000);
    const std::string run_dir = env.run_dir + "/seed" + std::to_string(seeds[k]);
    std::filesystem::create_directories(run_dir);
    const std::string cov_arg = "+verilator+coverage+file+" + run_dir + "/coverage.dat";
    const char* args[] = {"csd_tb", "+verilator+rand+reset+2", "+verilator+seed+1",
                          cov_arg.c_str()};
    context.commandArgs(4, args);
    Env seed_env(&context, seeds[k], run_dir);
    Depth seed_depth(seed_env);
    const bool ok = run_seed(seed_env, seed_depth, seeds[k]);
    const int result =
        seed_env.finish(("depth_cut_hold_random seed " + std::to_string(seeds[k])).c_str());
    if (!ok || result) {
      failed.push_back(seeds[k]);
    }
  }
  g_env = &env;
  g_depth = &depth;
  std::string text;
  for (uint64_t seed : failed) {
    text += " " + std::to_string(seed);
  }
  std::printf("%zu seeds run, %zu failed%s\n", seeds.size(), failed.size(),
              failed.empty() ? "" : (":" + text).c_str());
  if (!failed.empty()) {
    env.fail("seeds failed:%s", text.c_str());
  }
  return env.finish("depth_cut_hold_random");
}

}  // namespace tb
