// Disparity and command sinks held off until their streams drop lines or
// whole frames, and once within the window

#include <algorithm>
#include <cstdio>
#include <exception>
#include <functional>
#include <iterator>
#include <map>
#include <set>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"
#include "csd_tb_stall.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;
constexpr uint64_t kMapBase0 = 0x130000000ull;
constexpr uint64_t kMapBase1 = 0x140000000ull;

TestCfg stall_cfg() {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  return cfg;
}

int lead_of(const Env& env) { return env.cfg.width / 2 + 64; }

// Reset, scene, registers with the map on, and the frames, whole (0) or cut
// after the given number of lines and followed at once by the next one. The
// sinks number frames by tuser[0], which cannot tell a frame dropped whole,
// so check_stall_exact places every line, the map snapshots of Depth are not
// taken, and the watchdog is pushed out past the longest hold.
bool start(Env& env, Depth& depth, TestCfg& cfg, const std::vector<int>& lengths,
           std::vector<int>* plans, const std::function<void(int, FramePlan&)>& adjust = nullptr) {
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return false;
  }
  cfg.regs = scene->regs;
  cfg.prior_en = cfg.prior_en || scene->regs.prior_en;
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  env.frames_may_end_early = true;
  env.stall_checked[DS_DISP] = true;
  env.stall_checked[DS_CMD] = true;
  env.watchdog_extra_periods = 4 * (cfg.height + cfg.gap_lines);
  for (size_t f = 0; f < lengths.size(); ++f) {
    FramePlan plan;
    const size_t n = scene->frames.size();
    plan.image = &scene->frames[f % n];
    plan.truth = f % n < scene->truth.size() ? &scene->truth[f % n] : nullptr;
    plan.lines_sent = lengths[f];
    plan.gap_lines = lengths[f] ? 0 : cfg.gap_lines;
    if (adjust) {
      adjust(static_cast<int>(f), plan);
    }
    plans->push_back(env.plan_frame(plan));
  }
  env.sinks[DS_DISP].ready_always = false;
  env.sinks[DS_CMD].ready_always = false;
  return true;
}

uint64_t check_of(const Env& env, int plan, int y) {
  return release_of(env, plan, y) - lead_of(env) - (env.cfg.width + 64);
}

StallStep hold(Env& env, int stream, uint64_t at, bool ready) {
  return {at, [&env, stream, ready]() { env.sinks[stream].ready_percent = ready ? 100 : 0; }};
}

StallStep irq(Env& env, uint64_t at, const char* when, bool frame_done, bool map_done) {
  return {at, [&env, when, frame_done, map_done]() {
            expect_irq(env, when, frame_done, map_done ? 1 : 0);
          }};
}

StallStep overruns(Env& env, std::vector<OverrunReading>* readings, uint64_t at, const char* when) {
  return {at, [&env, readings, when]() { readings->push_back(read_overruns(env, when)); }};
}

// Every disparity line sent goes to the map. Dropped lines may or may not,
// because their map lines are left undefined. A map line goes to the latest
// frame of its parity whose line 0 had entered by then, since the walker
// runs ahead of the release times by less than two frame periods.
void check_map_lines(Env& env, const Depth& depth, const StallLoss& disp) {
  std::map<int, std::set<int>> mapped, sent;
  for (const MapLineRec& rec : depth.map_lines) {
    int frame = -1;
    for (size_t f = 0; f < env.frames.size(); ++f) {
      const InFrame& in = env.frames[f];
      if (in.parity == rec.parity && !in.line_ts.empty() && in.line_ts[0] <= rec.first) {
        frame = static_cast<int>(f);
      }
    }
    if (frame < 0) {
      env.fail("map line %d of parity %d at cycle %llu belongs to no frame", rec.line, rec.parity,
               static_cast<unsigned long long>(rec.first));
      continue;
    }
    mapped[frame].insert(rec.line);
  }
  for (const auto& line : disp.sent) {
    sent[line.first].insert(line.second);
  }
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const std::set<int>& want = sent[static_cast<int>(f)];
    const std::set<int>& got = mapped[static_cast<int>(f)];
    std::printf("map lines of frame %d.%d: %s, disparity lines sent %s\n", env.frames[f].epoch,
                env.frames[f].ordinal,
                got.empty() ? "none" : line_ranges({got.begin(), got.end()}).c_str(),
                want.empty() ? "none" : line_ranges({want.begin(), want.end()}).c_str());
    std::vector<int> unmapped;
    std::set_difference(want.begin(), want.end(), got.begin(), got.end(),
                        std::back_inserter(unmapped));
    if (!unmapped.empty()) {
      env.fail("frame %d.%d: disparity lines %s were sent but not given to the map",
               env.frames[f].epoch, env.frames[f].ordinal, line_ranges(unmapped).c_str());
    }
  }
}

