// aresetn released at the first map word of a frame's line 0 in csd_depth_top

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
constexpr uint64_t kMapBase0 = 0x1A0000000ull;
constexpr uint64_t kMapBase1 = 0x1B0000000ull;
constexpr uint8_t kFill = 0xEE;  // no map byte: the high byte of a pixel is 0 or 1
constexpr int kAxiLeaveReset = 6;  // aresetn release to the AXI side out of reset
constexpr int kCut = 3;            // aresetn fall to the cut
constexpr int kHitFrames = 9;

struct FrameHit {
  int plan = 0;
  int planned = 0;  // first map word of line 0 minus the release, as aimed
  int offset = 0;   // as it came
  uint64_t fall = 0;
  uint64_t rise = 0;
  bool reached = false;
};

int frame_of_plan(const Env& env, int plan) {
  for (size_t f = 0; f < env.frames.size(); ++f) {
    if (env.frames[f].plan == plan && env.frames[f].epoch == env.epoch) {
      return static_cast<int>(f);
    }
  }
  return -1;
}

const MapLineRec* map_line_of(const Env& env, const Depth& depth, int frame, int line) {
  const InFrame& in = env.frames[frame];
  for (const MapLineRec& rec : depth.map_lines) {
    if (rec.parity == in.parity && rec.line == line && rec.first > in.sof_cycle) {
      return &rec;
    }
  }
  return nullptr;
}

bool tick(Env& env, Depth& depth) {
  depth.take_due();
  env.tick();
  return !env.stopped;
}

void fill_buffer(Env& env, uint64_t base, int width, int height) {
  for (int y = 0; y < height; ++y) {
    const uint64_t addr = csd::map_line_addr(base, y, kBuildW);
    for (int i = 0; i < 2 * width; i += 16) {
      env.dram.mem[addr + i].assign(16, kFill);
    }
  }
}

// Lines 1 and up of a hit frame as the model has them, and line 0 too when
// the frame's map lies wholly after the release
void check_hit_map(Env& env, Depth& depth, const FrameHit& hit, bool whole) {
  const int frame = frame_of_plan(env, hit.plan);
  if (frame < 0 || frame >= static_cast<int>(depth.snaps.size()) || !depth.snaps[frame].taken ||
      frame >= static_cast<int>(env.expected.size())) {
    env.fail("hit frame of plan %d has no map snapshot or no model result", hit.plan);
    return;
  }
  const InFrame& in = env.frames[frame];
  const MapSnapshot& snap = depth.snaps[frame];
  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  csd::DepthFrame want;
  try {
    want = csd::depth_frame(build, in.regs, env.expected[frame], in.ctl);
  } catch (const std::exception& error) {
    env.fail("depth model refused frame %d.%d: %s", in.epoch, in.ordinal, error.what());
    return;
  }
  int bad = 0;
  std::string bad_lines;
  for (size_t y = 0; y < want.lines.size() && y < snap.lines.size(); ++y) {
    const bool same = snap.lines[y] == csd::map_line_bytes(want.lines[y]);
    if (y == 0 && !whole) {
      std::printf("frame %d.%d map line 0 %s (undefined after a lost burst)\n", in.epoch,
                  in.ordinal, same ? "as the model" : "not as the model");
      continue;
    }
    if (!same) {
      ++bad;
      if (bad_lines.size() < 40) {
        bad_lines += " " + std::to_string(y);
      }
    }
  }
  if (snap.lines.size() != static_cast<size_t>(in.regs.height)) {
    env.fail("frame %d.%d: map snapshot of %zu lines, %d expected", in.epoch, in.ordinal,
             snap.lines.size(), in.regs.height);
  }
  if (bad) {
    env.fail("frame %d.%d (release %d cycles before line 0's first map word): %d map lines differ "
             "from the model:%s",
             in.epoch, in.ordinal, hit.offset, bad, bad_lines.c_str());
  }
}

}  // namespace

