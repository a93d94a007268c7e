// Top-level tests of csd_depth_top and the harness entry point

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"
#include "csd_tb_stall.h"
#include "verilated.h"

namespace tb {

// csd_tb_depth_cut.cpp
int test_depth_cut_short(Env& env, Depth& depth);
int test_depth_cut_min_period(Env& env, Depth& depth);
int test_depth_cut_twice(Env& env, Depth& depth);
int test_depth_cut_twice_sizes(Env& env, Depth& depth);
int test_depth_cut_stop(Env& env, Depth& depth);
int test_depth_cut_mid_line(Env& env, Depth& depth);
// csd_tb_depth_cut_run.cpp
int test_depth_cut_tiny_sizes(Env& env, Depth& depth);
int test_depth_cut_long_sizes(Env& env, Depth& depth);
int test_depth_cut_burst(Env& env, Depth& depth);
int test_depth_cut_random(Env& env, Depth& depth);
int test_depth_cut_plane(Env& env, Depth& depth);
// csd_tb_depth_cut_hold.cpp
int test_depth_cut_hold_cmd(Env& env, Depth& depth);
int test_depth_cut_hold_disp(Env& env, Depth& depth);
int test_depth_cut_one_line_run(Env& env, Depth& depth);
int test_depth_cut_hold_sweep(Env& env, Depth& depth);
int test_depth_cut_hold_random(Env& env, Depth& depth);  // csd_tb_depth_cut_fuzz.cpp
int test_depth_cut_late_line0(Env& env, Depth& depth);  // csd_tb_depth_cut_late.cpp
int test_depth_cut_late_line0_wide(Env& env, Depth& depth);  // csd_tb_depth_cut_late.cpp
int test_depth_cut_ring(Env& env, Depth& depth);  // csd_tb_depth_cut_ring.cpp
int test_depth_map_overrun(Env& env, Depth& depth);  // csd_tb_depth_overrun.cpp
int test_depth_late_path(Env& env, Depth& depth);    // csd_tb_depth_late.cpp
int test_depth_over_max(Env& env, Depth& depth);     // csd_tb_depth_over_max.cpp
int test_depth_over_max_band(Env& env, Depth& depth);  // csd_tb_depth_over_max.cpp
int test_depth_axi_order(Env& env, Depth& depth);    // csd_tb_depth_axi_order.cpp
int test_depth_frame_done_cut(Env& env, Depth& depth);  // csd_tb_frame_done_cut.cpp
int test_depth_in_sof_skid_limit(Env& env, Depth& depth);  // csd_tb_in_skid_limit.cpp
int test_depth_dram_err_same_cycle(Env& env, Depth& depth);  // csd_tb_dram_err_same.cpp

// csd_tb_depth_stall.cpp
int test_depth_stall_frame(Env& env, Depth& depth);
int test_depth_stall_line0(Env& env, Depth& depth);
int test_depth_stall_short(Env& env, Depth& depth);
int test_depth_stall_hold(Env& env, Depth& depth);
int test_depth_window_start(Env& env, Depth& depth);
int test_depth_window_second(Env& env, Depth& depth);
#ifdef CSD_TB_LAYOUT
int test_depth_layout(Env& env, Depth& depth);  // csd_tb_depth_layout.cpp
#endif
// csd_tb_regmap.cpp
int test_depth_reg_map(Env& env, Depth& depth);
int test_depth_apb_after_reset(Env& env, Depth& depth);
int test_depth_reg_access(Env& env, Depth& depth);
int test_depth_reg_measured(Env& env, Depth& depth);

// csd_tb_depth_random.cpp
int test_depth_random_a(Env& env, Depth& depth);
int test_depth_random_b(Env& env, Depth& depth);
int test_depth_random_small(Env& env, Depth& depth);

// csd_tb_depth_rst_gap.cpp
int test_depth_rst_apb_sof(Env& env, Depth& depth);
int test_depth_rst_axi_idle(Env& env, Depth& depth);
int test_depth_rst_pipe_gap(Env& env, Depth& depth);
int test_depth_rst_pipe_held(Env& env, Depth& depth);
int test_depth_frame_done(Env& env, Depth& depth);  // csd_tb_depth_frame_done.cpp
int test_depth_rst_axi_frame(Env& env, Depth& depth);  // csd_tb_depth_rst_axi_frame.cpp

// csd_tb_stress.cpp
int test_depth_stress_period(Env& env, Depth& depth);
int test_depth_stress_small(Env& env, Depth& depth);
int test_depth_stress_dram(Env& env, Depth& depth);
int test_depth_stress_backpressure(Env& env, Depth& depth);
int test_depth_stress_regs(Env& env, Depth& depth);

namespace {

constexpr int kResetCycles = 16;
constexpr uint64_t kMapBase0 = 0x130000000ull;
constexpr uint64_t kMapBase1 = 0x140000000ull;

TestCfg small_cfg() {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  return cfg;
}

TestCfg full_cfg() {
  TestCfg cfg;
  cfg.width = 256;
  cfg.height = 128;
  cfg.period = 832;
  cfg.out_delay = 48 * 832;
  cfg.gap_lines = 56;
  return cfg;
}

// Reset, scene and registers
const csd::Scene* start(Env& env, Depth& depth, TestCfg& cfg, const char* scene_name, bool map_en,
                        uint32_t irq_enable = 0) {
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene(scene_name, cfg.width, cfg.height);
  if (!scene) {
    return nullptr;
  }
  cfg.regs = scene->regs;
  cfg.prior_en = cfg.prior_en || scene->regs.prior_en;
  env.program(cfg);
  depth.program_map(map_en, kMapBase0, kMapBase1);
  if (irq_enable) {
    depth.write(REG_IRQ_ENABLE, irq_enable);
  }
  return scene;
}

FramePlan frame_of(const TestCfg& cfg, const csd::Scene* scene, int index) {
  FramePlan plan;
  const size_t n = scene->frames.size();
  plan.image = &scene->frames[index % n];
  plan.truth = index % n < scene->truth.size() ? &scene->truth[index % n] : nullptr;
  plan.gap_lines = cfg.gap_lines;
  return plan;
}

void expect_reg(Env& env, const char* name, uint32_t addr, uint32_t want, bool want_err = false) {
  bool slverr = false;
  const uint32_t got = env.apb_read(addr, &slverr);
  if (got != want || slverr != want_err) {
    env.fail("register %s (0x%03x) reads 0x%08x pslverr %d, expected 0x%08x pslverr %d", name, addr,
             got, slverr ? 1 : 0, want, want_err ? 1 : 0);
  }
}

// Map snapshots on the way may carry it a few cycles past the point
bool run_to(Env& env, Depth& depth, int plan, int line, int pixel) {
  const uint64_t when = env.plans[plan].start + static_cast<uint64_t>(line) * env.cfg.period + pixel;
  while (env.cycle < when && !env.stopped) {
    depth.take_due();
    env.tick();
  }
  return !env.stopped;
}

int finish(Env& env, Depth& depth, const char* name) {
  env.compare_frames();
  depth.compare();
  return env.finish(name);
}

// Checks shared by the tests
int stream_and_check(Env& env, Depth& depth, const TestCfg& cfg, const char* name,
                     bool ready_always, bool counters_clean) {
  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  depth.check_latency(cfg, ready_always);
  env.check_counters(counters_clean);
  return finish(env, depth, name);
}

void report_first_access(Env& env, Depth& depth, int which, const char* reset) {
  const uint64_t release = env.rst_edge[which];
  auto show = [&](const char* channel, uint64_t at) {
    if (at > release) {
      std::printf("first AXI %s request after %s: %llu cycles after its release\n", channel, reset,
                  static_cast<unsigned long long>(at - release));
    } else {
      std::printf("no AXI %s request after %s\n", channel, reset);
    }
  };
  show("write", depth.first_aw_after[which]);
  show("read", depth.first_ar_after[which]);
}

// Tests

int test_smoke(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", false);
  if (!scene) {
    return finish(env, depth, "depth_smoke");
  }
  expect_reg(env, "ID", REG_ID, 0x43530100);
  expect_reg(env, "FRAME_W", REG_FRAME_W, cfg.width);
  expect_reg(env, "MAP_BASE1_HI", kRegMapBase1Hi, static_cast<uint32_t>(kMapBase1 >> 32));
  expect_reg(env, "CTRL", REG_CTRL, cfg.prior_en ? kCtrlPrior : 0);
  for (int f = 0; f < 2; ++f) {
    env.plan_frame(frame_of(cfg, scene, f));
  }
  return stream_and_check(env, depth, cfg, "depth_smoke", true, true);
}

int test_backpressure(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true);
  if (!scene) {
    return finish(env, depth, "depth_backpressure");
  }
  env.sinks[DS_DISP].ready_always = false;
  env.sinks[DS_DISP].ready_percent = 50;
  env.sinks[DS_CMD].ready_always = false;
  env.sinks[DS_CMD].ready_percent = 80;
  int second = 0;
  for (int f = 0; f < 2; ++f) {
    FramePlan plan = frame_of(cfg, scene, f);
    plan.skew = -30;
    second = env.plan_frame(plan);
  }
  // Each stream stopped for a line period
  if (!run_to(env, depth, second, 60, 0)) {
    return finish(env, depth, "depth_backpressure");
  }
  env.sinks[DS_DISP].ready_percent = 0;
  env.run(cfg.period);
  env.sinks[DS_DISP].ready_percent = 50;
  if (!run_to(env, depth, second, 70, 0)) {
    return finish(env, depth, "depth_backpressure");
  }
  env.sinks[DS_CMD].ready_percent = 0;
  env.run(cfg.period);
  env.sinks[DS_CMD].ready_percent = 80;
  return stream_and_check(env, depth, cfg, "depth_backpressure", false, true);
}

int test_stream_stall(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true);
  if (!scene) {
    return finish(env, depth, "depth_stream_stall");
  }
  // The frame after each stalled one shows where that one ends
  const int first = env.plan_frame(frame_of(cfg, scene, 0));
  const int second = env.plan_frame(frame_of(cfg, scene, 1));
  const int third = env.plan_frame(frame_of(cfg, scene, 2));
  env.plan_frame(frame_of(cfg, scene, 3));
  depth.snapshot_after_drop = true;
  env.frames_may_end_early = true;
  env.watchdog_extra_periods = cfg.height + cfg.gap_lines;
  env.stall_checked[DS_DISP] = true;
  env.stall_checked[DS_CMD] = true;

