// Runs of frames closed early on csd_depth_top, each frame with its own set

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;
constexpr int kBlankLines = 47 + 4;
constexpr int kWriteAfterSof = 8;
constexpr int kWriteMargin = 4;
constexpr int kLinesShown = 4;
constexpr uint64_t kMapBase = 0x150000000ull;
constexpr uint64_t kMapBaseStep = 0x80000ull;
constexpr uint64_t kMapBaseHigh = 0x100000000ull;

// One frame of a run and the set it is written with. A frame with lines 0 is
// whole and followed by the least frame blanking. Otherwise it is closed
// after that many lines and the next frame starts at once, in the slot of
// the next line, or with pixels 0 or more by a tuser[0] after that many
// pixels of its last line.
struct RunFrame {
  const char* scene = "const_plane";
  int width = 64;
  int height = 32;
  int lines = 0;
  int pixels = -1;
  int offset = 0;
  int dmax = 63;
  bool map_en = true;
  uint64_t map_base[2] = {0, 0};
};

RunFrame whole(int width, int height) {
  RunFrame frame;
  frame.width = width;
  frame.height = height;
  return frame;
}

RunFrame closed(int width, int height, int lines, int pixels = -1) {
  RunFrame frame = whole(width, height);
  frame.lines = lines;
  frame.pixels = pixels;
  return frame;
}

bool is_closed(const RunFrame& frame) { return frame.lines > 0; }
int lines_in(const RunFrame& frame) { return is_closed(frame) ? frame.lines : frame.height; }

// Least line period of the test build for a width
int least_period(int width) {
  return std::max(width + 64, (90 * width + 7 * kBuildLanes - 1) / (7 * kBuildLanes));
}

bool is_late(const EyeLineRec& line) {
  return line.err &&
         std::all_of(line.pix.begin(), line.pix.end(), [](uint32_t beat) { return beat == 0; });
}

// Every map buffer of a run is its own, so no frame can reach another's.
// Every other frame has its buffers 4 GB higher, so that the HI words change
// too.
void give_bases(std::vector<RunFrame>& frames, uint64_t first) {
  uint64_t base = first;
  for (size_t f = 0; f < frames.size(); ++f) {
    const uint64_t high = f % 2 ? kMapBaseHigh : 0;
    frames[f].map_base[0] = base + high;
    frames[f].map_base[1] = base + high + kMapBaseStep;
    base += 2 * kMapBaseStep;
  }
}

const csd::Scene* scene_for(Env& env, const RunFrame& frame) {
  const std::string file = std::string(frame.scene) + "_" + std::to_string(frame.width) + "x" +
                           std::to_string(frame.height);
  static std::map<std::string, const csd::Scene*> loaded;
  const auto it = loaded.find(file);
  if (it != loaded.end()) {
    return it->second;
  }
  const csd::Scene* scene = env.load_scene(frame.scene, frame.width, frame.height);
  loaded[file] = scene;
  return scene;
}

void write_set(Env& env, Depth& depth, const RunFrame& frame, const RunFrame* before) {
  if (!before || before->width != frame.width) {
    env.apb_write(REG_FRAME_W, static_cast<uint32_t>(frame.width));
  }
  if (!before || before->height != frame.height) {
    env.apb_write(REG_FRAME_H, static_cast<uint32_t>(frame.height));
  }
  if (!before || before->offset != frame.offset) {
    env.apb_write(REG_OFFSET, static_cast<uint32_t>(frame.offset) & 0x1FF);
  }
  if (!before || before->dmax != frame.dmax) {
    env.apb_write(REG_DMAX, static_cast<uint32_t>(frame.dmax));
  }
  const uint32_t words[4] = {static_cast<uint32_t>(frame.map_base[0]),
                             static_cast<uint32_t>(frame.map_base[0] >> 32),
                             static_cast<uint32_t>(frame.map_base[1]),
                             static_cast<uint32_t>(frame.map_base[1] >> 32)};
  const uint32_t addrs[4] = {kRegMapBase0Lo, kRegMapBase0Hi, kRegMapBase1Lo, kRegMapBase1Hi};
  for (int i = 0; i < 4; ++i) {
    const uint64_t old_base = before ? before->map_base[i / 2] : ~uint64_t{0};
    const uint32_t old_word = static_cast<uint32_t>(i % 2 ? old_base >> 32 : old_base);
    if (!before || old_word != words[i]) {
      depth.write(addrs[i], words[i]);
    }
  }
  if (!before || before->map_en != frame.map_en) {
    depth.write(REG_CTRL, frame.map_en ? kCtrlMap : 0);
  }
}

