// csd_depth_top above OUT_DELAY_MAX, with frames of 128 lines

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;
constexpr uint64_t kMapBase0 = 0x190000000ull;
constexpr uint64_t kMapBase1 = 0x1A0000000ull;
constexpr int kFrames = 2;

// Lines 68 to 127 start while the hold on csd_lbuf is 52 or more lines
// behind. The last base of the frame starts about 78.07 P after the release
// of line 57, when interval 16 is due, so from about 74.1 P it has started
// before interval 17 (lines 66 to 69) is due. Bases 16 to 31 then fill the
// ring, and csd_path must skip that interval.
constexpr int kFirstHeld = 68;
constexpr int kLbufOverruns = 128 - kFirstHeld;
constexpr int kMustSkip = 17;

// +delay_p=N for another OUT_DELAY in line periods; the checks hold from about
// 74.1 up to 82
std::string arg(Env& env, const char* name, const std::string& fallback) {
  const std::string prefix = std::string("+") + name + "=";
  const std::string match = env.context->commandArgsPlusMatch((std::string(name) + "=").c_str());
  if (match.compare(0, prefix.size(), prefix) == 0) {
    return match.substr(prefix.size());
  }
  return fallback;
}

const EyeLineRec* seen_line(const Depth& depth, int stream, const InFrame& in, int y) {
  for (const EyeLineRec& line : depth.sinks[stream].lines) {
    if (line.epoch == in.epoch && line.frame == in.ordinal && line.line == y) {
      return &line;
    }
  }
  return nullptr;
}

std::string list_of(const std::vector<int>& lines) {
  std::string text;
  for (int y : lines) {
    text += " " + std::to_string(y);
  }
  return text.empty() ? " none" : text;
}

bool all_zero(const std::vector<uint32_t>& words) {
  return std::all_of(words.begin(), words.end(), [](uint32_t word) { return word == 0; });
}

int interval_of(int y) { return (y + 2) >> 2; }