  // Six line periods of backlog on one stream while the other one's sink
  // stays ready, then the other way round. Each stall starts at the release
  // time of line 12 and takes the stream outside its window, so it ends that
  // frame early as interface.rst describes under output backpressure.
  constexpr int kStallPeriods = 6;
  env.sinks[DS_DISP].ready_always = false;
  env.sinks[DS_CMD].ready_always = false;
  if (!run_to(env, depth, first, 60, 0)) {
    return finish(env, depth, "depth_stream_stall");
  }
  env.sinks[DS_DISP].ready_percent = 0;
  env.run(kStallPeriods * cfg.period);
  env.sinks[DS_DISP].ready_percent = 100;
  if (!run_to(env, depth, second, 60, 0)) {
    return finish(env, depth, "depth_stream_stall");
  }
  env.sinks[DS_CMD].ready_percent = 0;
  env.run(kStallPeriods * cfg.period);
  env.sinks[DS_CMD].ready_percent = 100;

  // The command stream again at the end of the third frame, for three line
  // periods from the release time of line 61. Line 61 is next needed at the
  // check of line 0 of the fourth frame, so lines 61 to 63 leave late but
  // whole.
  if (!run_to(env, depth, third, 61 + 48, 0)) {
    return finish(env, depth, "depth_stream_stall");
  }
  env.sinks[DS_CMD].ready_percent = 0;
  env.run(3 * cfg.period);
  env.sinks[DS_CMD].ready_percent = 100;

  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  depth.check_latency(cfg, false);
  env.compare_frames();

  // Both streams line by line against the model
  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  std::map<int, csd::DepthFrame> model;
  auto line_of = [&](int stream, int f, int y, std::vector<uint32_t>* beats, bool* err) {
    if (f >= static_cast<int>(env.expected.size()) || !env.frames[f].compare) {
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
  int overruns = 0;
  for (int s = 0; s < DS_COUNT; ++s) {
    StallStream stream;
    stream.stream = s;
    stream.name = depth.name(s);
    stream.lines = &depth.sinks[s].lines;
    stream.lead = cfg.width / 2 + 64;
    stream.check_ahead = cfg.width + 64;
    stream.lost_beat = 0;
    overruns += check_stall(env, stream, [&, s](int f, int y, std::vector<uint32_t>* beats,
                                                bool* err) { return line_of(s, f, y, beats, err); });
  }
  check_stall_counters(env, overruns);
  depth.compare();
  return env.finish("depth_stream_stall");
}

int test_input_errors(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true);
  if (!scene) {
    return finish(env, depth, "depth_input_errors");
  }
  env.plan_frame(frame_of(cfg, scene, 0));
  FramePlan plan = frame_of(cfg, scene, 1);
  plan.faults[30] = {Fault::short_line, cfg.width / 2};
  env.plan_frame(plan);
  env.plan_frame(frame_of(cfg, scene, 0));
  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  // A line short on both cameras counts two
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  std::printf("CNT_LINE_ERR %u (2 expected)\n", line_err);
  if (line_err != 2) {
    env.fail("CNT_LINE_ERR reads %u after one line short on both cameras, expected 2", line_err);
  }
  depth.check_latency(cfg, true);
  env.check_counters(false);
  return finish(env, depth, "depth_input_errors");
}

int test_cut_frame(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true, kIrqMapDone);
  if (!scene) {
    return finish(env, depth, "depth_cut_frame");
  }
  env.plan_frame(frame_of(cfg, scene, 0));
  // Next frame straight after the cut
  FramePlan cut = frame_of(cfg, scene, 1);
  cut.lines_sent = 40;
  cut.gap_lines = 0;
  env.plan_frame(cut);
  // Next frame at the usual cadence. csd_in learns of the missing lines only
  // from its tuser[0], so the lower lines of the cut frame may leave late.
  cut = frame_of(cfg, scene, 0);
  cut.lines_sent = 40;
  cut.gap_lines = cfg.gap_lines + cfg.height - cut.lines_sent;
  cut.late_lines_ok = true;
  env.plan_frame(cut);
  env.plan_frame(frame_of(cfg, scene, 1));
  env.plan_frame(frame_of(cfg, scene, 0));
  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  std::printf("CNT_LINE_ERR %u (2 expected, one per frame closed by missing lines)\n", line_err);
  if (line_err != 2) {
    env.fail("CNT_LINE_ERR reads %u, expected 2", line_err);
  }