// Last cycle after the tuser[0] of frame f in which a write still goes into
// frame f's set. When that tuser[0] closes frame f - 1 early, the copy waits
// 6 cycles, one more for every black pixel that completes a cut line and one
// for every pixel still waiting in the skid. Pixels wait only when frame
// f - 1 is one line cut in mid-line, because its own start was copied late
// and it had no blanking since: the copy of frame f - 1 less the usual 2.
// The runs never cut such a frame right after another mid-line cut.
uint64_t copy_limit(const std::vector<RunFrame>& run, size_t f) {
  if (f == 0) {
    return 2;
  }
  const RunFrame& before = run[f - 1];
  if (before.pixels < 0) {
    return is_closed(before) ? 6 : 2;
  }
  const uint64_t waiting = before.lines == 1 ? copy_limit(run, f - 1) - 2 : 0;
  return 6 + waiting + static_cast<uint64_t>(before.width - before.pixels);
}

struct RunState {
  int first_plan = 0;
  std::map<int, RunFrame> by_plan;
};

// Plans a run behind whatever is queued, writes each frame's set after the
// start of the frame before, and streams it out
bool play_run(Env& env, Depth& depth, const std::vector<RunFrame>& run, RunState& state) {
  const TestCfg base = env.cfg;
  state.first_plan = static_cast<int>(env.plans.size());
  int image = 0;
  for (size_t f = 0; f < run.size(); ++f) {
    const RunFrame& frame = run[f];
    env.cfg.width = frame.width;
    env.cfg.height = frame.height;
    const csd::Scene* scene = scene_for(env, frame);
    if (!scene) {
      env.cfg = base;
      return false;
    }
    FramePlan plan;
    plan.image = &scene->frames[image++ % scene->frames.size()];
    plan.lines_sent = lines_in(frame);
    plan.late_lines_ok = lines_in(frame) < 16;
    if (frame.pixels >= 0) {
      const int last = frame.lines - 1;
      plan.faults[last] = {Fault::short_line, frame.pixels};
      plan.open_lines.insert(last);
      plan.restart_after = frame.pixels;
    } else if (is_closed(frame)) {
      plan.gap_lines = 0;
    } else {
      plan.gap_lines = kBlankLines;
    }
    const int index = env.plan_frame(plan);
    state.by_plan[index] = frame;
    if (is_closed(frame)) {
      depth.map_done_want[index] = false;
    }
    std::string how = " whole";
    if (frame.pixels >= 0) {
      how = " closed after " + std::to_string(frame.lines) + " lines by a tuser[0] after pixel " +
            std::to_string(frame.pixels - 1) + " of the last";
    } else if (is_closed(frame)) {
      how = " closed after " + std::to_string(frame.lines) + " lines, the next frame at once";
    }
    std::printf("frame %d: %s %d x %d%s, OFFSET %d, DMAX %d, map %s (bases 0x%llx, 0x%llx), first "
                "line at cycle %llu\n",
                index, frame.scene, frame.width, frame.height, how.c_str(), frame.offset, frame.dmax,
                frame.map_en ? "on" : "off", static_cast<unsigned long long>(frame.map_base[0]),
                static_cast<unsigned long long>(frame.map_base[1]),
                static_cast<unsigned long long>(env.plans[index].start));
  }
  env.cfg.width = base.width;
  env.cfg.height = base.height;

  // Each write ends after the copy of the frame before and ahead of the
  // frame's own, so it goes into that frame's set only
  for (size_t f = 1; f < run.size() && !env.stopped; ++f) {
    const FramePlan& before = env.plans[state.first_plan + f - 1];
    const FramePlan& own = env.plans[state.first_plan + f];
    const uint64_t limit = copy_limit(run, f - 1);
    const uint64_t from = before.start + std::max<uint64_t>(kWriteAfterSof, limit + 1);
    while (env.cycle < from && !env.stopped) {
      depth.take_due();
      env.tick();
    }
    write_set(env, depth, run[f], &run[f - 1]);
    if (env.cycle + kWriteMargin > own.start) {
      env.fail("the set of frame %d was written up to cycle %llu, too close to its start at %llu",
               state.first_plan + static_cast<int>(f), static_cast<unsigned long long>(env.cycle),
               static_cast<unsigned long long>(own.start));
    }
  }

  const uint64_t drain = static_cast<uint64_t>(env.shadow_out_delay) + 40ull * env.cfg.period;
  depth.stream(drain);
  env.run(64);
  return !env.stopped;
}

