// Frames closed early on csd_depth_top with one stream held across the
// window check that looks back into them, and runs of one-line frames

#include <algorithm>
#include <cstdio>
#include <exception>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"
#include "csd_tb_depth_window.h"
#include "verilated.h"

namespace tb {

using namespace depth_window;

namespace {

// One sink is held from the first beat of frame 1's line 14 until 37
// cycles after the check of frame 2's line 0, which needs line 17 and so
// comes when line 17 is due. The held stream is outside at that check,
// finishes line 14, drops lines 15 to 18 and frame 2 whole, and takes up
// again with frame 3. The other stream sends every line at its release time
// equal to the model, frame 2's line 0 included.
int hold_test(Env& env, Depth& depth, const char* name, int held) {
  Bench bench;
  const csd::Scene* scene = start(env, depth, 64, 128, "const_plane");
  if (!scene) {
    env.compare_frames();
    return env.finish(name);
  }
  plan_shapes(env, depth, bench, *scene, {whole(), cut(19, 58), whole(), whole()});
  const std::vector<FrameLines>& planned = bench.planned;
  const std::vector<Entry> entries = entries_of(planned);
  const size_t cut_first = planned[0].ts.size();
  const Entry& line14 = entries[cut_first + 14];
  const Entry& next0 = entries[cut_first + 19];
  Hold hold;
  hold.stream = held;
  hold.from = static_cast<uint64_t>(line14.release);
  hold.until = static_cast<uint64_t>(next0.check + 37);
  hold.frames = {1, 2};
  bench.holds.push_back(hold);
  std::printf("W 64, P 128, OUT_DELAY 47 P, prior off; %s held from cycle %llu (release of frame "
              "1 line 14) to %llu; check of frame 2 line 0 at %lld, where line 17 is due (W + 64 "
              "before its deadline would be %lld)\n",
              depth.name(held), static_cast<unsigned long long>(hold.from),
              static_cast<unsigned long long>(hold.until),
              static_cast<long long>(next0.check), static_cast<long long>(next0.early));
  std::map<int, MapRead> maps;
  run(env, bench, &maps);
  check_all(env, depth, bench, maps);
  return env.finish(name);
}

}  // namespace

int test_depth_cut_hold_cmd(Env& env, Depth& depth) {
  return hold_test(env, depth, "depth_cut_hold_cmd", DS_CMD);
}

int test_depth_cut_hold_disp(Env& env, Depth& depth) {
  return hold_test(env, depth, "depth_cut_hold_disp", DS_DISP);
}

// Every sink ready. Frame 0 is cut in line 27 after 58 pixels, frames 1 and
// 2 have one line each, cut after 58 pixels, and frames 3 and 4 are whole.
// Frame 1's line 0 waits for frame 0's line 27 and frame 2's for frame 1's,
// both as late lines, and frame 3 is whole and equal to the model.
int test_depth_cut_one_line_run(Env& env, Depth& depth) {
  Bench bench;
  const csd::Scene* scene = start(env, depth, 64, 128, "const_plane");
  if (!scene) {
    env.compare_frames();
    return env.finish("depth_cut_one_line_run");
  }
  plan_shapes(env, depth, bench, *scene, {cut(28, 58), cut(1, 58), cut(1, 58), whole(), whole()});
  const std::vector<Entry> entries = entries_of(bench.planned);
  const Entry& check3 = entries[28 + 2];
  std::printf("W 64, P 128, OUT_DELAY 47 P, prior off, every sink ready; check of frame 3 line 0 "
              "at %lld, W + 64 before its deadline at %lld (frame 1 line 0 released at %lld)\n",
              static_cast<long long>(check3.check), static_cast<long long>(check3.early),
              static_cast<long long>(entries[28].release));
  std::map<int, MapRead> maps;
  run(env, bench, &maps);
  check_all(env, depth, bench, maps);
  return env.finish("depth_cut_one_line_run");
}


namespace {

// One case of the sweep: a frame cut in cut_line after W - missing pixels,
// a run of one-line frames each cut after W - run_missing[k] pixels, then a
// whole frame. One sink is held from the first beat of the cut frame's
// hold_line until offset cycles after the check of the next line 0. At
// W = 64 the cuts come after 40 to 63 pixels, and W = 128 keeps the same
// missing counts, because more than 64 missing pixels overflow the skids.
struct SweepCase {
  int stream = DS_CMD;
  int hold_line = 12;
  int cut_line = 18;
  int missing = 6;
  std::vector<int> run_missing;
  int offset = 0;
};

std::vector<SweepCase> sweep_cases(uint64_t seed, int count) {
  static const int offsets[] = {-100, -64, -33, -16, -9, -3, 0, 1, 2, 5, 9, 17, 33, 64, 100, -1};
  std::mt19937_64 rng(seed);
  auto pick = [&](int low, int high) {
    return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1));
  };
  std::vector<SweepCase> cases;
  for (int c = 0; c < count; ++c) {
    SweepCase sc;
    sc.stream = c % 2 ? DS_DISP : DS_CMD;
    sc.cut_line = 17 + c % 3;
    sc.hold_line = pick(12, std::min(18, sc.cut_line));
    sc.missing = pick(1, 24);
    int budget = kSkidBudget - sc.missing - kCopyWait;
    const int run = c % 5;
    for (int k = 0; k < run && budget >= kCopyWait + 1; ++k) {
      const int missing = pick(1, std::min(24, budget - kCopyWait));
      sc.run_missing.push_back(missing);
      budget -= missing + kCopyWait;
    }
    sc.offset = offsets[c % 16];
    cases.push_back(sc);
  }
  return cases;
}