  // One count per late line, the same lines on both streams
  const uint32_t late_count = env.apb_read(REG_CNT_LATE_LINE);
  const auto late_disp = depth.late_lines(DS_DISP);
  std::printf("CNT_LATE_LINE %u, late lines seen: disp %zu, cmd %zu\n", late_count,
              late_disp.size(), depth.late_lines(DS_CMD).size());
  if (late_count != late_disp.size()) {
    env.fail("CNT_LATE_LINE reads %u with %zu late lines on disp", late_count, late_disp.size());
  }
  if (late_disp != depth.late_lines(DS_CMD)) {
    env.fail("disp and cmd have different late lines");
  }
  depth.check_latency(cfg, true);
  env.check_counters(false);
  return finish(env, depth, "depth_cut_frame");
}

int test_rst_pipe(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true);
  if (!scene) {
    return finish(env, depth, "depth_rst_pipe");
  }
  env.plan_frame(frame_of(cfg, scene, 0));
  FramePlan cut = frame_of(cfg, scene, 1);
  cut.compare = false;
  cut.expect_lines = 0;
  const int cut_plan = env.plan_frame(cut);
  env.plan_frame(frame_of(cfg, scene, 0));
  env.plan_frame(frame_of(cfg, scene, 1));

  // During line 12 of the cut frame on the streams and to DRAM. A camera
  // pixel and an APB access come in the first cycle after release.
  if (!run_to(env, depth, cut_plan, 60, 100)) {
    return finish(env, depth, "depth_rst_pipe");
  }
  env.assert_rst(0, true);
  env.run(kResetCycles);
  env.assert_rst(0, false);
  expect_reg(env, "OUT_DELAY in the first cycle after rst_n", REG_OUT_DELAY, cfg.out_delay);
  expect_reg(env, "CTRL after rst_n", REG_CTRL, (cfg.prior_en ? kCtrlPrior : 0) | kCtrlMap);
  expect_reg(env, "MAP_BASE0_LO after rst_n", kRegMapBase0Lo, static_cast<uint32_t>(kMapBase0));
  const int result = stream_and_check(env, depth, cfg, "depth_rst_pipe", true, true);
  report_first_access(env, depth, 0, "rst_n");
  return result;
}

// aresetn against the map stream. A line of the map is lost when it has a
// word between the fall of aresetn and the AXI side leaving reset, or an
// unanswered write at the fall. Every other line must be in DRAM as it left
// on the disparity stream.
constexpr int kAxiLeaveReset = 6;  // aresetn release to the AXI side out of reset
// Last map word of a line to its B response, with margin, while the DRAM
// model answers within 17 cycles and is always ready
constexpr int kMapWriteMargin = 128;

struct MapHit {
  int plan = 0;
  int line = 0;
  int offset = 0;  // first map word of the line minus the release of aresetn
  uint64_t fall = 0;
  uint64_t rise = 0;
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

// Runs until the first map word of the line has been seen
const MapLineRec* run_to_map_line(Env& env, Depth& depth, int plan, int line) {
  while (!env.stopped) {
    const int frame = frame_of_plan(env, plan);
    if (frame >= 0) {
      const MapLineRec* rec = map_line_of(env, depth, frame, line);
      if (rec) {
        return rec;
      }
    }
    depth.take_due();
    env.tick();
  }
  return nullptr;
}

// Lines of a hit frame clear of every pulse must be in DRAM as they left on
// the disparity stream
void check_hit_lines(Env& env, Depth& depth, const std::vector<MapHit>& hits, int plan) {
  const int frame = frame_of_plan(env, plan);
  if (frame < 0 || frame >= static_cast<int>(depth.snaps.size()) || !depth.snaps[frame].taken) {
    env.fail("hit frame of plan %d has no map snapshot", plan);
    return;
  }
  const InFrame& in = env.frames[frame];
  const MapSnapshot& snap = depth.snaps[frame];
  int clear = 0, written = 0;
  std::string near;
  for (int y = 0; y < static_cast<int>(snap.lines.size()); ++y) {
    const MapLineRec* rec = map_line_of(env, depth, frame, y);
    if (!rec || !rec->last) {
      env.fail("frame %d.%d line %d: map words not seen", in.epoch, in.ordinal, y);
      continue;
    }
    bool is_clear = true;
    for (const MapHit& hit : hits) {
      const bool after = rec->first >= hit.rise + kAxiLeaveReset;
      const bool before = rec->last + kMapWriteMargin <= hit.fall;
      is_clear = is_clear && (after || before);
    }
    const EyeLineRec* sent = nullptr;
    for (const EyeLineRec& line : depth.sinks[DS_DISP].lines) {
      if (line.epoch == in.epoch && line.frame == in.ordinal && line.line == y) {
        sent = &line;
      }
    }
    if (!sent || static_cast<int>(sent->pix.size()) * 2 != static_cast<int>(snap.lines[y].size())) {
      env.fail("frame %d.%d line %d: no whole disparity line to compare the map with", in.epoch,
               in.ordinal, y);
      continue;
    }
    bool same = true;
    for (size_t x = 0; x < sent->pix.size(); ++x) {
      same = same && snap.lines[y][2 * x] == (sent->pix[x] & 0xFF) &&
             snap.lines[y][2 * x + 1] == ((sent->pix[x] >> 8) & 0xFF);
    }
    if (is_clear) {
      ++clear;
      if (!same) {
        env.fail("frame %d.%d map line %d (words at cycles %llu to %llu) differs from its "
                 "disparity line, clear of every aresetn pulse",
                 in.epoch, in.ordinal, y, static_cast<unsigned long long>(rec->first),
                 static_cast<unsigned long long>(rec->last));
      }
    } else {
      written += same ? 1 : 0;
      near += " " + std::to_string(y) + (same ? "(written)" : "(lost)");
    }
  }
  std::printf("frame %d.%d: %d lines clear of the pulses, lines near a pulse:%s, %d of them "
              "written\n",
              in.epoch, in.ordinal, clear, near.c_str(), written);
}

int test_rst_axi(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true);
  if (!scene) {
    return finish(env, depth, "depth_rst_axi");
  }
  env.plan_frame(frame_of(cfg, scene, 0));
  FramePlan hit = frame_of(cfg, scene, 1);
  hit.compare = false;
  hit.expect_lines = cfg.height;
  hit.prior_write_failed = true;
  const int hit_plan = env.plan_frame(hit);
  env.plan_frame(frame_of(cfg, scene, 0));
  env.plan_frame(frame_of(cfg, scene, 1));
  // Map writes cut, no MAP_DONE
  depth.map_done_want[hit_plan] = false;