// Lines of both streams: every line of a frame of fewer than 16 lines is
// late, and no other line is. A line cut by a tuser[0] in mid-line carries
// tuser[1] and can have no valid pixel, so in a frame with a complete
// block-row a line counts as late only where it differs from the model.
// Needs Env::expected, so it runs after Env::compare_frames.
size_t check_run_lines(Env& env, Depth& depth, const RunState& state) {
  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  std::map<int, csd::DepthFrame> model;
  auto model_line = [&](int index, int line) -> const csd::DepthLine* {
    if (index >= static_cast<int>(env.expected.size())) {
      return nullptr;
    }
    auto it = model.find(index);
    if (it == model.end()) {
      const InFrame& frame = env.frames[index];
      try {
        it = model.emplace(index, csd::depth_frame(build, frame.regs, env.expected[index],
                                                   frame.ctl)).first;
      } catch (const std::exception&) {
        return nullptr;
      }
    }
    const auto& lines = it->second.lines;
    return line < static_cast<int>(lines.size()) ? &lines[line] : nullptr;
  };

  size_t late_disp = 0;
  std::vector<std::pair<int, int>> late_of[DS_COUNT];
  for (int s = 0; s < DS_COUNT; ++s) {
    int wrong_late = 0, not_late = 0;
    for (const EyeLineRec& line : depth.sinks[s].lines) {
      const int index = depth.frame_index(line.epoch, line.frame);
      if (index < 0) {
        env.fail("%s line %d of frame %d.%d has no input frame", depth.name(s), line.line,
                 line.epoch, line.frame);
        continue;
      }
      const auto it = state.by_plan.find(env.frames[index].plan);
      if (it == state.by_plan.end()) {
        continue;
      }
      const bool tiny = lines_in(it->second) < 16;
      bool late = is_late(line);
      if (late && !tiny) {
        const csd::DepthLine* want = model_line(index, line.line);
        late = !want || want->err != line.err ||
               (s == DS_DISP ? want->disp : want->cmds) != line.pix;
      }
      if (late) {
        late_of[s].push_back({index, line.line});
      }
      if (late && !tiny && wrong_late++ < kLinesShown) {
        std::printf("  %s frame %d line %d of a frame of %d lines left as a late line\n",
                    depth.name(s), index, line.line, lines_in(it->second));
      }
      if (!late && tiny && not_late++ < kLinesShown) {
        std::printf("  %s frame %d line %d of a frame of %d lines is not a late line\n",
                    depth.name(s), index, line.line, lines_in(it->second));
      }
    }
    if (wrong_late) {
      env.fail("%s: %d lines of frames with a complete block-row left as late lines",
               depth.name(s), wrong_late);
    }
    if (not_late) {
      env.fail("%s: %d lines of frames of fewer than 16 lines are not late lines", depth.name(s),
               not_late);
    }
  }
  if (late_of[DS_DISP] != late_of[DS_CMD]) {
    env.fail("disp and cmd have different late lines (%zu and %zu)", late_of[DS_DISP].size(),
             late_of[DS_CMD].size());
  }
  late_disp = late_of[DS_DISP].size();
  std::printf("late lines: %zu on disp, %zu on cmd\n", late_disp, late_of[DS_CMD].size());
  return late_disp;
}

// Counters as the spec gives them: one line error per frame closed by
// missing lines, two more for a tuser[0] in mid-line, one late line for
// every line of a frame of fewer than 16 lines, nothing else
void check_run_counters(Env& env, const std::vector<RunFrame>& run) {
  uint32_t line_err_want = 0, late_want = 0;
  for (const RunFrame& frame : run) {
    line_err_want += frame.pixels >= 0 ? 2 : 0;
    line_err_want += is_closed(frame) && frame.lines < frame.height ? 1 : 0;
    late_want += lines_in(frame) < 16 ? static_cast<uint32_t>(lines_in(frame)) : 0;
  }
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  std::printf("CNT_LINE_ERR %u (%u expected), CNT_LATE_LINE %u (%u expected), CNT_OVERRUN %u, "
              "CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u\n",
              line_err, line_err_want, late, late_want, overrun, late_prior, dram_err);
  if (line_err != line_err_want) {
    env.fail("CNT_LINE_ERR reads %u, expected %u", line_err, line_err_want);
  }
  if (late != late_want) {
    env.fail("CNT_LATE_LINE reads %u, expected %u", late, late_want);
  }
  if (overrun || late_prior || dram_err) {
    env.fail("CNT_OVERRUN %u, CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u, expected 0", overrun, late_prior,
             dram_err);
  }

  // Cleared for the next run
  for (uint32_t addr = REG_CNT_OVERRUN; addr <= REG_CNT_DRAM_ERR; addr += 4) {
    env.apb_write(addr, 0);
  }
}