// Both streams line by line, then the counters
std::vector<StallLoss> check_streams(Env& env, Depth& depth,
                                     const std::vector<OverrunReading>& readings,
                                     uint32_t line_errors, bool judge_close = false,
                                     uint32_t late_lines = 0) {
  env.compare_frames();
  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  std::map<int, csd::DepthFrame> model;
  auto line_of = [&](int stream, int f, int y, std::vector<uint32_t>* beats, bool* err) {
    if (f >= static_cast<int>(env.expected.size())) {
      return false;
    }
    if (!model.count(f)) {
      try {
        model[f] = csd::depth_frame(build, env.frames[f].regs, env.expected[f], env.frames[f].ctl);
      } catch (const std::exception& error) {
        env.fail("depth model refused frame %d: %s", f, error.what());
        return false;
      }
    }
    if (y >= static_cast<int>(model[f].lines.size())) {
      return false;
    }
    const csd::DepthLine& line = model[f].lines[y];
    *beats = stream == DS_DISP ? line.disp : line.cmds;
    *err = line.err;
    return true;
  };
  std::vector<StallLoss> losses;
  for (int s = 0; s < DS_COUNT; ++s) {
    StallStream stream;
    stream.stream = s;
    stream.name = depth.name(s);
    stream.lines = &depth.sinks[s].lines;
    stream.lead = lead_of(env);
    stream.check_ahead = env.cfg.width + 64;
    stream.lost_beat = 0;
    stream.wait_cycles = s == DS_CMD ? 2 : 1;
    stream.judge_close = judge_close;
    losses.push_back(check_stall_exact(
        env, stream, [&, s](int f, int y, std::vector<uint32_t>* beats, bool* err) {
          return line_of(s, f, y, beats, err);
        }));
  }
  check_overrun_readings(env, readings, losses);
  check_stall_counters(env, losses, line_errors, late_lines);
  check_map_lines(env, depth, losses[DS_DISP]);
  return losses;
}


// Least line period of the build at width W, max(W + 64, ceil(90 W / (7 LANES)))
int least_period(int width) {
  return std::max(width + 64, (90 * width + 7 * kBuildLanes - 1) / (7 * kBuildLanes));
}

// Check of line y of an input frame, from the line's own timestamp
int64_t check_at(const Env& env, int frame, int y) {
  const InFrame& in = env.frames[frame];
  return static_cast<int64_t>(in.line_ts[y]) + in.out_delay - lead_of(env) - (env.cfg.width + 64);
}

const EyeLineRec* sent_line(const Depth& depth, int stream, int ordinal, int y) {
  for (const EyeLineRec& rec : depth.sinks[stream].lines) {
    if (rec.epoch == 0 && rec.frame == ordinal && rec.line == y) {
      return &rec;
    }
  }
  return nullptr;
}

std::vector<int> lines_sent(const Depth& depth, int stream, int ordinal) {
  std::vector<int> ys;
  for (const EyeLineRec& rec : depth.sinks[stream].lines) {
    if (rec.epoch == 0 && rec.frame == ordinal) {
      ys.push_back(rec.line);
    }
  }
  return ys;
}

}  // namespace