// Plans the cases of one width, each followed by a whole frame, and adds
// their holds
void plan_sweep(Env& env, Depth& depth, Bench& bench, const csd::Scene& scene,
                const std::vector<SweepCase>& cases, int blank_after) {
  const int width = env.cfg.width;
  for (size_t c = 0; c < cases.size(); ++c) {
    const SweepCase& sc = cases[c];
    const int first = static_cast<int>(bench.shapes.size());
    std::vector<Shape> shapes = {cut(sc.cut_line + 1, width - sc.missing)};
    for (int missing : sc.run_missing) {
      shapes.push_back(cut(1, width - missing));
    }
    shapes.push_back(whole());
    const int blank = c + 1 == cases.size() ? blank_after : kBlankLines;
    plan_shapes(env, depth, bench, scene, shapes, blank);
    const std::vector<Entry> entries = entries_of(bench.planned);
    size_t at = 0;
    while (entries[at].frame != first) {
      ++at;
    }
    const Entry& held = entries[at + sc.hold_line];
    const Entry& next0 = entries[at + sc.cut_line + 1];
    Hold hold;
    hold.stream = sc.stream;
    hold.from = static_cast<uint64_t>(held.release);
    hold.until = static_cast<uint64_t>(next0.check + sc.offset);
    for (int f = first; f < static_cast<int>(bench.shapes.size()); ++f) {
      hold.frames.insert(f);
    }
    bench.holds.push_back(hold);
    std::string run_text;
    for (int missing : sc.run_missing) {
      run_text += " " + std::to_string(width - missing);
    }
    std::printf("case %zu (W %d): %s held from line %d of frame %d (cut in line %d after %d "
                "pixels), one-line frames cut after:%s, released %+d cycles from the check of "
                "frame %d line 0 at %lld (W + 64 before its deadline at %lld)\n",
                c, width, depth.name(sc.stream), sc.hold_line, first, sc.cut_line,
                width - sc.missing, run_text.empty() ? " none" : run_text.c_str(), sc.offset,
                first + 1, static_cast<long long>(next0.check),
                static_cast<long long>(next0.early));
  }
}

}  // namespace

namespace {

int sweep_part(Env& env, Depth& depth, int width, int period, const char* scene_name,
               uint64_t seed, int count) {
  Bench bench;
  const csd::Scene* scene = start(env, depth, width, period, scene_name);
  if (!scene) {
    env.compare_frames();
    return 1;
  }
  std::printf("%s at W %d, P %d, OUT_DELAY 47 P, prior off, map on\n", scene_name, width, period);
  plan_sweep(env, depth, bench, *scene, sweep_cases(seed, count), kBlankLines);
  std::map<int, MapRead> maps;
  run(env, bench, &maps);
  if (env.frames.size() != bench.shapes.size()) {
    env.fail("%zu frames entered, %zu planned", env.frames.size(), bench.shapes.size());
  }
  for (size_t f = 0; f < env.frames.size() && f < bench.planned.size(); ++f) {
    if (env.frames[f].line_ts != bench.planned[f].ts) {
      env.fail("frame %zu entered with %zu lines, other than planned", f,
               env.frames[f].line_ts.size());
    }
  }
  check_all(env, depth, bench, maps);
  return 0;
}

}  // namespace

// The cases at W 128 run on a model and harness of their own, because a
// sink counts frames by tuser[0] and so takes a frame that a held stream
// dropped whole for the next one, which at another width gives its lines
// the wrong length.
int test_depth_cut_hold_sweep(Env& env, Depth& depth) {
  constexpr int kCases = 16;
  sweep_part(env, depth, 64, 128, "slanted_planes", 0x41d064, kCases);
  const int narrow = env.finish("depth_cut_hold_sweep at W 64");
  int wide = 1;
  {
    // A model joins only a context at time 0. A coverage build writes this
    // model's counts into the run folder, apart from the test's own.
    VerilatedContext wide_context;
    wide_context.fatalOnError(false);
    wide_context.errorLimit(1000000);
    const std::string run_dir = env.run_dir + "/w128";
    const std::string cov_arg = "+verilator+coverage+file+" + run_dir + "/coverage.dat";
    const char* args[] = {"csd_tb", "+verilator+rand+reset+2", "+verilator+seed+1",
                          cov_arg.c_str()};
    wide_context.commandArgs(4, args);
    Env wide_env(&wide_context, 0x41d128, run_dir);
    Depth wide_depth(wide_env);
    sweep_part(wide_env, wide_depth, 128, 206, "const_plane", 0x41d128, kCases);
    wide = wide_env.finish("depth_cut_hold_sweep at W 128");
  }
  g_env = &env;
  g_depth = &depth;
  if (narrow || wide) {
    std::printf("FAIL depth_cut_hold_sweep\n");
    return 1;
  }
  std::printf("PASS depth_cut_hold_sweep\n");
  return 0;
}

}  // namespace tb