// Every map buffer still holds what its frame wrote, because no frame after
// it may write there
void check_maps_kept(Env& env, Depth& depth) {
  int changed = 0, checked = 0;
  for (size_t f = 0; f < env.frames.size() && f < depth.snaps.size(); ++f) {
    const MapSnapshot& snap = depth.snaps[f];
    if (!snap.taken || !depth.frame_cfg[f].map_en) {
      continue;
    }
    ++checked;
    const int width = env.frames[f].regs.width;
    for (size_t y = 0; y < snap.lines.size(); ++y) {
      const uint64_t addr = csd::map_line_addr(snap.base, static_cast<int>(y), kBuildW);
      int x_bad = -1;
      for (int i = 0; i < 2 * width && x_bad < 0; ++i) {
        if (env.dram.peek(addr + i) != snap.lines[y][i]) {
          x_bad = i / 2;
        }
      }
      if (x_bad >= 0) {
        if (changed < kLinesShown) {
          std::printf("  map buffer of frame %zu (0x%llx) line %zu changed after its snapshot at "
                      "pixel %d\n",
                      f, static_cast<unsigned long long>(snap.base), y, x_bad);
        }
        ++changed;
      }
    }
  }
  std::printf("map buffers kept to the end: %d buffers, %d lines changed\n", checked, changed);
  if (changed) {
    env.fail("%d map lines changed after their frame's snapshot", changed);
  }
}

int run_test(Env& env, Depth& depth, const char* name, int period,
             const std::vector<std::vector<RunFrame>>& runs) {
  TestCfg cfg;
  cfg.width = runs.front().front().width;
  cfg.height = runs.front().front().height;
  cfg.period = period;
  cfg.out_delay = 47 * period;
  cfg.gap_lines = kBlankLines;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = scene_for(env, runs.front().front());
  if (!scene) {
    env.compare_frames();
    depth.compare();
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  cfg.regs.offset = runs.front().front().offset;
  cfg.regs.dmax = runs.front().front().dmax;
  env.program(cfg);
  write_set(env, depth, runs.front().front(), nullptr);
  depth.write(REG_IRQ_ENABLE, kIrqMapDone);
  env.per_frame_width = true;
  env.records_in_order = true;
  std::printf("P %d, OUT_DELAY %d (47 P), prior off, both sinks ready\n", cfg.period,
              cfg.out_delay);

  RunState state;
  for (size_t r = 0; r < runs.size() && !env.stopped; ++r) {
    std::printf("run %zu: %zu frames\n", r, runs[r].size());
    if (r > 0) {
      write_set(env, depth, runs[r].front(), &runs[r - 1].back());
    }
    if (!play_run(env, depth, runs[r], state)) {
      break;
    }
    check_run_counters(env, runs[r]);
  }
  if (env.stopped) {
    std::printf("lines and counters of the last run not checked, because the run stopped early\n");
  }

  env.compare_frames();
  check_run_lines(env, depth, state);
  check_maps_kept(env, depth);
  depth.check_latency(cfg, false);
  depth.compare();
  return env.finish(name);
}

// Sets that differ from frame to frame: OFFSET, DMAX and map enable in
// turn, with buffers of their own. The plane at d 12 stays within the
// search at every OFFSET here.
void vary_sets(std::vector<RunFrame>& run, uint64_t first_base) {
  static const int offsets[] = {0, 6, -5, 10, -9, 3, -2, 8};
  static const int dmaxes[] = {63, 40, 24, 55, 32, 48, 16, 60};
  for (size_t f = 0; f < run.size(); ++f) {
    run[f].scene = f % 2 ? "slanted_planes" : "const_plane";
    run[f].offset = offsets[f % 8];
    run[f].dmax = dmaxes[f % 8];
    run[f].map_en = f % 3 != 2;
  }
  give_bases(run, first_base);
}

}  // namespace