// Both streams stop at the first beat of line 12 of frame 1 and take beats
// again three line periods after the release time of line 63 of frame 2.
// Each finishes line 12, drops lines 13 to 63 and, still finishing line 12
// at the check of line 0 of frame 2, all of frame 2. Frame 3 must leave whole
// at OUT_DELAY, which needs csd_path to have seen frame 2 through the holds.
// Frames 1 and 2 raise FRAME_DONE but no MAP_DONE.
int test_depth_stall_frame(Env& env, Depth& depth) {
  TestCfg cfg = stall_cfg();
  std::vector<int> plans;
  if (!start(env, depth, cfg, {0, 0, 0, 0, 0}, &plans)) {
    env.compare_frames();
    return env.finish("depth_stall_frame");
  }
  const int period = cfg.period;
  std::vector<OverrunReading> readings;
  std::vector<StallStep> steps = {
      irq(env, release_of(env, plans[1], 12) - 2 * period, "after frame 0", true, true),
      hold(env, DS_DISP, release_of(env, plans[1], 12), false),
      hold(env, DS_CMD, release_of(env, plans[1], 12), false),
      overruns(env, &readings, release_of(env, plans[1], 63) + 2 * period,
               "two line periods after the release time of line 63 of frame 1"),
      irq(env, release_of(env, plans[1], 63) + 2 * period, "after line 63 of frame 1", true, false),
      overruns(env, &readings, release_of(env, plans[2], 63) + 2 * period,
               "two line periods after the release time of line 63 of frame 2"),
      irq(env, release_of(env, plans[2], 63) + 2 * period, "after line 63 of frame 2", true, false),
      hold(env, DS_DISP, release_of(env, plans[2], 63) + 3 * period, true),
      hold(env, DS_CMD, release_of(env, plans[2], 63) + 3 * period, true),
      irq(env, release_of(env, plans[3], 63) + 2 * period, "after line 63 of frame 3", true, true),
      overruns(env, &readings, release_of(env, plans[3], 63) + 2 * period, "after frame 3"),
      irq(env, release_of(env, plans[4], 63) + 4 * period, "after frame 4", true, true),
  };
  run_steps(env, steps);
  check_streams(env, depth, readings, 0);
  return env.finish("depth_stall_frame");
}

// The disparity stream stops at the first beat of line 61 of frame 1 and
// takes beats again 64 cycles after the check of line 0 of frame 2. It drops
// lines 62 and 63 and frame 2 whole. The command stream then does the same
// from line 61 of frame 3 up to the check of line 0 of frame 5, and so drops
// frames 4 and 5 whole. MAP_DONE follows the disparity stream alone.
int test_depth_stall_line0(Env& env, Depth& depth) {
  TestCfg cfg = stall_cfg();
  std::vector<int> plans;
  if (!start(env, depth, cfg, {0, 0, 0, 0, 0, 0, 0}, &plans)) {
    env.compare_frames();
    return env.finish("depth_stall_line0");
  }
  const int period = cfg.period;
  std::vector<OverrunReading> readings;
  std::vector<StallStep> steps = {
      irq(env, release_of(env, plans[1], 61) - period, "after frame 0", true, true),
      hold(env, DS_DISP, release_of(env, plans[1], 61), false),
      overruns(env, &readings, check_of(env, plans[2], 0) - period,
               "a line period before the check of line 0 of frame 2"),
      irq(env, check_of(env, plans[2], 0) - period,
          "before the check of line 0 of frame 2, line 61 of frame 1 held on disp", false, false),
      hold(env, DS_DISP, check_of(env, plans[2], 0) + 64, true),
      overruns(env, &readings, release_of(env, plans[2], 0) + period,
               "a line period after the release time of line 0 of frame 2"),
      irq(env, release_of(env, plans[2], 0) + period, "after the check of line 0 of frame 2", true,
          false),
      irq(env, release_of(env, plans[2], 63) + 2 * period, "after line 63 of frame 2", true, false),
      hold(env, DS_CMD, release_of(env, plans[3], 61), false),
      irq(env, check_of(env, plans[4], 0) - period,
          "before the check of line 0 of frame 4, line 61 of frame 3 held on cmd", false, true),
      irq(env, release_of(env, plans[4], 0) + period, "after the check of line 0 of frame 4", true,
          false),
      overruns(env, &readings, release_of(env, plans[4], 63) + 2 * period,
               "two line periods after the release time of line 63 of frame 4"),
      irq(env, release_of(env, plans[4], 63) + 2 * period, "after line 63 of frame 4", true, true),
      hold(env, DS_CMD, check_of(env, plans[5], 0) + 64, true),
      overruns(env, &readings, release_of(env, plans[5], 63) + 2 * period,
               "two line periods after the release time of line 63 of frame 5"),
      irq(env, release_of(env, plans[5], 63) + 2 * period, "after line 63 of frame 5", true, true),
      irq(env, release_of(env, plans[6], 63) + 4 * period, "after frame 6", true, true),
  };
  run_steps(env, steps);
  check_streams(env, depth, readings, 0);
  return env.finish("depth_stall_line0");
}