  // Released about when the map write of the hit frame's line 16 would
  // start, after its prior reads. An APB access comes in the first cycle.
  if (!run_to(env, depth, hit_plan, 63, 65)) {
    return finish(env, depth, "depth_rst_axi");
  }
  MapHit pulse;
  pulse.plan = hit_plan;
  pulse.fall = env.cycle;
  env.assert_rst(1, true);
  env.run(kResetCycles);
  env.assert_rst(1, false);
  pulse.rise = env.cycle;
  expect_reg(env, "CTRL in the first cycle after aresetn", REG_CTRL, kCtrlPrior | kCtrlMap);
  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  depth.check_latency(cfg, true);
  env.check_counters(false);

  // Lines lost to aresetn are no overruns or DRAM errors, and the hit
  // frame's other lines are written
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  if (overrun != 0 || dram_err != 0) {
    env.fail("CNT_OVERRUN reads %u and CNT_DRAM_ERR %u after aresetn alone, expected 0", overrun,
             dram_err);
  }
  check_hit_lines(env, depth, {pulse}, hit_plan);
  env.compare_frames();
  env.check_prior_memory();
  depth.compare();
  report_first_access(env, depth, 1, "aresetn");
  return env.finish("depth_rst_axi");
}

// Predicted cycle of the first map word of a line, from the line before and
// the same two lines of the last frame of the same image
uint64_t predict_map_line(const Env& env, const Depth& depth, int plan, int line,
                          const MapLineRec& before) {
  const int frame = frame_of_plan(env, plan);
  for (int f = frame - 1; f >= 0; --f) {
    if (env.frames[f].epoch != env.epoch || env.plans[env.frames[f].plan].image != env.plans[plan].image) {
      continue;
    }
    const MapLineRec* ref_before = map_line_of(env, depth, f, line - 1);
    const MapLineRec* ref = map_line_of(env, depth, f, line);
    if (ref_before && ref) {
      return before.first + (ref->first - ref_before->first);
    }
  }
  return before.first + env.cfg.period;
}

int test_rst_axi_sweep(Env& env, Depth& depth) {
  TestCfg cfg = full_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true, kIrqMapDone);
  if (!scene) {
    return finish(env, depth, "depth_rst_axi_sweep");
  }

  // Releases from 100 cycles before the first word of a line to past its
  // second burst (word 16) and its last word. The walker's pace varies by a
  // cycle or two between lines, so an offset that the prediction misses is
  // tried again on the next hit line. Hit frames alternate with whole ones.
  const std::vector<int> offsets = {100, kAxiLeaveReset + 1, kAxiLeaveReset, kAxiLeaveReset - 1,
                                    1,   0,                  -1,             -40,
                                    -122, -128,              -134,           -280};
  constexpr int kHitFrames = 2;
  constexpr int kFirstHitLine = 12;
  constexpr int kHitSpacing = 10;
  const int hits_per_frame = (cfg.height - kFirstHitLine) / kHitSpacing + 1;
  std::vector<int> hit_plans;
  env.plan_frame(frame_of(cfg, scene, 0));
  for (int h = 0; h < kHitFrames; ++h) {
    FramePlan hit = frame_of(cfg, scene, 0);
    hit.compare = false;
    hit.expect_lines = cfg.height;
    hit.prior_write_failed = true;
    hit_plans.push_back(env.plan_frame(hit));
    depth.map_done_want[hit_plans.back()] = false;
    env.plan_frame(frame_of(cfg, scene, 0));
  }
  env.plan_frame(frame_of(cfg, scene, 0));

  // Once every offset has been reached, the remaining hit lines go round the
  // list again, so that every hit frame is hit
  std::vector<MapHit> hits;
  size_t next = 0;
  for (int slot = 0; slot < kHitFrames * hits_per_frame; ++slot) {
    MapHit hit;
    hit.plan = hit_plans[slot / hits_per_frame];
    hit.line = kFirstHitLine + kHitSpacing * (slot % hits_per_frame);
    hit.offset = next < offsets.size() ? offsets[next] : offsets[slot % offsets.size()];
    if (slot % hits_per_frame == 0) {
      // Both map buffers to a pattern that no map line can hold, so that a
      // line that is not written cannot pass for one
      while (frame_of_plan(env, hit.plan) < 0 && !env.stopped) {
        depth.take_due();
        env.tick();
      }
      for (uint64_t base : {kMapBase0, kMapBase1}) {
        for (int y = 0; y < cfg.height; ++y) {
          const uint64_t addr = csd::map_line_addr(base, y, kBuildW);
          for (int i = 0; i < 2 * cfg.width; i += 16) {
            env.dram.mem[addr + i].assign(16, 0xEE);
          }
        }
      }
    }
    const MapLineRec* before = run_to_map_line(env, depth, hit.plan, hit.line - 1);
    if (!before) {
      return finish(env, depth, "depth_rst_axi_sweep");
    }
    const uint64_t release = predict_map_line(env, depth, hit.plan, hit.line, *before) - hit.offset;
    hit.fall = release - kResetCycles;
    while (env.cycle < hit.fall && !env.stopped) {
      depth.take_due();
      env.tick();
    }
    env.assert_rst(1, true);
    env.run(kResetCycles);
    env.assert_rst(1, false);
    hit.rise = env.cycle;
    const MapLineRec* rec = run_to_map_line(env, depth, hit.plan, hit.line);
    if (!rec) {
      return finish(env, depth, "depth_rst_axi_sweep");
    }
    const int64_t got = static_cast<int64_t>(rec->first) - static_cast<int64_t>(hit.rise);
    const int frame = frame_of_plan(env, hit.plan);
    std::printf("aresetn released at cycle %llu: line %d of frame %d.%d starts its map %lld "
                "cycles later (%d planned)\n",
                static_cast<unsigned long long>(hit.rise), hit.line, env.frames[frame].epoch,
                env.frames[frame].ordinal, static_cast<long long>(got), hit.offset);
    hits.push_back(hit);
    if (next < offsets.size() && got == hit.offset) {
      ++next;
    }
  }
  for (size_t i = next; i < offsets.size(); ++i) {
    env.fail("release %d cycles before the first map word of a line never reached", offsets[i]);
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
  for (int plan : hit_plans) {
    check_hit_lines(env, depth, hits, plan);
  }
  env.compare_frames();
  env.check_prior_memory();
  depth.compare();
  report_first_access(env, depth, 1, "aresetn");
  return env.finish("depth_rst_axi_sweep");
}