int test_depth_cut_tiny_sizes(Env& env, Depth& depth) {
  std::vector<RunFrame> run = {closed(64, 48, 30), closed(32, 16, 4), whole(96, 32),
                               whole(64, 48)};
  vary_sets(run, kMapBase);
  return run_test(env, depth, "depth_cut_tiny_sizes", 320, {run});
}

int test_depth_cut_long_sizes(Env& env, Depth& depth) {
  std::vector<RunFrame> run = {closed(64, 48, 30), closed(32, 32, 17, 20), whole(96, 32),
                               whole(64, 48)};
  vary_sets(run, kMapBase);
  return run_test(env, depth, "depth_cut_long_sizes", 320, {run});
}

int test_depth_cut_burst(Env& env, Depth& depth) {
  std::vector<RunFrame> run = {closed(64, 32, 30),     closed(64, 32, 1),      closed(96, 32, 2, 50),
                               closed(32, 16, 3),      closed(64, 32, 1, 48),  closed(96, 48, 2),
                               closed(64, 16, 3, 40),  closed(32, 32, 1),      closed(64, 32, 20),
                               whole(96, 32),          whole(64, 32)};
  vary_sets(run, kMapBase);
  return run_test(env, depth, "depth_cut_burst", 320, {run});
}

// One set for every frame and the map off, inside the limits of
// interface.rst. The plane at d 12 keeps most blocks, and the same run on the
// slanted planes, which keep few, passes.
int test_depth_cut_plane(Env& env, Depth& depth) {
  std::vector<RunFrame> run = {whole(64, 32), closed(64, 32, 20), closed(64, 32, 2), whole(64, 32),
                               whole(64, 32)};
  give_bases(run, kMapBase);
  for (RunFrame& frame : run) {
    frame.map_en = false;
  }
  return run_test(env, depth, "depth_cut_plane", 300, {run});
}

namespace {

// A random run: each frame whole or closed at a random line, a third of the
// closed ones after one to three lines and some by a tuser[0] in mid-line,
// with random width, height and set, ending with two whole frames
std::vector<RunFrame> random_run(std::mt19937_64& rng, int max_width, int frames,
                                 uint64_t first_base) {
  auto pick = [&](int low, int high) {
    return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1));
  };
  std::vector<RunFrame> run;
  for (int f = 0; f < frames + 2; ++f) {
    RunFrame frame;
    frame.width = 32 * pick(1, max_width / 32);
    frame.height = 16 * pick(1, kBuildH / 16);
    static const char* const scenes[] = {"const_plane", "slanted_planes", "occluding_box"};
    frame.scene = scenes[pick(0, 2)];
    frame.offset = pick(-20, 8);
    frame.dmax = pick(8, kBuildD);
    frame.map_en = pick(0, 9) < 7;
    if (f < frames && pick(0, 9) < 7) {
      frame.lines = pick(0, 2) == 0 ? pick(1, std::min(3, frame.height - 1))
                                    : pick(1, frame.height - 1);
      // A tuser[0] at most 64 pixels before the end of the line, and late
      // enough in a one-line frame to write the next set in between. The
      // skids drain only in blanking, so a one-line frame right after a
      // mid-line cut is closed at its line end, which leaves no pixel waiting
      // at any tuser[0].
      const int low = std::max(frame.width - 64, frame.lines == 1 ? 40 : 1);
      const bool after_cut = !run.empty() && run.back().pixels >= 0;
      if (pick(0, 2) == 0 && low < frame.width && !(frame.lines == 1 && after_cut)) {
        frame.pixels = pick(low, frame.width - 1);
      }
    }
    run.push_back(frame);
  }
  give_bases(run, first_base);
  return run;
}

}  // namespace

int test_depth_cut_random(Env& env, Depth& depth) {
  static const uint64_t seeds[] = {0x5eed0001, 0x5eed0002, 0x5eed0003, 0x5eed0004};
  std::vector<std::vector<RunFrame>> runs;
  uint64_t base = kMapBase;
  for (uint64_t seed : seeds) {
    std::mt19937_64 rng(seed);
    runs.push_back(random_run(rng, kBuildW, 12, base));
    base += 2 * kMapBaseStep * runs.back().size();
  }
  return run_test(env, depth, "depth_cut_random", least_period(kBuildW), runs);
}

}  // namespace tb