// Frame 1 is cut after 20 lines and frame 2 follows at once, so the paths of
// frame 2 come while frame 1 still has lines to send. The command stream
// stops at the first beat of line 13 of frame 1 and takes beats again 64
// cycles after the check of line 18, which needs line 13. It finishes line
// 13, drops lines 14 to 19 and takes up again with line 0 of frame 2 at its
// release time. The disparity stream does the same in frame 3. OUT_DELAY is
// at its least, 46 P, as in top-eye_stall_short.
int test_depth_stall_short(Env& env, Depth& depth) {
  TestCfg cfg = stall_cfg();
  cfg.out_delay = 46 * cfg.period;
  std::vector<int> plans;
  if (!start(env, depth, cfg, {0, 20, 0, 20, 0, 0}, &plans)) {
    env.compare_frames();
    return env.finish("depth_stall_short");
  }
  std::vector<OverrunReading> readings;
  std::vector<StallStep> steps = {
      hold(env, DS_CMD, release_of(env, plans[1], 13), false),
      hold(env, DS_CMD, check_of(env, plans[1], 18) + 64, true),
      overruns(env, &readings, release_of(env, plans[2], 0) - cfg.period,
               "a line period before the release time of line 0 of frame 2"),
      hold(env, DS_DISP, release_of(env, plans[3], 13), false),
      hold(env, DS_DISP, check_of(env, plans[3], 18) + 64, true),
      overruns(env, &readings, release_of(env, plans[5], 63) + 4 * cfg.period, "at the end"),
  };
  run_steps(env, steps);
  check_streams(env, depth, readings, 2);
  return env.finish("depth_stall_short");
}

// The command stream stops at the first beat of line 10 of frame 1 for four
// and a half line periods, so camera line 62 starts while line 10 is still
// unsent. Line 10 needs to be finished only at the check of line 18, which
// comes after the stream has caught up, so the stream stays within its window
// throughout. Its lines 10 to 14 leave late and back to back, and nothing is
// lost on either stream.
int test_depth_stall_hold(Env& env, Depth& depth) {
  TestCfg cfg = stall_cfg();
  std::vector<int> plans;
  if (!start(env, depth, cfg, {0, 0, 0}, &plans)) {
    env.compare_frames();
    return env.finish("depth_stall_hold");
  }
  const uint64_t period = static_cast<uint64_t>(cfg.period);
  std::vector<OverrunReading> readings;
  std::vector<StallStep> steps = {
      hold(env, DS_CMD, release_of(env, plans[1], 10), false),
      hold(env, DS_CMD, release_of(env, plans[1], 10) + 4 * period + 256, true),
      overruns(env, &readings, release_of(env, plans[1], 63) + 2 * period, "after frame 1"),
      irq(env, release_of(env, plans[1], 63) + 2 * period, "after line 63 of frame 1", true, true),
      irq(env, release_of(env, plans[2], 63) + 4 * period, "after frame 2", true, true),
  };
  run_steps(env, steps);
  check_streams(env, depth, readings, 0);
  return env.finish("depth_stall_hold");
}