int run_over_max(Env& env, Depth& depth, const char* name, const char* delay_p) {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 128;
  cfg.period = 512;
  cfg.out_delay = static_cast<int>(std::atof(arg(env, "delay_p", delay_p).c_str()) * cfg.period);
  std::printf("OUT_DELAY %d cycles (%.3f P)\n", cfg.out_delay,
              static_cast<double>(cfg.out_delay) / cfg.period);
  // Frame period H + OUT_DELAY / P + 4 = 211 lines at least
  cfg.gap_lines = 96;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  cfg.prior_en = false;
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);

  // The stages are not compared, because the line paths of a skipped interval
  // never reach the observation point; the streams and the map are checked
  // line by line below
  std::vector<int> plans;
  for (int k = 0; k < kFrames; ++k) {
    FramePlan plan;
    plan.image = &scene->frames[0];
    plan.truth = scene->truth.empty() ? nullptr : &scene->truth[0];
    plan.gap_lines = cfg.gap_lines;
    plan.compare = false;
    plan.expect_lines = cfg.height;
    plans.push_back(env.plan_frame(plan));
    depth.frames_by_test.insert(plans.back());
  }
  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  depth.check_latency(cfg, true);
  env.compare_frames();

  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  int frames_seen = 0;
  int skipped_total = 0;
  int late_total = 0;
  for (size_t f = 0; f < env.frames.size() && f < env.expected.size(); ++f) {
    const InFrame& in = env.frames[f];
    if (in.epoch != env.epoch) {
      continue;
    }
    ++frames_seen;
    csd::DepthFrame want;
    try {
      want = csd::depth_frame(build, in.regs, env.expected[f], in.ctl);
    } catch (const std::exception& error) {
      env.fail("depth model refused frame %zu: %s", f, error.what());
      continue;
    }
    if (static_cast<int>(want.lines.size()) != cfg.height) {
      env.fail("frame %zu: the model has %zu lines, %d sent", f, want.lines.size(), cfg.height);
      continue;
    }

    // Streams: a line is late when its command words are all zero, which no
    // path has. Late lines must fill whole intervals, the same on both streams,
    // interval 16 among them. Every other line equals the model, and tuser[1]
    // starts at the first late line or at line 68, whichever comes first.
    std::vector<const EyeLineRec*> got_lines[DS_COUNT];
    bool complete = true;
    for (int s = 0; s < DS_COUNT; ++s) {
      got_lines[s].assign(cfg.height, nullptr);
      for (int y = 0; y < cfg.height; ++y) {
        got_lines[s][y] = seen_line(depth, s, in, y);
        if (!got_lines[s][y]) {
          env.fail("frame %zu %s line %d never left", f, depth.name(s), y);
          complete = false;
        }
      }
    }
    if (!complete) {
      continue;
    }
    std::vector<bool> late(cfg.height, false);
    for (int y = 0; y < cfg.height; ++y) {
      late[y] = all_zero(got_lines[DS_CMD][y]->pix);
    }
    const int intervals = interval_of(cfg.height - 1) + 1;
    std::vector<int> skipped;
    for (int i = 0; i < intervals; ++i) {
      const int first = std::max(0, 4 * i - 2);
      const int last = std::min(cfg.height - 1, 4 * i + 1);
      int count = 0;
      for (int y = first; y <= last; ++y) {
        count += late[y] ? 1 : 0;
      }
      if (count != 0 && count != last - first + 1) {
        env.fail("frame %zu interval %d has %d late lines of %d", f, i, count, last - first + 1);
      }
      if (count == last - first + 1) {
        skipped.push_back(i);
      }
    }
    if (std::find(skipped.begin(), skipped.end(), kMustSkip) == skipped.end()) {
      env.fail("frame %zu: interval %d (lines %d to %d) was not skipped", f, kMustSkip,
               4 * kMustSkip - 2, 4 * kMustSkip + 1);
    }
    int first_late = cfg.height;
    for (int y = 0; y < cfg.height; ++y) {
      if (late[y]) {
        first_late = y;
        break;
      }
    }
    const int first_err = std::min(first_late, kFirstHeld);
    int late_lines = 0;
    for (int y = 0; y < cfg.height; ++y) {
      late_lines += late[y] ? 1 : 0;
    }
    skipped_total += static_cast<int>(skipped.size());
    late_total += late_lines;

    std::vector<const EyeLineRec*> disp_lines(cfg.height, nullptr);
    for (int s = 0; s < DS_COUNT; ++s) {
      std::vector<int> differ;
      for (int y = 0; y < cfg.height; ++y) {
        const EyeLineRec* got = got_lines[s][y];
        if (s == DS_DISP) {
          disp_lines[y] = got;
        }
        const csd::DepthLine line = late[y] ? csd::depth_late_line(want.lines[y]) : want.lines[y];
        const std::vector<uint32_t>& exp = s == DS_DISP ? line.disp : line.cmds;
        if (got->pix != exp) {
          differ.push_back(y);
          env.fail("frame %zu %s line %d differs from the model%s", f, depth.name(s), y,
                   late[y] ? " as a late line" : "");
        }
        const bool err = y >= first_err;
        if (got->err != err || got->sof != (y == 0)) {
          env.fail("frame %zu %s line %d: tuser %d%d, expected %d%d", f, depth.name(s), y,
                   got->err ? 1 : 0, got->sof ? 1 : 0, err ? 1 : 0, y == 0 ? 1 : 0);
        }
      }
      std::printf("frame %zu %s: lines unlike the model%s\n", f, depth.name(s), list_of(differ).c_str());
    }
    std::printf("frame %zu: skipped intervals%s, %d late lines, tuser[1] from line %d\n", f,
                list_of(skipped).c_str(), late_lines, first_err);

    // Map: every line as the disparity stream sent it, and MAP_DONE
    const MapSnapshot* snap = f < depth.snaps.size() ? &depth.snaps[f] : nullptr;
    if (!snap || !snap->taken || !snap->irq_read) {
      env.fail("frame %zu has no map snapshot", f);
      continue;
    }
    int map_bad = 0;
    for (int y = 0; y < cfg.height && y < static_cast<int>(snap->lines.size()); ++y) {
      if (!disp_lines[y]) {
        continue;
      }
      csd::DepthLine sent;
      sent.disp = disp_lines[y]->pix;
      if (snap->lines[y] != csd::map_line_bytes(sent)) {
        ++map_bad;
      }
    }
    if (map_bad) {
      env.fail("frame %zu: %d map lines differ from the disparity lines sent", f, map_bad);
    }
    if (!snap->map_done) {
      env.fail("frame %zu raised no MAP_DONE", f);
    }
    std::printf("frame %zu: map %s, MAP_DONE %d\n", f, map_bad ? "BAD" : "as sent",
                snap->map_done ? 1 : 0);
  }
  if (frames_seen != kFrames) {
    env.fail("%d frames came in, %d were sent", frames_seen, kFrames);
  }

  // 60 line starts a frame with the hold too far behind, one overrun for every
  // skipped interval and one late line for each of its lines
  const uint32_t overruns = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  const int want_overruns = kLbufOverruns * kFrames + skipped_total;
  std::printf("CNT_OVERRUN %u (expected %d), CNT_LATE_LINE %u (expected %d)\n", overruns, want_overruns,
              late, late_total);
  if (overruns != static_cast<uint32_t>(want_overruns)) {
    env.fail("CNT_OVERRUN reads %u, expected %d", overruns, want_overruns);
  }
  if (late != static_cast<uint32_t>(late_total)) {
    env.fail("CNT_LATE_LINE reads %u, expected %d", late, late_total);
  }
  return env.finish(name);
}

}  // namespace

int test_depth_over_max(Env& env, Depth& depth) {
  return run_over_max(env, depth, "depth_over_max", "79");
}

// Where the last base started in the first cycle of the build of interval 16
// before the ring rule
int test_depth_over_max_band(Env& env, Depth& depth) {
  return run_over_max(env, depth, "depth_over_max_band", "78.2");
}

}  // namespace tb