// rst_n alone against the write queues of csd_tstore_axi, which stays out of
// reset. Each pulse falls after a chosen number of words of a map burst or of
// a prior row has gone to csd_tstore, and the frame after it must write its
// map and its prior in step. With stall set, every AXI channel is held off
// from shortly before the burst until after the release, so that the queues
// hold more words than the quiesce lasts cycles.
constexpr int kShortReset = 8;  // the least rst_n pulse of the specification

struct PipeHit {
  bool map = true;  // a map burst, else a prior row
  int words = 0;    // words of the burst seen before the fall
  bool stall = false;
};

// Prior buffer of a frame as it stood before the next pulse
struct PriorSnap {
  int frame = -1;
  std::map<uint64_t, uint8_t> bytes;
};

// Runs until the map line has passed the given number of words
bool run_to_map_word(Env& env, Depth& depth, int plan, int line, int words) {
  while (!env.stopped) {
    const int frame = frame_of_plan(env, plan);
    if (frame >= 0) {
      const MapLineRec* rec = map_line_of(env, depth, frame, line);
      if (rec && rec->words >= words) {
        return true;
      }
    }
    depth.take_due();
    env.tick();
  }
  return false;
}

// Runs until the dense prior row of the frame has reached the column
bool run_to_prior_col(Env& env, Depth& depth, int plan, int row, int col) {
  while (!env.stopped) {
    const int frame = frame_of_plan(env, plan);
    if (frame >= 0 && !env.stage_tx[ST_DENSE].empty()) {
      const Tx& tx = env.stage_tx[ST_DENSE].back();
      if (tx.parity == env.frames[frame].parity && tx.row == row && tx.col >= col &&
          tx.cycle > env.frames[frame].sof_cycle) {
        return true;
      }
    }
    depth.take_due();
    env.tick();
  }
  return false;
}

void check_prior_snap(Env& env, const PriorSnap& snap) {
  if (snap.frame < 0 || snap.frame >= static_cast<int>(env.expected.size())) {
    env.fail("prior snapshot of frame %d has no model result", snap.frame);
    return;
  }
  const InFrame& in = env.frames[snap.frame];
  int bad = 0, checked = 0;
  for (const csd::PriorTx& t : env.expected[snap.frame].dense) {
    const uint64_t addr = env.dram.base[in.parity] + static_cast<uint64_t>(t.row) * kPriorStride + 2 * t.col;
    const int want_lr = t.lr_valid ? std::min(t.lr_d, 254) : 255;
    const int want_rl = t.rl_valid ? std::min(t.rl_d, 254) : 255;
    const auto lr = snap.bytes.find(addr);
    const auto rl = snap.bytes.find(addr + 1);
    ++checked;
    if (lr == snap.bytes.end() || rl == snap.bytes.end() || lr->second != want_lr ||
        rl->second != want_rl) {
      if (bad < 4) {
        std::printf("  mismatch prior buffer %d frame %d.%d row %d col %d\n", in.parity, in.epoch,
                    in.ordinal, t.row, t.col);
      }
      ++bad;
    }
  }
  std::printf("prior buffer %d before the next pulse: %d of %d samples differ from frame %d.%d\n",
              in.parity, bad, checked, in.epoch, in.ordinal);
  if (bad || checked == 0) {
    env.fail("prior buffer %d of frame %d.%d: %d of %d samples differ", in.parity, in.epoch,
             in.ordinal, bad, checked);
  }
}

int test_rst_pipe_sweep(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true, kIrqMapDone);
  if (!scene) {
    return finish(env, depth, "depth_rst_pipe_sweep");
  }

  // At W 128 a map line is one burst of 16 words and a prior row one of 4
  const std::vector<PipeHit> hits = {
      {true, 7, false}, {true, 3, true},   {true, 7, true},  {true, 11, true},
      {true, 15, true}, {false, 1, false}, {false, 2, true}, {false, 3, true},
  };
  constexpr int kMapLine = 8;        // written while input line 56 comes in
  constexpr int kPriorRow = 10;      // written after input line 40
  constexpr int kStallBefore = 24;   // cycles of stall before word 0 of a map line
  constexpr int kStallAfter = 40;    // cycles of stall after the release
  const int map_words = cfg.width / 8;
  const int prior_cols = cfg.width / 4;

  // Each hit frame is the second of its epoch, so it reads a prior and writes
  // one. The whole frame after it is compared, map included, and its prior
  // buffer is kept before the next pulse.
  std::vector<int> hit_plans;
  std::vector<int> after_plans;
  env.plan_frame(frame_of(cfg, scene, 0));
  for (size_t h = 0; h < hits.size(); ++h) {
    FramePlan hit = frame_of(cfg, scene, 1);
    hit.compare = false;
    hit.expect_lines = 0;
    hit_plans.push_back(env.plan_frame(hit));
    after_plans.push_back(env.plan_frame(frame_of(cfg, scene, 0)));
  }
  env.plan_frame(frame_of(cfg, scene, 1));

  std::vector<PriorSnap> prior_snaps;
  for (size_t h = 0; h < hits.size(); ++h) {
    const PipeHit& hit = hits[h];
    const int plan = hit_plans[h];
    bool reached = false;
    if (hit.map) {
      reached = run_to_map_word(env, depth, plan, kMapLine - 1, map_words);
      const int frame = frame_of_plan(env, plan);
      const MapLineRec* before = frame >= 0 ? map_line_of(env, depth, frame, kMapLine - 1) : nullptr;
      if (reached && before && hit.stall) {
        const uint64_t stall_at =
            predict_map_line(env, depth, plan, kMapLine, *before) - kStallBefore;
        while (env.cycle < stall_at && !env.stopped) {
          depth.take_due();
          env.tick();
        }
        env.dram.ready_percent = 0;
      }
      reached = reached && run_to_map_word(env, depth, plan, kMapLine, hit.words);
    } else {
      if (hit.stall) {
        reached = run_to_prior_col(env, depth, plan, kPriorRow, 0);
        env.dram.ready_percent = 0;
      }
      reached = run_to_prior_col(env, depth, plan, kPriorRow, std::min(8 * hit.words, prior_cols - 1));
    }
    if (!reached) {
      env.fail("hit %zu: the %s burst was never reached", h, hit.map ? "map" : "prior");
      return finish(env, depth, "depth_rst_pipe_sweep");
    }

    // The quiesce reaches csd_tstore_axi 2 cycles after the fall, so a word
    // more may still be queued
    const int frame = frame_of_plan(env, plan);
    std::printf("rst_n falls at cycle %llu after %d words of %s of frame %d.%d%s\n",
                static_cast<unsigned long long>(env.cycle), hit.words,
                hit.map ? "map line 8" : "prior row 10", env.frames[frame].epoch,
                env.frames[frame].ordinal, hit.stall ? ", AXI stalled" : "");
    env.assert_rst(0, true);
    env.run(kShortReset);
    env.assert_rst(0, false);
    if (hit.stall) {
      env.run(kStallAfter);
      env.dram.ready_percent = 100;
    }

    // Prior buffer of the whole frame after the pulse, just before the next
    // hit frame starts
    const int after = after_plans[h];
    if (!run_to(env, depth, after, cfg.height + cfg.gap_lines - 2, 0)) {
      return finish(env, depth, "depth_rst_pipe_sweep");
    }
    PriorSnap snap;
    snap.frame = frame_of_plan(env, after);
    if (snap.frame >= 0) {
      const uint64_t base = env.dram.base[env.frames[snap.frame].parity];
      for (int row = 0; row < cfg.height / 4; ++row) {
        for (int i = 0; i < 2 * prior_cols; ++i) {
          const uint64_t addr = base + static_cast<uint64_t>(row) * kPriorStride + i;
          snap.bytes[addr] = env.dram.peek(addr);
        }
      }
    }
    prior_snaps.push_back(snap);
  }

  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  depth.check_latency(cfg, true);
  env.check_counters(false);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  if (overrun != 0 || dram_err != 0) {
    env.fail("CNT_OVERRUN reads %u and CNT_DRAM_ERR %u after rst_n alone, expected 0", overrun,
             dram_err);
  }
  env.compare_frames();
  for (const PriorSnap& snap : prior_snaps) {
    check_prior_snap(env, snap);
  }
  env.check_prior_memory();
  depth.compare();
  report_first_access(env, depth, 0, "rst_n");
  return env.finish("depth_rst_pipe_sweep");
}