// The command sink stops at the first beat of line 13 of frames 1 to 6 and
// takes beats again so that the last of the line's four beats is transferred
// d cycles after the check of line 18, which needs line 13, with d from -2
// to 3. At d <= 0 line 13 is finished at the check, and the frame leaves
// whole with lines 13 to 17 late. From d = 1 on the stream is outside its
// window, finishes line 13 and drops lines 14 to 31, even the line it could
// start just after the check. The disparity sink is always ready. The case
// needs the least line period, so that the check of line 18 falls in the
// stream's catch-up.
int test_depth_window_start(Env& env, Depth& depth) {
  TestCfg cfg;
  cfg.width = 64;
  cfg.height = 32;
  cfg.period = least_period(cfg.width);
  cfg.out_delay = 48 * cfg.period;
  cfg.gap_lines = cfg.out_delay / cfg.period + 4;
  const std::vector<int> offsets = {-2, -1, 0, 1, 2, 3};
  std::vector<int> plans;
  if (!start(env, depth, cfg, std::vector<int>(offsets.size() + 2, 0), &plans)) {
    env.compare_frames();
    return env.finish("depth_window_start");
  }
  // Prior reads well within the short line period
  env.dram.max_latency = 200;
  const int beats = (2 * cfg.width - 2 + 31) / 32;
  std::printf("W %d, H %d, P %d, OUT_DELAY %d, command line of %d beats\n", cfg.width, cfg.height,
              cfg.period, cfg.out_delay, beats);
  std::vector<OverrunReading> readings;
  std::vector<StallStep> steps;
  for (size_t k = 0; k < offsets.size(); ++k) {
    const int plan = plans[k + 1];
    steps.push_back(hold(env, DS_CMD, release_of(env, plan, 13), false));
    steps.push_back(hold(env, DS_CMD, check_of(env, plan, 18) + offsets[k] - (beats - 1), true));
  }
  steps.push_back(overruns(env, &readings,
                           release_of(env, plans.back(), cfg.height - 1) + 4 * cfg.period,
                           "at the end"));
  run_steps(env, steps);
  check_streams(env, depth, readings, 0, true);

  // Each frame of the sweep on its own
  int hit = 0;
  for (size_t k = 0; k < offsets.size(); ++k) {
    const int frame = static_cast<int>(k) + 1;
    if (frame >= static_cast<int>(env.frames.size()) ||
        env.frames[frame].line_ts.size() < static_cast<size_t>(cfg.height)) {
      env.fail("frame %d did not enter whole", frame);
      continue;
    }
    const EyeLineRec* held = sent_line(depth, DS_CMD, frame, 13);
    const std::vector<int> ys = lines_sent(depth, DS_CMD, frame);
    if (!held) {
      env.fail("cmd frame %d: line 13 was not sent", frame);
      continue;
    }
    const int64_t after = static_cast<int64_t>(held->done) - check_at(env, frame, 18);
    const int last_want = after > 0 ? 13 : cfg.height - 1;
    const int last_got = ys.empty() ? -1 : ys.back();
    hit += after == 1;
    std::printf("cmd frame %d: line 13 ended %lld cycles after the check of line 18, lines sent "
                "%s, up to line %d expected\n",
                frame, static_cast<long long>(after), line_ranges(ys).c_str(), last_want);
    if (last_got != last_want) {
      env.fail("cmd frame %d: line 13 ended %lld cycles after the check of line 18 and the "
               "stream sent up to line %d, expected up to line %d",
               frame, static_cast<long long>(after), last_got, last_want);
    }
  }
  if (!hit) {
    env.fail("no frame had line 13 end one cycle after the check of line 18");
  }
  return env.finish("depth_window_start");
}

