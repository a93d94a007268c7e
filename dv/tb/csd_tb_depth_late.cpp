// Paths at the disparity walker's deadline in csd_depth_top

#include <algorithm>
#include <climits>
#include <cstdio>
#include <exception>
#include <map>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;
constexpr uint64_t kMapBase0 = 0x170000000ull;
constexpr uint64_t kMapBase1 = 0x180000000ull;
constexpr uint32_t kIrqError = 1u << 1;
constexpr int kShown = 4;
constexpr uint8_t kFill = 0xEE;  // no map byte: the high byte of a pixel is 0 or 1
constexpr int kBurstBytes = 256;

// OUT_DELAY of each frame after the first two, which run at the
// specification's minimum of 46 P: the largest need of the frame before until
// a frame meets it with no cycle to spare, then one cycle less, then 1.5 line
// periods less, then 46 P again. Paths come earlier as OUT_DELAY falls until
// the matching and not the output decides them, so the need takes a few
// frames to settle.
enum class Mode { minimum, settle, one_late, many_late, done };

constexpr int kFrames = 10;
constexpr int kSettleFrames = 5;

int frame_of_plan(const Env& env, int plan) {
  for (size_t f = 0; f < env.frames.size(); ++f) {
    if (env.frames[f].plan == plan && env.frames[f].epoch == env.epoch) {
      return static_cast<int>(f);
    }
  }
  return -1;
}

bool all_zero(const std::vector<uint32_t>& beats) {
  return std::all_of(beats.begin(), beats.end(), [](uint32_t v) { return v == 0; });
}

// OUT_DELAY at which line y would meet its deadline exactly
struct Need {
  int64_t cycles = -1;
  int line = -1;
};

Need largest_need(const Env& env, const Depth& depth, int frame, int lead) {
  Need worst;
  const InFrame& in = env.frames[frame];
  for (int y = 0; y < static_cast<int>(in.line_ts.size()); ++y) {
    const uint64_t avail = depth.available_at(frame, y);
    if (!avail) {
      return Need();
    }
    const int64_t need = static_cast<int64_t>(avail) - static_cast<int64_t>(in.line_ts[y]) + lead;
    if (need > worst.cycles) {
      worst.cycles = need;
      worst.line = y;
    }
  }
  return worst;
}

void fill_buffer(Env& env, uint64_t base, int width, int height) {
  for (int y = 0; y < height; ++y) {
    const uint64_t addr = csd::map_line_addr(base, y, kBuildW);
    for (int i = 0; i < 2 * width; i += 16) {
      env.dram.mem[addr + i].assign(16, kFill);
    }
  }
}

const EyeLineRec* line_seen(const Depth& depth, int stream, const InFrame& in, int y) {
  for (const EyeLineRec& line : depth.sinks[stream].lines) {
    if (line.epoch == in.epoch && line.frame == in.ordinal && line.line == y) {
      return &line;
    }
  }
  return nullptr;
}

}  // namespace