int test_rst_apb(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true, kIrqMapDone);
  if (!scene) {
    return finish(env, depth, "depth_rst_apb");
  }
  const int first = env.plan_frame(frame_of(cfg, scene, 0));
  env.plan_frame(frame_of(cfg, scene, 1));
  env.plan_frame(frame_of(cfg, scene, 0));

  // During line 32 of the first frame. The frame keeps its parameter set, so
  // its map completes and raises MAP_DONE.
  if (!run_to(env, depth, first, 80, 40)) {
    return finish(env, depth, "depth_rst_apb");
  }
  env.assert_rst(2, true);
  env.run(kResetCycles);
  env.assert_rst(2, false);
  expect_reg(env, "ID in the first cycle after presetn", REG_ID, 0x43530100);
  expect_reg(env, "OUT_DELAY after presetn", REG_OUT_DELAY, 151104);
  expect_reg(env, "CTRL after presetn", REG_CTRL, 0);
  expect_reg(env, "MAP_BASE0_LO after presetn", kRegMapBase0Lo, 0);
  expect_reg(env, "MAP_BASE1_HI after presetn", kRegMapBase1Hi, 0);
  expect_reg(env, "IRQ_ENABLE after presetn", REG_IRQ_ENABLE, 0);
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  depth.write(REG_IRQ_ENABLE, kIrqMapDone);
  return stream_and_check(env, depth, cfg, "depth_rst_apb", true, true);
}

int test_dram_latency(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true);
  if (!scene) {
    return finish(env, depth, "depth_dram_latency");
  }
  // Prior reads of 2.4 to 4 us, every AXI channel ready half the time
  env.dram.min_latency = 1000;
  env.dram.max_latency = 1700;
  env.dram.ready_percent = 50;
  const int rows = cfg.height / 4;
  env.plan_frame(frame_of(cfg, scene, 0));
  const int before = env.plan_frame(frame_of(cfg, scene, 1));
  FramePlan late = frame_of(cfg, scene, 0);
  late.late_rows = {rows - 2, rows - 1};
  env.plan_frame(late);

  // The last two rows of the third frame 40 line periods late. Reads return
  // in order, so the second waits behind the first.
  env.dram.late_rows = {rows - 2, rows - 1};
  env.dram.late_delay = 40 * cfg.period;
  if (!run_to(env, depth, before, cfg.height + 2, 0)) {
    return finish(env, depth, "depth_dram_latency");
  }
  env.dram.late_active = true;
  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  std::printf("CNT_LATE_PRIOR %u (2 expected)\n", late_prior);
  if (late_prior != 2) {
    env.fail("CNT_LATE_PRIOR reads %u, expected 2", late_prior);
  }
  depth.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  env.check_prior_memory();
  depth.compare();
  return env.finish("depth_dram_latency");
}

int test_offset(Env& env, Depth& depth) {
  TestCfg cfg = small_cfg();
  const csd::Scene* positive = start(env, depth, cfg, "offset_pos", true);
  const csd::Scene* negative =
      positive ? env.load_scene("offset_neg", cfg.width, cfg.height) : nullptr;
  if (!positive || !negative) {
    return finish(env, depth, "depth_offset");
  }
  const int first = env.plan_frame(frame_of(cfg, positive, 0));
  env.plan_frame(frame_of(cfg, negative, 0));
  env.plan_frame(frame_of(cfg, negative, 1));
  // New OFFSET in the gap
  if (!run_to(env, depth, first, cfg.height + 2, 0)) {
    return finish(env, depth, "depth_offset");
  }
  env.apb_write(REG_OFFSET, static_cast<uint32_t>(negative->regs.offset) & 0x1FF);
  std::printf("OFFSET %d, then %d\n", positive->regs.offset, negative->regs.offset);
  return stream_and_check(env, depth, cfg, "depth_offset", true, true);
}