// Frames 1, 3, 5, 7 and 9 are cut after 8 lines by the next frame's tuser[0]
// at pixel 32 of their line 7, so every line of theirs is late. The command
// sink stops at the first beat of a cut frame's line 1 and takes beats again
// so that the line ends k cycles after the check of line 0 of the frame
// after, with k of 1, 2, 5, 10 and 20. The check of the cut frame's line 6
// drops its lines 2 to 7, and the check of line 0 of the frame after, which
// still finds line 1 unsent, drops that frame whole. The frame after it
// leaves whole. The disparity sink is always ready.
int test_depth_window_second(Env& env, Depth& depth) {
  TestCfg cfg;
  cfg.width = 64;
  cfg.height = 32;
  cfg.period = 300;
  cfg.out_delay = 47 * cfg.period;
  cfg.gap_lines = cfg.out_delay / cfg.period + 4;
  constexpr int kCutLines = 8;
  constexpr int kCutPixel = 32;
  const std::vector<int> after_check = {1, 2, 5, 10, 20};
  std::vector<int> lengths = {0};
  for (size_t k = 0; k < after_check.size(); ++k) {
    lengths.push_back(kCutLines);
    lengths.push_back(0);
  }
  lengths.push_back(0);
  std::vector<int> plans;
  const bool ok = start(env, depth, cfg, lengths, &plans, [&](int, FramePlan& plan) {
    if (plan.lines_sent == kCutLines) {
      plan.faults[kCutLines - 1] = {Fault::short_line, kCutPixel};
      plan.open_lines.insert(kCutLines - 1);
      plan.restart_after = kCutPixel;
      plan.late_lines_ok = true;
    }
  });
  if (!ok) {
    env.compare_frames();
    return env.finish("depth_window_second");
  }
  env.dram.max_latency = 200;
  const int beats = (2 * cfg.width - 2 + 31) / 32;
  std::vector<OverrunReading> readings;
  std::vector<StallStep> steps;
  for (size_t k = 0; k < after_check.size(); ++k) {
    const int cut = plans[2 * k + 1];
    const int next = plans[2 * k + 2];
    steps.push_back(hold(env, DS_CMD, release_of(env, cut, 1), false));
    steps.push_back(hold(env, DS_CMD, check_of(env, next, 0) + after_check[k] - (beats - 1), true));
  }
  steps.push_back(overruns(env, &readings,
                           release_of(env, plans.back(), cfg.height - 1) + 4 * cfg.period,
                           "at the end"));
  run_steps(env, steps);

  // Each cut counts its short line on both cameras and the missing lines
  const uint32_t cuts = static_cast<uint32_t>(after_check.size());
  check_streams(env, depth, readings, 3 * cuts, true, kCutLines * cuts);

  // The frame after each cut on the command stream
  int hit = 0;
  for (size_t k = 0; k < after_check.size(); ++k) {
    const int cut = plans[2 * k + 1];
    const int next = plans[2 * k + 2];
    const int64_t check = static_cast<int64_t>(check_of(env, next, 0));
    const EyeLineRec* held = nullptr;
    int sent = 0;
    for (const EyeLineRec& rec : depth.sinks[DS_CMD].lines) {
      if (rec.present == release_of(env, cut, 1)) {
        held = &rec;
      }
      if (rec.present >= release_of(env, next, 0) && rec.present < release_of(env, next + 1, 0)) {
        ++sent;
      }
    }
    if (!held) {
      env.fail("cmd: line 1 of the frame cut at plan %d was not presented at its release time", cut);
      continue;
    }
    const int64_t after = static_cast<int64_t>(held->done) - check;
    hit += after > 0;
    std::printf("cmd: line 1 of cut frame %zu ended %lld cycles after the check of line 0 of the "
                "frame after, which sent %d lines (0 expected)\n",
                2 * k + 1, static_cast<long long>(after), sent);
    if (after > 0 && sent) {
      env.fail("cmd: the frame after cut frame %zu sent %d lines although line 1 of the cut "
               "frame ended %lld cycles after the check of its line 0",
               2 * k + 1, sent, static_cast<long long>(after));
    }
  }
  if (!hit) {
    env.fail("no cut frame had line 1 end after the check of line 0 of the frame after");
  }
  return env.finish("depth_window_second");
}

}  // namespace tb