int test_depth_late_path(Env& env, Depth& depth) {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 46 * cfg.period;
  cfg.gap_lines = 56;
  const int lead = cfg.width / 2 + 64;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    env.compare_frames();
    depth.compare();
    return env.finish("depth_late_path");
  }
  cfg.regs = scene->regs;
  cfg.prior_en = false;
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  depth.write(REG_IRQ_ENABLE, kIrqError);

  // One image throughout, so that every frame's paths come at the same time
  // after its lines. Below 46 P, OUT_DELAY is outside the range the
  // specification allows, and the walker's deadline is what decides a line.
  std::vector<int> plans;
  for (int k = 0; k < kFrames; ++k) {
    FramePlan plan;
    plan.image = &scene->frames[0];
    plan.truth = scene->truth.empty() ? nullptr : &scene->truth[0];
    plan.gap_lines = cfg.gap_lines;
    plans.push_back(env.plan_frame(plan));
  }

  // OUT_DELAY of each frame written two line periods before it starts, from
  // the paths of the frame before, all of which are in by then. CNT_LATE_LINE
  // is read at the same time, after every deadline of the frame before.
  std::vector<int> delays(kFrames, cfg.out_delay);
  std::vector<std::string> what(kFrames, "46 P");
  std::vector<bool> at_minimum(kFrames, true);
  std::vector<uint32_t> late_count(kFrames, 0);
  std::vector<uint32_t> status_read(kFrames, 0);
  std::vector<bool> irq_read(kFrames, false);
  Mode mode = Mode::minimum;
  int settling = 0;
  for (int k = 1; k <= kFrames && !env.stopped; ++k) {
    const uint64_t at = k < kFrames ? env.plans[plans[k]].start - 2ull * cfg.period
                                    : env.plans[plans[k - 1]].start +
                                          static_cast<uint64_t>(cfg.height + cfg.gap_lines - 2) * cfg.period;
    while (env.cycle < at && !env.stopped) {
      depth.take_due();
      env.tick();
    }
    if (env.stopped) {
      break;
    }
    late_count[k - 1] = env.apb_read(REG_CNT_LATE_LINE);
    status_read[k - 1] = env.apb_read(REG_IRQ_STATUS);
    irq_read[k - 1] = depth.irq;
    if (k == kFrames) {
      break;
    }

    // Every frame writes the same map, so the buffer that frame k is about to
    // write is filled first, once frame k - 2 has been read from it. A line
    // then matches only if frame k wrote it.
    if (k >= 2) {
      const int older = frame_of_plan(env, plans[k - 2]);
      if (older < 0 || older >= static_cast<int>(depth.snaps.size()) || !depth.snaps[older].taken) {
        env.fail("frame %d: the map of frame %d was not read before its buffer is used again", k, k - 2);
        break;
      }
      fill_buffer(env, depth.snaps[older].base, cfg.width, cfg.height);
    }
    const int before = frame_of_plan(env, plans[k - 1]);
    const Need need = before >= 0 ? largest_need(env, depth, before, lead) : Need();
    if (need.cycles < 0) {
      env.fail("frame %d: a line path never became available", k - 1);
      break;
    }
    const int64_t spare = delays[k - 1] - need.cycles;

    // Next step
    if (mode == Mode::minimum && k >= 2) {
      mode = Mode::settle;
    } else if (mode == Mode::settle && spare == 0) {
      mode = Mode::one_late;
    } else if (mode == Mode::settle && ++settling >= kSettleFrames) {
      env.fail("the largest need did not settle in %d frames", kSettleFrames);
      mode = Mode::done;
    } else if (mode == Mode::one_late) {
      mode = Mode::many_late;
    } else if (mode == Mode::many_late) {
      mode = Mode::done;
    }
    int delay = 46 * cfg.period;
    switch (mode) {
      case Mode::settle:
        delay = static_cast<int>(need.cycles);
        what[k] = "largest need";
        break;
      case Mode::one_late:
        delay = static_cast<int>(need.cycles) - 1;
        what[k] = "largest need - 1";
        break;
      case Mode::many_late:
        delay = static_cast<int>(need.cycles) - 3 * cfg.period / 2;
        what[k] = "largest need - 1.5 P";
        break;
      default: break;
    }
    at_minimum[k] = mode == Mode::minimum || mode == Mode::done;
    if (!at_minimum[k]) {
      depth.frames_by_test.insert(plans[k]);
    }
    std::printf("frame %d: largest need of the frame before %lld cycles (%.2f P) at line %d, %lld "
                "cycles to spare, OUT_DELAY %d (%s)\n",
                k, static_cast<long long>(need.cycles), static_cast<double>(need.cycles) / cfg.period,
                need.line, static_cast<long long>(spare), delay, what[k].c_str());
    delays[k] = delay;
    env.apb_write(REG_OUT_DELAY, static_cast<uint32_t>(delay));
  }

  depth.stream(static_cast<uint64_t>(46 * cfg.period) + 40ull * cfg.period);
  env.run(64);
  depth.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  depth.compare();

  // Every line against its own deadline: on time when its path is available
  // in or before the cycle lead cycles ahead of its release time
  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  int at_zero = 0, at_minus_one = 0, late_total = 0, shown = 0;
  int late_frames = 0, late_frames_done = 0, late_frames_whole = 0;
  std::map<int64_t, std::pair<int, int>> near;  // slack -> on time, late, within 4 cycles
  for (int k = 0; k < kFrames; ++k) {
    const int frame = frame_of_plan(env, plans[k]);
    if (frame < 0 || frame >= static_cast<int>(env.expected.size())) {
      env.fail("frame %d never came in", k);
      continue;
    }
    const InFrame& in = env.frames[frame];
    if (in.out_delay != delays[k]) {
      env.fail("frame %d took OUT_DELAY %d, %d was written", k, in.out_delay, delays[k]);
    }
    csd::DepthFrame want;
    try {
      want = csd::depth_frame(build, in.regs, env.expected[frame], in.ctl);
    } catch (const std::exception& error) {
      env.fail("depth model refused frame %d: %s", k, error.what());
      continue;
    }
    int late = 0, lines = 0;
    int64_t least = INT64_MAX;
    int first_late = -1;
    std::vector<bool> late_lines(want.lines.size(), false);
    for (int y = 0; y < static_cast<int>(want.lines.size()); ++y) {
      const uint64_t avail = depth.available_at(frame, y);
      if (!avail) {
        env.fail("frame %d line %d: path never available", k, y);
        continue;
      }
      const int64_t deadline = static_cast<int64_t>(in.line_ts[y]) + in.out_delay - lead;
      const int64_t slack = deadline - static_cast<int64_t>(avail);
      const bool is_late = slack < 0;
      least = std::min(least, slack);
      if (is_late && first_late < 0) {
        first_late = y;
      }
      late_lines[y] = is_late;
      late += is_late ? 1 : 0;
      ++lines;
      if (slack == 0) {
        ++at_zero;
      } else if (slack == -1) {
        ++at_minus_one;
      }

      // A late line is all zero with tuser[1]. Every later line of the frame
      // keeps tuser[1], which starts at the first late path.
      const bool err_after = first_late >= 0 && y >= first_late;
      bool right = true;
      for (int s = 0; s < DS_COUNT; ++s) {
        const EyeLineRec* got = line_seen(depth, s, in, y);
        const std::vector<uint32_t>& model = s == DS_DISP ? want.lines[y].disp : want.lines[y].cmds;
        const std::vector<uint32_t> exp = is_late ? std::vector<uint32_t>(model.size(), 0) : model;
        const bool exp_err = want.lines[y].err || err_after;
        if (!got) {
          env.fail("frame %d %s line %d never left", k, depth.name(s), y);
          right = false;
          continue;
        }
        int x_bad = -1;
        for (size_t x = 0; x < std::max(exp.size(), got->pix.size()); ++x) {
          if (x >= exp.size() || x >= got->pix.size() || exp[x] != got->pix[x]) {
            x_bad = static_cast<int>(x);
            break;
          }
        }
        if (x_bad >= 0 || got->err != exp_err || got->sof != (y == 0)) {
          right = false;
          if (shown++ < kShown) {
            std::printf("  frame %d %s line %d (slack %lld, %s): expected tuser %d%d beat %d "
                        "%08x, seen tuser %d%d beat %08x%s\n",
                        k, depth.name(s), y, static_cast<long long>(slack), is_late ? "late" : "on time",
                        exp_err ? 1 : 0, y == 0 ? 1 : 0, std::max(x_bad, 0),
                        x_bad >= 0 && x_bad < static_cast<int>(exp.size()) ? exp[x_bad] : 0u,
                        got->err ? 1 : 0, got->sof ? 1 : 0,
                        x_bad >= 0 && x_bad < static_cast<int>(got->pix.size()) ? got->pix[x_bad] : 0u,
                        all_zero(got->pix) ? " (all zero)" : "");
          }
          env.fail("frame %d %s line %d with slack %lld is not sent as a %s line", k,
                   depth.name(s), y, static_cast<long long>(slack), is_late ? "late" : "whole");
        }
      }
      if (slack >= -4 && slack <= 4) {
        auto& tally = near[slack];
        (is_late ? tally.second : tally.first) += right ? 1 : 0;
      }
    }
    late_total += late;

    // Late lines go to DRAM as zero words, the others as the model has them.
    // A line is written whole when its bytes are those and each of its bursts
    // was sent once at its place. The DRAM model answers every write OKAY.
    const MapSnapshot* snap = frame < static_cast<int>(depth.snaps.size()) ? &depth.snaps[frame] : nullptr;
    int map_bad = 0, late_not_zero = 0, whole = 0;
    bool want_done = false;
    if (!snap || !snap->taken) {
      env.fail("frame %d has no map snapshot", k);
    } else {
      const uint64_t stride = csd::map_stride(kBuildW);
      std::map<int, std::vector<uint64_t>> aws;  // line -> offsets
      for (const AwRec& aw : depth.aw_log) {
        if (aw.cycle > in.sof_cycle && aw.cycle <= snap->cycle && aw.addr >= snap->base &&
            aw.addr < snap->base + static_cast<uint64_t>(in.regs.height) * stride) {
          if (aw.len != kBurstBytes / 16 - 1) {
            env.fail("frame %d: map write at 0x%llx of %d beats", k,
                     static_cast<unsigned long long>(aw.addr), aw.len + 1);
          }
          aws[static_cast<int>((aw.addr - snap->base) / stride)].push_back((aw.addr - snap->base) % stride);
        }
      }
      std::vector<uint64_t> want_aw;
      for (int offset = 0; offset < 2 * in.regs.width; offset += kBurstBytes) {
        want_aw.push_back(static_cast<uint64_t>(offset));
      }
      for (size_t y = 0; y < want.lines.size() && y < snap->lines.size(); ++y) {
        const csd::DepthLine line = late_lines[y] ? csd::depth_late_line(want.lines[y]) : want.lines[y];
        const std::vector<uint8_t>& got = snap->lines[y];
        const bool same = got == csd::map_line_bytes(line);
        if (!same && map_bad++ < kShown) {
          std::printf("  frame %d map line %zu (%s) differs from the line as sent\n", k, y,
                      late_lines[y] ? "late" : "on time");
        }
        if (late_lines[y] && !std::all_of(got.begin(), got.end(), [](uint8_t b) { return b == 0; })) {
          ++late_not_zero;
        }
        std::vector<uint64_t> seen_aw = aws[static_cast<int>(y)];
        std::sort(seen_aw.begin(), seen_aw.end());
        if (seen_aw != want_aw) {
          env.fail("frame %d map line %zu: %zu writes, expected one at each of its %zu bursts", k, y,
                   seen_aw.size(), want_aw.size());
        }
        whole += same && seen_aw == want_aw ? 1 : 0;
      }
      if (map_bad) {
        env.fail("frame %d: %d map lines differ", k, map_bad);
      }
      if (late_not_zero) {
        env.fail("frame %d: %d late lines are not all zero words in DRAM", k, late_not_zero);
      }

      // MAP_DONE for a frame whose lines were all written whole, late ones
      // included
      want_done = snap->lines.size() == static_cast<size_t>(in.regs.height) && whole == in.regs.height;
      if (!snap->irq_read) {
        env.fail("frame %d: MAP_DONE was not read", k);
      } else if (snap->map_done != want_done) {
        env.fail("frame %d with %d late lines and %d of %d lines written whole: MAP_DONE %d, expected %d",
                 k, late, whole, in.regs.height, snap->map_done ? 1 : 0, want_done ? 1 : 0);
      }
      if (late) {
        ++late_frames;
        late_frames_done += snap->irq_read && snap->map_done ? 1 : 0;
        late_frames_whole += want_done ? 1 : 0;
      }
    }

    // CNT_LATE_LINE counts each late line once, for both streams
    const uint32_t want_count = static_cast<uint32_t>(late_total);
    const bool want_error = late_total > 0;
    const bool error = (status_read[k] & kIrqError) != 0;
    std::printf("frame %d: OUT_DELAY %d (%.2f P, %s), %d lines, %d late (first %d), least slack %lld "
                "cycles, CNT_LATE_LINE %u (expected %u), ERROR %d, irq %d, map %s, %d lines whole, "
                "MAP_DONE %s (expected %d)\n",
                k, in.out_delay, static_cast<double>(in.out_delay) / cfg.period, what[k].c_str(),
                lines, late,
                first_late, static_cast<long long>(least), late_count[k], want_count, error ? 1 : 0,
                irq_read[k] ? 1 : 0, map_bad || late_not_zero ? "BAD" : "ok", whole,
                !snap || !snap->irq_read ? "not read" : snap->map_done ? "1" : "0", want_done ? 1 : 0);
    if (late_count[k] != want_count) {
      env.fail("CNT_LATE_LINE reads %u after frame %d, expected %u", late_count[k], k, want_count);
    }
    if (error != want_error || irq_read[k] != error) {
      env.fail("after frame %d: IRQ_STATUS.ERROR %d and irq %d, expected %d", k, error ? 1 : 0,
               irq_read[k] ? 1 : 0, want_error ? 1 : 0);
    }
    if (at_minimum[k] && late) {
      env.fail("frame %d at OUT_DELAY 46 P has %d late lines", k, late);
    }
  }

  std::printf("lines within 4 cycles of their deadline, sent as the rule says (on time / late):");
  for (const auto& entry : near) {
    std::printf(" %+lld: %d/%d", static_cast<long long>(entry.first), entry.second.first,
                entry.second.second);
  }
  std::printf("\n");
  std::printf("frames with late lines: %d, %d of them with MAP_DONE\n", late_frames, late_frames_done);
  // A late frame whose map went whole is the one that shows late lines count
  // as written
  if (late_frames && !late_frames_whole) {
    env.fail("no frame with late lines had its map written whole, so MAP_DONE of late lines was "
             "not checked");
  }
  if (!late_frames) {
    env.fail("no frame had a late line, so the map of late lines was not checked");
  }
  if (!at_zero || !at_minus_one) {
    env.fail("the boundary was not reached: %d lines with their path in the deadline's cycle, %d "
             "one cycle after it",
             at_zero, at_minus_one);
  }
  // Late lines count nowhere else
  const std::pair<const char*, uint32_t> others[] = {{"CNT_OVERRUN", REG_CNT_OVERRUN},
                                                     {"CNT_LINE_ERR", REG_CNT_LINE_ERR},
                                                     {"CNT_LATE_PRIOR", REG_CNT_LATE_PRIOR},
                                                     {"CNT_DRAM_ERR", REG_CNT_DRAM_ERR}};
  for (const auto& counter : others) {
    const uint32_t value = env.apb_read(counter.second);
    if (value) {
      env.fail("%s reads %u, expected 0", counter.first, value);
    }
  }
  return env.finish("depth_late_path");
}

}  // namespace tb