int test_map(Env& env, Depth& depth) {
  TestCfg cfg = full_cfg();
  const csd::Scene* scene = start(env, depth, cfg, "slanted_planes", true, kIrqMapDone);
  if (!scene) {
    return finish(env, depth, "depth_map");
  }
  // High address bits set
  const uint64_t base0 = 0x3000A8000ull;
  const uint64_t base1 = 0x0C0000000ull;
  depth.program_map(true, base0, base1);

  // DMAX below the scene's disparities, which the depth outputs ignore
  env.apb_write(REG_DMAX, 32);
  expect_reg(env, "MAP_BASE0_LO", kRegMapBase0Lo, static_cast<uint32_t>(base0));
  expect_reg(env, "MAP_BASE0_HI", kRegMapBase0Hi, static_cast<uint32_t>(base0 >> 32));
  env.plan_frame(frame_of(cfg, scene, 0));
  const int second = env.plan_frame(frame_of(cfg, scene, 1));
  env.plan_frame(frame_of(cfg, scene, 0));
  // Map enable cleared in mid-frame takes effect at the third frame
  if (!run_to(env, depth, second, 20, 0)) {
    return finish(env, depth, "depth_map");
  }
  depth.write(REG_CTRL, cfg.prior_en ? kCtrlPrior : 0);
  std::printf("MAP_STRIDE %d bytes, buffers at 0x%llx and 0x%llx\n", csd::map_stride(kBuildW),
              static_cast<unsigned long long>(base0), static_cast<unsigned long long>(base1));
  return stream_and_check(env, depth, cfg, "depth_map", true, true);
}

struct DepthTest {
  const char* name;
  int (*fn)(Env&, Depth&);
  const char* what;
};

