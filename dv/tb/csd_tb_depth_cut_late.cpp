// Late window checks of one-line frames on csd_depth_top, one sink held
// across them, with the next frame's line 0 due close to the check

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"
#include "csd_tb_depth_window.h"
#include "verilated.h"

namespace tb {

using namespace depth_window;

namespace {

// Frame B keeps `lines` lines, its last one cut after W - missing pixels,
// then one-line frames cut after W - run_missing[k] pixels, frame D at once
// and frame E whole after D's blanking. One sink is held from the first
// beat of B's hold_line until offset cycles after the check of the line 0
// of run frame `anchor`.
struct LateCase {
  int width = 64;
  int period = 128;
  int stream = DS_CMD;
  int lines = 19;
  int missing = 1;
  std::vector<int> run_missing;
  int hold_line = 18;
  int anchor = 0;
  int offset = 0;
};

LateCase late_case(int width, int stream, int lines, int missing, std::vector<int> run_missing,
                   int hold_line, int anchor, int offset) {
  LateCase c;
  c.width = width;
  c.period = width == 64 ? 128 : 206;
  c.stream = stream;
  c.lines = lines;
  c.missing = missing;
  c.run_missing = std::move(run_missing);
  c.hold_line = hold_line;
  c.anchor = anchor;
  c.offset = offset;
  return c;
}

// At the least line period the check of the second one-line frame's line 0
// needs B's last line and comes when that line is due, at its release time
// plus W - 1. D's line 0 enters W - missing pixels after each cut, so its
// deadline lies 1.5 W - 63 - M cycles after that check, M being the pixels
// missing from B's last line and both one-line frames. The skid budget
// keeps M at 42 or less, which at W 64 reaches from 9 cycles before the
// check to 20 after it, and at W 128 no closer than 87 cycles after it.
// After a single one-line frame the check of its line 0 needs line L - 2 of
// B, and D's deadline lies P + W/2 - 63 - M after it, at least 49 cycles at
// W 64.
//
// Holding B's last line keeps the stream within its window at the first
// check and outside at the second, so its drop and the emptying of its
// stages start there. A disparity sink held from line 17 and released
// about W cycles before the check of the first one-line frame ends line 17
// after that check, and before the early time of D's line 0 when the offset
// is small enough. The stream then drops the second one-line frame at its
// check, with the walker in that line, and must send D's line 0 whole.
std::vector<LateCase> late_cases() {
  const int C = DS_CMD, D = DS_DISP;
  std::vector<LateCase> cases;
  static const int diffs[] = {-9, -5, -1, 2, 5, 8, 11, 13, 16, 20};
  static const int cmd_offsets[] = {-40, -5, -4, -3, -1, 0, 2, 10, 25, 40};
  static const int disp_offsets[] = {-40, -20, -10, 0, 5, 10, 20, 30, 40, -30};
  for (int i = 0; i < 10; ++i) {
    const int total = 33 - diffs[i];
    const int last = total / 3;
    const int first = (total - last) / 2;
    const int lines = 18 + i % 3;
    const int hold_line = std::min(lines - 1, 18);
    for (int k = 0; k < 2; ++k) {
      const int at = (2 * i + k) % 10;
      cases.push_back(late_case(64, C, lines, last, {first, total - last - first}, hold_line, 1,
                                cmd_offsets[at]));
      cases.push_back(late_case(64, D, lines, last, {first, total - last - first}, hold_line, 1,
                                disp_offsets[at]));
    }
  }
  for (int offset : {-70, -62, -55, -50, -45, -40, -36, -30}) {
    cases.push_back(late_case(64, D, 19, 1, {2, 2}, 17, 0, offset));
  }
  for (int offset : {-62, -55, -50}) {
    cases.push_back(late_case(64, D, 19, 6, {7, 7}, 17, 0, offset));
  }
  for (int offset : {-4, -3, -2, -1}) {
    cases.push_back(late_case(64, C, 19, 6, {13, 12}, 17, 0, offset));
  }
  for (int offset : {-40, 0, 40}) {
    cases.push_back(late_case(64, C, 19, 24, {24}, 16, 0, offset));
    cases.push_back(late_case(64, D, 19, 24, {24}, 16, 0, offset));
  }
  for (int offset : {-40, 0, 40}) {
    cases.push_back(late_case(128, C, 19, 14, {14, 14}, 18, 1, offset));
    cases.push_back(late_case(128, D, 19, 14, {14, 14}, 18, 1, offset));
  }
  cases.push_back(late_case(128, D, 19, 1, {2, 2}, 17, 0, -60));
  cases.push_back(late_case(128, C, 19, 1, {2, 2}, 17, 0, -3));
  cases.push_back(late_case(128, C, 19, 24, {24}, 16, 0, 0));
  cases.push_back(late_case(128, D, 19, 24, {24}, 16, 0, 0));
  return cases;
}

// The wider sweep of make top-depth_cut_late_line0_wide, outside make test:
// at W 64 every third cycle of D's deadline from 9 before the check to 20
// after it, each with thirteen releases of either sink around the check
std::vector<LateCase> wide_late_cases() {
  std::vector<LateCase> cases;
  static const int offsets[] = {-40, -20, -8, -4, -3, -2, -1, 0, 1, 4, 8, 20, 40};
  for (int diff = -9; diff <= 20; diff += 3) {
    const int total = 33 - diff;
    const int last = total / 3;
    const int first = (total - last) / 2;
    const int lines = 18 + (diff + 9) / 3 % 3;
    const int hold_line = std::min(lines - 1, 18);
    for (int stream : {DS_CMD, DS_DISP}) {
      for (int offset : offsets) {
        cases.push_back(late_case(64, stream, lines, last, {first, total - last - first},
                                  hold_line, 1, offset));
      }
    }
  }
  return cases;
}

// Plans A whole and the case with its hold, and prints the checks of the
// one-line frames' lines 0 against the next line 0's deadline
void plan_case(Env& env, Depth& depth, Bench& bench, const csd::Scene& scene,
               const LateCase& lc) {
  const int width = lc.width;
  int spent = lc.missing + kCopyWait;
  for (int missing : lc.run_missing) {
    spent += missing + kCopyWait;
  }
  if (spent > kSkidBudget) {
    env.fail("the case misses %d pixels with the copy waits, above the skid budget of %d", spent,
             kSkidBudget);
  }
  std::vector<Shape> shapes = {whole(), cut(lc.lines, width - lc.missing)};
  for (int missing : lc.run_missing) {
    shapes.push_back(cut(1, width - missing));
  }
  shapes.push_back(whole());
  shapes.push_back(whole());
  plan_shapes(env, depth, bench, scene, shapes);

  const std::vector<Entry> entries = entries_of(bench.planned);
  const size_t at = bench.planned[0].ts.size();
  const size_t run_first = at + static_cast<size_t>(lc.lines);
  const Entry& anchor = entries[run_first + static_cast<size_t>(lc.anchor)];
  Hold hold;
  hold.stream = lc.stream;
  hold.from = static_cast<uint64_t>(entries[at + static_cast<size_t>(lc.hold_line)].release);
  hold.until = static_cast<uint64_t>(anchor.check + lc.offset);
  for (int f = 1; f <= static_cast<int>(lc.run_missing.size()) + 2; ++f) {
    hold.frames.insert(f);
  }
  bench.holds.push_back(hold);

  std::string run_text;
  for (int missing : lc.run_missing) {
    run_text += " " + std::to_string(width - missing);
  }
  std::printf("%s held from cycle %llu, the release of frame 1 line %d (of %d, the last cut after "
              "%d pixels), until %llu, %+d cycles from the check of frame %d line 0; one-line "
              "frames cut after:%s\n",
              depth.name(lc.stream), static_cast<unsigned long long>(hold.from), lc.hold_line,
              lc.lines, width - lc.missing, static_cast<unsigned long long>(hold.until), lc.offset,
              anchor.frame, run_text.c_str());
  for (size_t k = 0; k < lc.run_missing.size(); ++k) {
    const Entry& e = entries[run_first + k];
    const Entry& next = entries[run_first + k + 1];
    std::printf("check of frame %d line 0 at %lld (early time %lld, needs frame %d line %d), "
                "frame %d line 0 due %+lld cycles from it, its early time %+lld\n",
                e.frame, static_cast<long long>(e.check), static_cast<long long>(e.early),
                entries[e.must].frame, entries[e.must].line, next.frame,
                static_cast<long long>(next.deadline - e.check),
                static_cast<long long>(next.early - e.check));
  }
}

int run_case(Env& env, Depth& depth, const LateCase& lc, const std::string& name) {
  Bench bench;
  const csd::Scene* scene = start(env, depth, lc.width, lc.period, "const_plane");
  if (!scene) {
    env.compare_frames();
    return env.finish(name.c_str());
  }
  std::printf("%s: const_plane at W %d, P %d, OUT_DELAY 47 P, prior off, map on, skew 0\n",
              name.c_str(), lc.width, lc.period);
  plan_case(env, depth, bench, *scene, lc);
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
  return env.finish(name.c_str());
}

// A drop that breaks the engine would spoil every case after it, so each
// case after the first runs on a model and harness of its own. Only the
// first case counts in the test's own coverage.
int run_cases(Env& env, Depth& depth, const char* test, const std::vector<LateCase>& cases) {
  std::vector<size_t> failed;
  for (size_t c = 0; c < cases.size(); ++c) {
    const std::string name = std::string(test) + " case " + std::to_string(c);
    int result = 1;
    if (c == 0) {
      result = run_case(env, depth, cases[c], name);
    } else {
      VerilatedContext context;
      context.fatalOnError(false);
      context.errorLimit(1000000);
      const std::string run_dir = env.run_dir + "/w" + std::to_string(cases[c].width);
      const std::string cov_arg = "+verilator+coverage+file+" + run_dir + "/coverage.dat";
      const char* args[] = {"csd_tb", "+verilator+rand+reset+2", "+verilator+seed+1",
                            cov_arg.c_str()};
      context.commandArgs(4, args);
      Env case_env(&context, 0x1a7e000 + c, run_dir);
      Depth case_depth(case_env);
      result = run_case(case_env, case_depth, cases[c], name);
    }
    if (result) {
      failed.push_back(c);
    }
  }
  g_env = &env;
  g_depth = &depth;
  std::string text;
  for (size_t c : failed) {
    text += " " + std::to_string(c);
  }
  if (!failed.empty()) {
    std::printf("FAIL %s: %zu of %zu cases failed:%s\n", test, failed.size(), cases.size(),
                text.c_str());
    return 1;
  }
  std::printf("PASS %s: %zu cases\n", test, cases.size());
  return 0;
}

}  // namespace

int test_depth_cut_late_line0(Env& env, Depth& depth) {
  return run_cases(env, depth, "depth_cut_late_line0", late_cases());
}

int test_depth_cut_late_line0_wide(Env& env, Depth& depth) {
  return run_cases(env, depth, "depth_cut_late_line0_wide", wide_late_cases());
}

}  // namespace tb