int test_depth_rst_axi_frame(Env& env, Depth& depth) {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  cfg.prior_en = false;  // the map alone on the AXI port
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    env.compare_frames();
    depth.compare();
    return env.finish("depth_rst_axi_frame");
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  depth.write(REG_IRQ_ENABLE, kIrqMapDone);

  // Releases 7 and 6 cycles before line 0's first map word, which lets the
  // frame raise MAP_DONE, then 5 cycles before it, at it, with the word
  // inside the pulse before the cut, and with the word one cycle before the
  // fall.
  // The pace of the matching can move line 0 by a cycle or two, so an
  // offset that the prediction misses is tried again on the next frame.
  const std::vector<int> offsets = {kAxiLeaveReset + 1,
                                    kAxiLeaveReset,
                                    kAxiLeaveReset - 1,
                                    0,
                                    -(kResetCycles - kCut + 1),
                                    -(kResetCycles + 1)};
  auto plan_of = [&]() {
    FramePlan plan;
    plan.image = &scene->frames[0];
    plan.truth = scene->truth.empty() ? nullptr : &scene->truth[0];
    plan.gap_lines = cfg.gap_lines;
    return env.plan_frame(plan);
  };
  const int reference = plan_of();
  std::vector<FrameHit> hits(kHitFrames);
  for (FrameHit& hit : hits) {
    hit.plan = plan_of();
    depth.map_by_test.insert(hit.plan);
  }
  plan_of();

  size_t next = 0;
  int previous = reference;
  for (FrameHit& hit : hits) {
    hit.planned = offsets[next < offsets.size() ? next : (&hit - hits.data()) % offsets.size()];

    // Line 0 of the frame before, counted from its start of frame
    auto before_seen = [&]() {
      const int before = frame_of_plan(env, previous);
      return before >= 0 && map_line_of(env, depth, before, 0) != nullptr;
    };
    while (!before_seen() && tick(env, depth)) {
    }
    while (frame_of_plan(env, hit.plan) < 0 && tick(env, depth)) {
    }
    if (env.stopped) {
      break;
    }
    const int frame = frame_of_plan(env, hit.plan);
    const InFrame& in = env.frames[frame];
    const InFrame& ref = env.frames[frame_of_plan(env, previous)];
    const uint64_t lead = map_line_of(env, depth, frame_of_plan(env, previous), 0)->first - ref.sof_cycle;
    fill_buffer(env, in.parity ? kMapBase1 : kMapBase0, cfg.width, cfg.height);
    const uint64_t release = in.sof_cycle + lead - hit.planned;
    hit.fall = release - kResetCycles;
    if (env.cycle >= hit.fall || map_line_of(env, depth, frame, 0)) {
      env.fail("frame %d.%d: line 0's map is due %llu cycles after its start of frame, too early "
               "to place the pulse",
               in.epoch, in.ordinal, static_cast<unsigned long long>(lead));
      break;
    }
    while (env.cycle < hit.fall && tick(env, depth)) {
    }
    env.assert_rst(1, true);
    for (int i = 0; i < kResetCycles; ++i) {
      tick(env, depth);
    }
    env.assert_rst(1, false);
    hit.rise = env.cycle;
    while (!map_line_of(env, depth, frame, 0) && tick(env, depth)) {
    }
    if (env.stopped) {
      break;
    }
    hit.offset = static_cast<int>(static_cast<int64_t>(map_line_of(env, depth, frame, 0)->first) -
                                  static_cast<int64_t>(hit.rise));
    hit.reached = true;
    std::printf("frame %d.%d: aresetn released at cycle %llu, line 0's first map word %d cycles "
                "later (%d planned)\n",
                in.epoch, in.ordinal, static_cast<unsigned long long>(hit.rise), hit.offset,
                hit.planned);
    if (next < offsets.size() && hit.offset == offsets[next]) {
      ++next;
    }

    // The frame's map lies after the release when its first word reaches
    // csd_tstore once the AXI side is out of reset
    depth.map_done_want[hit.plan] = hit.offset >= kAxiLeaveReset;
    previous = hit.plan;
  }
  for (size_t i = next; i < offsets.size(); ++i) {
    env.fail("release %d cycles before line 0's first map word never reached", offsets[i]);
  }

  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  depth.check_latency(cfg, true);
  env.check_counters(false);

  // Lines lost to aresetn are no overruns or DRAM errors
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  if (overrun != 0 || dram_err != 0) {
    env.fail("CNT_OVERRUN reads %u and CNT_DRAM_ERR %u after aresetn alone, expected 0", overrun,
             dram_err);
  }
  env.compare_frames();
  std::map<bool, int> done_count;
  for (const FrameHit& hit : hits) {
    if (!hit.reached) {
      continue;
    }
    const bool whole = hit.offset >= kAxiLeaveReset;
    check_hit_map(env, depth, hit, whole);
    ++done_count[whole];
  }
  std::printf("hit frames with line 0's map after the AXI side left reset: %d, before: %d\n",
              done_count[true], done_count[false]);
  depth.compare();
  return env.finish("depth_rst_axi_frame");
}

}  // namespace tb