const std::vector<DepthTest>& depth_tests() {
  static const std::vector<DepthTest> list = {
      {"depth_smoke", test_smoke, "two frames at W 128 through csd_depth_top, map off"},
      {"depth_backpressure", test_backpressure, "random tready on disp and cmd, each stopped for a line period"},
      {"depth_stream_stall", test_stream_stall, "each stream stopped for six line periods while the other's sink is ready"},
      {"depth_stall_frame", test_depth_stall_frame, "both streams stopped from line 12 of a frame to the end of the next one, map on"},
      {"depth_stall_line0", test_depth_stall_line0, "each stream in turn stopped at line 61 until past the check of line 0 of the next frame, map on"},
      {"depth_stall_short", test_depth_stall_short, "each stream in turn stopped at line 13 of a frame cut after 20 lines and followed at once by the next, map on"},
      {"depth_stall_hold", test_depth_stall_hold, "the command stream stopped at line 10 for 4.5 line periods, within its window while camera line 62 starts, map on"},
      {"depth_window_start", test_depth_window_start, "W 64 at the least line period, the command stream's line 13 ending -2 to 3 cycles from the check of line 18, which needs it"},
      {"depth_window_second", test_depth_window_second, "frames cut after 8 lines, the command stream still finishing line 1 of one 1 to 20 cycles after the check of line 0 of the next"},
      {"depth_input_errors", test_input_errors, "a line short on both cameras in mid-frame"},
      {"depth_in_sof_skid_limit", test_depth_in_sof_skid_limit, "frames cut by the next tuser[0] 50, 64, 62 and 60 pixels before the end of a line without tlast, each next frame whole"},
      {"depth_cut_frame", test_cut_frame, "frames cut short by missing lines, the next frame at once or at the usual cadence"},
      {"depth_cut_short", test_depth_cut_short, "frames cut after 16, 17, 31, 5 and 15 lines, each followed by a whole frame"},
      {"depth_cut_min_period", test_depth_cut_min_period, "W 64 at P 206: cut after 17 lines and by a mid-line tuser[0] after 19, 23, 27 and 31 lines, each followed at once by a whole frame"},
      {"depth_cut_twice", test_depth_cut_twice, "two frames closed by missing lines in a row (30 and 4, 20 and 2, 20 and 18 lines), then a whole frame, all at once"},
      {"depth_cut_twice_sizes", test_depth_cut_twice_sizes, "64 x 48 closed after 46 lines, 64 x 32 cut by a mid-line tuser[0] in line 17, then 32 x 16 and 64 x 32 whole, the first three at once"},
      {"depth_cut_stop", test_depth_cut_stop, "frames that stop after 17, 24 and 31 lines, the next frame at its usual time"},
      {"depth_cut_mid_line", test_depth_cut_mid_line, "W 96 at P 310: tuser[0] in mid-line of lines 17, 23 and 30, the next frame whole"},
      {"depth_cut_tiny_sizes", test_depth_cut_tiny_sizes, "64 x 48 closed after 30 lines, 32 x 16 after 4, then 96 x 32 and 64 x 48 whole, the first three at once, OFFSET, DMAX, map enable and map bases changed at every frame"},
      {"depth_cut_long_sizes", test_depth_cut_long_sizes, "as depth_cut_tiny_sizes with 32 x 32 cut by a mid-line tuser[0] in line 16 second"},
      {"depth_cut_burst", test_depth_cut_burst, "a frame closed after 30 lines, seven frames of one to three lines of four sizes, three of them cut in mid-line, one closed after 20 lines, then two whole frames, a new set at every frame"},
      {"depth_cut_random", test_depth_cut_random, "four seeded runs of twelve frames, each whole or closed at a random line, some in mid-line, of random size and set, each run ending with two whole frames"},
      {"depth_cut_plane", test_depth_cut_plane, "const_plane at W 64 and P 300, one set, map off: a whole frame, frames closed after 20 and 2 lines at once, then two whole frames"},
      {"depth_cut_hold_cmd", test_depth_cut_hold_cmd, "W 64 at P 128: a frame cut in line 18 after 58 pixels, the command sink held from the first beat of line 14 until 37 cycles after the check of the next frame's line 0, the disparity sink ready, map on"},
      {"depth_cut_hold_disp", test_depth_cut_hold_disp, "as depth_cut_hold_cmd with the disparity sink held and the command sink ready"},
      {"depth_cut_one_line_run", test_depth_cut_one_line_run, "W 64 at P 128, every sink ready: a frame cut in line 27 after 58 pixels, two frames of one line cut after 58 pixels, then two whole frames, map on"},
      {"depth_cut_hold_sweep", test_depth_cut_hold_sweep, "W 64 and 128: frames cut in lines 17 to 19 with one sink held from lines 12 to 18 until 100 cycles before to 100 after the check of the next line 0, and runs of one to four one-line frames, map on"},
      {"depth_cut_hold_random", test_depth_cut_hold_random, "random runs of 6 to 12 frames, whole or closed early in a random line, with zero to two holds of one stream per frame, map on, on fixed seeds or +fuzz_seeds=A,B"},
      {"depth_cut_late_line0", test_depth_cut_late_line0, "W 64 and 128: frames cut in lines 17 to 19 followed by one or two one-line frames and a whole frame at once, one sink held from lines 12 to 18 across the late check of a one-line frame's line 0, the next line 0 due 9 cycles before to 20 after that check at W 64, map on"},
      {"depth_cut_late_line0_wide", test_depth_cut_late_line0_wide, "outside make test: as depth_cut_late_line0 at W 64 with two one-line frames, either sink held from the cut frame's last line, D's line 0 due every third cycle from 9 before the check to 20 after it and thirteen releases from 40 cycles before the check to 40 after it"},
      {"depth_cut_ring", test_depth_cut_ring, "the input of cut_ring with both sinks ready and the map on: W 128, OUT_DELAY 49 P, two whole frames, a frame of 19 to 23 lines and four or five of 5 to 9 lines, each cut 1 to 8 pixels before the end of its last line, then a whole frame, as drawn and with OUT_DELAY lowered to put a frame at csd_in's ring bound and one cycle past it"},
      {"depth_rst_pipe", test_rst_pipe, "rst_n alone while lines leave and go to DRAM"},
      {"depth_rst_axi", test_rst_axi, "aresetn alone while map and prior writes are in flight"},
      {"depth_rst_axi_sweep", test_rst_axi_sweep, "aresetn released at twelve points of the map stream at W 256, from 100 cycles before a line's first map word to past its last"},
      {"depth_rst_pipe_sweep", test_rst_pipe_sweep, "rst_n of 8 cycles after 1 to 15 words of a map burst or a prior row, some with the AXI channels stalled"},
      {"depth_rst_apb", test_rst_apb, "presetn alone while a frame leaves"},
      {"depth_dram_latency", test_dram_latency, "prior reads of 1,000 to 1,700 cycles, two rows late, AXI ready half the time"},
      {"depth_dram_err_same_cycle", test_depth_dram_err_same_cycle, "every prior read and write of a frame answered with an error, each map write response 0, -1, 1, -2 and 2 cycles from a prior read error's last beat, map on"},
      {"depth_offset", test_offset, "OFFSET of +16, then -20"},
      {"depth_map", test_map, "map at W 256 to both buffers with MAP_DONE, then map enable cleared, DMAX 32"},
      {"depth_map_overrun", test_depth_map_overrun, "map at W 256 with WREADY, AWREADY and both held low for 6 to 7 line periods, each hold from the second burst of a line"},
      {"depth_late_path", test_depth_late_path, "OUT_DELAY lowered frame by frame until paths meet the walker's deadline, one cycle in time and one cycle late, with the map and MAP_DONE of late lines"},
      {"depth_over_max", test_depth_over_max, "two frames of 128 lines at OUT_DELAY 79 P, above OUT_DELAY_MAX, map on, interval 17 skipped"},
      {"depth_over_max_band", test_depth_over_max_band, "as depth_over_max at 78.2 P, where the last base once started within the build of interval 16"},
      {"depth_axi_order", test_depth_axi_order, "prior and map on at W 256, two frames under a slave that gives WREADY only after the AW handshake, two under one that gives AWREADY only after WVALID and two under one that gives it only after WLAST"},
#ifdef CSD_TB_LAYOUT
      {"depth_layout", test_depth_layout, "layout build: W 640, FRAME_H 80, P 4115, OUT_DELAY 46 P, map on, slanted planes, occluding box, OFFSET +16, d 63 and depth bars"},
#endif
      {"depth_stress_period", test_depth_stress_period, "W 256 at the minimum P and frame period, two windows, d up to D_MAX, skew of 64, map on"},
      {"depth_stress_small", test_depth_stress_small, "W 160, H 128 at the minimum P and frame period, OUT_DELAY at its maximum, map on"},
      {"depth_stress_dram", test_depth_stress_dram, "prior reads of up to 1,700 cycles and late prior rows at the minimum P, map on"},
      {"depth_stress_backpressure", test_depth_stress_backpressure, "random short backpressure on disp and cmd at the minimum P, map on"},
      {"depth_stress_regs", test_depth_stress_regs, "OFFSET +255 and -256, DMAX, MARGIN and EYE_X written in mid-frame, map on"},
      {"depth_reg_map", test_depth_reg_map, "every address, access type and field width, then counters, statistics, interrupt and each reset alone over four frames"},
      {"depth_apb_after_reset", test_depth_apb_after_reset, "wait states of a read and a write soon after each reset alone"},
      {"depth_random_a", test_depth_random_a, "eight frames of random size, OFFSET, weights, margins, mask, prior and map, written in mid-frame and between frames, under random backpressure, read latency up to 1,700 cycles and every write order"},
      {"depth_random_b", test_depth_random_b, "as depth_random_a on another seed, with write responses up to 1,700 cycles late as well"},
      {"depth_random_small", test_depth_random_small, "as depth_random_b on another seed over ten frames, with frames down to 32 x 16"},
      {"depth_rst_apb_sof", test_depth_rst_apb_sof, "presetn held across a start of frame, which repeats the set of the frame before"},
      {"depth_rst_axi_idle", test_depth_rst_axi_idle, "aresetn alone between frames with the AXI port idle, the next frame reading the prior"},
      {"depth_rst_pipe_gap", test_depth_rst_pipe_gap, "rst_n alone between frames, released 20 cycles before the next frame's first pixel"},
      {"depth_frame_done", test_depth_frame_done, "FRAME_DONE and irq against the last beat of each stream, with the last line held two line periods on one stream"},
      {"depth_frame_done_cut", test_depth_frame_done_cut, "FRAME_DONE of frames closed with 21 lines by a right camera stall in line 20, whose last line leaves before the next frame starts"},
      {"depth_rst_pipe_held", test_depth_rst_pipe_held, "rst_n alone while the disparity sink holds line 12 in mid-line and the DRAM holds WREADY low"},
      {"depth_rst_axi_frame", test_depth_rst_axi_frame, "aresetn released 7, 6 and 5 cycles before the first map word of a frame's line 0, at it, and around its fall, with that frame's map and MAP_DONE"},
      {"depth_reg_access", test_depth_reg_access, "pstrb on every read-write register, pprot, unaligned addresses, bits outside the fields, then strobed writes to IRQ_STATUS and an error counter after one frame"},
      {"depth_reg_measured", test_depth_reg_measured, "LINE_PERIOD, OUT_DELAY_MAX, FRAME_COUNT and STATUS under rst_n alone, with DELAY_OVER clear and set, and under presetn alone, over four frames"},
  };
  return list;
}

}  // namespace

}  // namespace tb

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);

  std::string test;
  uint64_t seed = 1;
  std::string run_dir = "build/harness/run";
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (!std::strncmp(arg, "+test=", 6)) {
      test = arg + 6;
    } else if (!std::strncmp(arg, "+seed=", 6)) {
      seed = std::strtoull(arg + 6, nullptr, 0);
    } else if (!std::strncmp(arg, "+run_dir=", 9)) {
      run_dir = arg + 9;
    }
  }
  for (const tb::DepthTest& entry : tb::depth_tests()) {
    if (test == entry.name) {
      std::printf("test %s (csd_depth_top): %s, seed %llu\n", entry.name, entry.what,
                  static_cast<unsigned long long>(seed));
      tb::Env env(context.get(), seed, run_dir + "/" + test);
      tb::Depth depth(env);
      return entry.fn(env, depth);
    }
  }
  std::printf("unknown test '%s', known:", test.c_str());
  for (const tb::DepthTest& entry : tb::depth_tests()) {
    std::printf(" %s", entry.name);
  }
  std::printf("\n");
  return 2;
}
