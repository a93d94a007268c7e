// Top-level tests of csd_top and the harness entry point

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;

// Frame size and timing of the test scenes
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

// Resets, loads the scene and programs its registers
const csd::Scene* start(Env& env, TestCfg& cfg, const char* scene_name) {
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = nullptr;
  if (scene_name) {
    scene = env.load_scene(scene_name, cfg.width, cfg.height);
    if (!scene) {
      return nullptr;
    }
    cfg.regs = scene->regs;
    cfg.prior_en = cfg.prior_en || scene->regs.prior_en;
  }
  env.program(cfg);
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

// False when the watchdog or a time limit has stopped the test
bool run_to(Env& env, int plan, int line, int pixel) {
  const uint64_t when = env.plans[plan].start + static_cast<uint64_t>(line) * env.cfg.period + pixel;
  if (when > env.cycle) {
    env.run_until([&]() { return env.cycle >= when; }, when - env.cycle + 1, "a point in the frame");
  }
  return !env.stopped;
}

// A test stopped by the watchdog still shows how far each stage got
int abandon(Env& env, const char* name) {
  env.compare_frames();
  return env.finish(name);
}

// Checks shared by the tests that stream clean frames
int stream_and_check(Env& env, const TestCfg& cfg, const char* name, bool ready_always,
                     bool enforce_accuracy, bool counters_clean) {
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, ready_always);
  env.check_counters(counters_clean);
  env.compare_frames();
  env.check_accuracy(enforce_accuracy);
  return env.finish(name);
}

// Tests

int test_smoke(Env& env) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("smoke");
  }
  expect_reg(env, "FRAME_W", REG_FRAME_W, cfg.width);
  expect_reg(env, "FRAME_H", REG_FRAME_H, cfg.height);
  expect_reg(env, "OUT_DELAY", REG_OUT_DELAY, cfg.out_delay);
  env.plan_frame(frame_of(cfg, scene, 0));
  return stream_and_check(env, cfg, "smoke", true, false, true);
}

int test_planes(Env& env) {
  TestCfg cfg = full_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("planes");
  }
  int third = 0;
  for (int f = 0; f < 3; ++f) {
    FramePlan plan = frame_of(cfg, scene, f);
    plan.skew = 40;
    third = env.plan_frame(plan);
  }

  // The start of frame 2 latches the statistics of frame 0
  if (!run_to(env, third, 8, 0)) {
    return abandon(env, "planes");
  }
  const uint32_t stat_addr[] = {0x0C0, 0x0C4, 0x0C8, 0x0CC, 0x0D0, 0x0D4, 0x0D8};
  const char* const stat_name[] = {"G_SEARCH", "G_KEEP",   "G_REJECT", "L_SEARCH",
                                   "L_KEEP",   "L_REJECT", "TEXTURED"};
  uint32_t stat_seen[7];
  for (int i = 0; i < 7; ++i) {
    stat_seen[i] = env.apb_read(stat_addr[i]);
  }

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, true);
  env.check_counters(true);
  env.compare_frames();
  env.check_prior_memory();
  env.check_accuracy(true);
  if (!env.expected.empty()) {
    const csd::Stats& st = env.expected[0].stats;
    const int want[7] = {st.g_search, st.g_keep,   st.g_reject, st.l_search,
                         st.l_keep,   st.l_reject, st.textured};
    std::string text = "statistics of frame 0.0 (seen/expected):";
    for (int i = 0; i < 7; ++i) {
      text += std::string(" ") + stat_name[i] + " " + std::to_string(stat_seen[i]) + "/" +
              std::to_string(want[i]);
      if (stat_seen[i] != static_cast<uint32_t>(want[i])) {
        env.fail("STAT_%s reads %u, the model counts %d for frame 0", stat_name[i], stat_seen[i],
                 want[i]);
      }
    }
    std::printf("%s\n", text.c_str());
  }
  return env.finish("planes");
}

int test_backpressure(Env& env) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("backpressure");
  }
  env.sinks[0].ready_always = false;
  env.sinks[0].ready_percent = 50;
  env.sinks[1].ready_always = false;
  env.sinks[1].ready_percent = 80;
  int second = 0;
  for (int f = 0; f < 2; ++f) {
    FramePlan plan = frame_of(cfg, scene, f);
    plan.skew = -30;
    second = env.plan_frame(plan);
  }

  // eye1 stops for one line period, so the next lines leave late and catch up.
  // A longer stop would take the oldest line past the end of the Y/C ring.
  if (!run_to(env, second, 60, 0)) {
    return abandon(env, "backpressure");
  }
  env.sinks[1].ready_percent = 0;
  env.run(cfg.period);
  env.sinks[1].ready_percent = 80;
  return stream_and_check(env, cfg, "backpressure", false, false, true);
}

int test_input_errors(Env& env) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("input_errors");
  }
  // Clean, short line, long line, missing lines, extra lines, skew past 64, clean
  env.plan_frame(frame_of(cfg, scene, 0));
  FramePlan plan = frame_of(cfg, scene, 1);
  plan.faults[10] = {Fault::short_line, cfg.width / 2};
  env.plan_frame(plan);
  plan = frame_of(cfg, scene, 0);
  plan.faults[20] = {Fault::long_line, cfg.width + 17};
  env.plan_frame(plan);
  // This frame stops after 40 lines, and csd_in closes it once no left line
  // has started for OUT_DELAY / 16 cycles. Its lower eye lines are still
  // accepted as late lines.
  plan = frame_of(cfg, scene, 1);
  plan.lines_sent = 40;
  plan.gap_lines = cfg.gap_lines + cfg.height - plan.lines_sent;
  plan.late_lines_ok = true;
  env.plan_frame(plan);
  plan = frame_of(cfg, scene, 0);
  plan.lines_sent = cfg.height + 3;
  plan.gap_lines = cfg.gap_lines - 3;
  env.plan_frame(plan);
  plan = frame_of(cfg, scene, 1);
  plan.skew = 100;
  plan.compare = false;
  env.plan_frame(plan);
  plan = frame_of(cfg, scene, 0);
  plan.compare = false;
  plan.expect_lines = cfg.height;
  env.plan_frame(plan);

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  // One count per camera line affected and one for the frame closed early: the
  // short and the long line on both cameras, the missing lines, and three
  // extra lines on both cameras make 2 + 2 + 1 + 6.
  const uint32_t line_err_want = 11;
  std::printf("CNT_LINE_ERR %u (%u expected), CNT_OVERRUN %u (at least 1 expected)\n", line_err,
              line_err_want, overrun);
  if (line_err != line_err_want) {
    env.fail("CNT_LINE_ERR reads %u, expected %u", line_err, line_err_want);
  }
  if (overrun < 1) {
    env.fail("CNT_OVERRUN reads %u after a skew of 100 pixels", overrun);
  }
  // The last frame is clean again
  for (const EyeLineRec& line : env.sinks[0].lines) {
    if (line.frame == 6 && line.err) {
      env.fail("eye0 line %d of the clean frame after the faults has tuser[1]", line.line);
      break;
    }
  }
  env.compare_frames();
  return env.finish("input_errors");
}

int test_rst_pipe(Env& env) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("rst_pipe");
  }
  env.plan_frame(frame_of(cfg, scene, 0));
  FramePlan cut = frame_of(cfg, scene, 1);
  cut.compare = false;
  cut.expect_lines = 0;
  const int cut_plan = env.plan_frame(cut);
  env.plan_frame(frame_of(cfg, scene, 0));
  env.plan_frame(frame_of(cfg, scene, 1));

  // Released in mid-line, so a camera pixel arrives in the first cycle after release
  if (!run_to(env, cut_plan, 20, 30)) {
    return abandon(env, "rst_pipe");
  }
  env.assert_rst(0, true);
  env.run(kResetCycles);
  env.assert_rst(0, false);
  env.run(kResetCycles);
  expect_reg(env, "OUT_DELAY after rst_n", REG_OUT_DELAY, cfg.out_delay);
  expect_reg(env, "FRAME_W after rst_n", REG_FRAME_W, cfg.width);
  return stream_and_check(env, cfg, "rst_pipe", true, false, true);
}

int test_rst_apb(Env& env) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("rst_apb");
  }
  env.plan_frame(frame_of(cfg, scene, 0));
  const int mid = env.plan_frame(frame_of(cfg, scene, 1));
  env.plan_frame(frame_of(cfg, scene, 0));

  env.apb_write(REG_IRQ_ENABLE, 0xF);
  if (!run_to(env, mid, 30, 0)) {
    return abandon(env, "rst_apb");
  }
  env.assert_rst(2, true);
  env.run(kResetCycles);
  env.assert_rst(2, false);
  expect_reg(env, "ID in the first cycle after presetn", REG_ID, 0x43530100);
  expect_reg(env, "OUT_DELAY after presetn", REG_OUT_DELAY, 151104);
  expect_reg(env, "IRQ_ENABLE after presetn", REG_IRQ_ENABLE, 0);
  env.program(cfg);
  return stream_and_check(env, cfg, "rst_apb", true, false, true);
}

int test_rst_axi(Env& env) {
  TestCfg cfg = small_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("rst_axi");
  }
  env.plan_frame(frame_of(cfg, scene, 0));
  env.plan_frame(frame_of(cfg, scene, 1));
  FramePlan hit = frame_of(cfg, scene, 0);
  hit.compare = false;
  hit.expect_lines = cfg.height;
  hit.prior_write_failed = true;
  const int hit_plan = env.plan_frame(hit);
  env.plan_frame(frame_of(cfg, scene, 1));
  env.plan_frame(frame_of(cfg, scene, 0));

  if (!run_to(env, hit_plan, 30, 0)) {
    return abandon(env, "rst_axi");
  }
  env.assert_rst(1, true);
  env.run(kResetCycles);
  env.assert_rst(1, false);
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  env.check_prior_memory();
  return env.finish("rst_axi");
}

int test_dram_faults(Env& env) {
  TestCfg cfg = small_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("dram_faults");
  }
  const int last_row = cfg.height / 4 - 1;
  env.plan_frame(frame_of(cfg, scene, 0));
  const int before_late = env.plan_frame(frame_of(cfg, scene, 1));
  FramePlan late = frame_of(cfg, scene, 0);
  late.late_rows = {last_row};
  const int late_plan = env.plan_frame(late);
  FramePlan error = frame_of(cfg, scene, 1);
  error.late_rows = {5};
  const int error_plan = env.plan_frame(error);
  FramePlan write_fail = frame_of(cfg, scene, 0);
  write_fail.prior_write_failed = true;
  const int write_plan = env.plan_frame(write_fail);
  env.plan_frame(frame_of(cfg, scene, 1));

  // The last prior row of one frame comes back 40 line periods late, which is
  // after its matcher asked but before the next frame's reads begin.
  env.dram.late_rows = {last_row};
  env.dram.late_delay = 40 * cfg.period;
  env.dram.error_rows = {5};
  if (!run_to(env, before_late, cfg.height + 2, 0)) {
    return abandon(env, "dram_faults");
  }
  env.dram.late_active = true;
  if (!run_to(env, error_plan, -2, 0)) {
    return abandon(env, "dram_faults");
  }
  env.dram.late_active = false;
  env.dram.error_active = true;
  if (!run_to(env, write_plan, -2, 0)) {
    return abandon(env, "dram_faults");
  }
  env.dram.error_active = false;
  env.dram.write_error_active = true;
  if (!run_to(env, write_plan, cfg.height + 2, 0)) {
    return abandon(env, "dram_faults");
  }
  env.dram.write_error_active = false;
  (void)late_plan;

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, true);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  std::printf("CNT_LATE_PRIOR %u (2 expected: one late row, one error row), CNT_DRAM_ERR %u\n",
              late_prior, dram_err);
  if (late_prior != 2) {
    env.fail("CNT_LATE_PRIOR reads %u, expected 2", late_prior);
  }
  if (dram_err < 2) {
    env.fail("CNT_DRAM_ERR reads %u after a read error and a failed write", dram_err);
  }
  env.compare_frames();
  return env.finish("dram_faults");
}

int scene_test(Env& env, const char* name, const char* scene_name, int frame_count) {
  TestCfg cfg = small_cfg();
  cfg.prior_en = true;
  const csd::Scene* scene = start(env, cfg, scene_name);
  if (!scene) {
    return env.finish(name);
  }
  for (int f = 0; f < frame_count; ++f) {
    env.plan_frame(frame_of(cfg, scene, f));
  }
  return stream_and_check(env, cfg, name, true, false, true);
}

int test_flat(Env& env) { return scene_test(env, "flat", "flat", 2); }

int test_depth_edge(Env& env) { return scene_test(env, "depth_edge", "depth_edge_wide", 2); }

int test_edge_offset(Env& env) {
  TestCfg cfg = small_cfg();
  const csd::Scene* positive = start(env, cfg, "offset_pos");
  const csd::Scene* negative = positive ? env.load_scene("offset_neg", cfg.width, cfg.height)
                                        : nullptr;
  if (!positive || !negative) {
    return env.finish("edge_offset");
  }
  env.plan_frame(frame_of(cfg, positive, 0));
  const int second = env.plan_frame(frame_of(cfg, positive, 1));
  env.plan_frame(frame_of(cfg, negative, 0));
  env.plan_frame(frame_of(cfg, negative, 1));

  // New OFFSET in the gap before the third frame
  if (!run_to(env, second, cfg.height + 2, 0)) {
    return abandon(env, "edge_offset");
  }
  env.apb_write(REG_OFFSET, static_cast<uint32_t>(negative->regs.offset) & 0x1FF);
  return stream_and_check(env, cfg, "edge_offset", true, false, true);
}

int test_eye_s(Env& env) {
  TestCfg cfg = small_cfg();
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("eye_s");
  }
  const int first = env.plan_frame(frame_of(cfg, scene, 0));
  const int second = env.plan_frame(frame_of(cfg, scene, 1));
  env.plan_frame(frame_of(cfg, scene, 0));

  // EYE_X written mid-frame drives both eyes past S = 1/2 from the next frame on
  if (!run_to(env, first, 30, 5)) {
    return abandon(env, "eye_s");
  }
  env.apb_write(REG_EYE_X, 200);
  if (!run_to(env, second, 30, 5)) {
    return abandon(env, "eye_s");
  }
  env.apb_write(REG_EYE_X, static_cast<uint32_t>(-200) & 0xFFFF);
  return stream_and_check(env, cfg, "eye_s", true, false, true);
}

int test_delay_over(Env& env) {
  TestCfg cfg = small_cfg();
  const int delay_max = 50 * cfg.period - cfg.width - 64;

  // Far enough past the 52-line Y/C ring that every line has been overwritten
  // when it is due, with the frame gap stretched to keep two frames in flight
  cfg.out_delay = 56 * cfg.period;
  cfg.gap_lines = 64;
  const csd::Scene* scene = start(env, cfg, "slanted_planes");
  if (!scene) {
    return env.finish("delay_over");
  }

  // An eye that reads a line after the ring has overwritten it sets tuser[1]
  // from the first lost pixel, which can be inside the line
  env.err_rise_ok[0] = true;
  env.err_rise_ok[1] = true;
  env.apb_write(REG_IRQ_ENABLE, 1u << 3);
  for (int f = 0; f < 2; ++f) {
    FramePlan plan = frame_of(cfg, scene, f);
    plan.compare = false;
    plan.expect_lines = cfg.height;
    env.plan_frame(plan);
  }
  if (!run_to(env, 0, 4, 0)) {
    return abandon(env, "delay_over");
  }
  expect_reg(env, "OUT_DELAY_MAX", REG_OUT_DELAY_MAX, delay_max);
  const uint32_t status = env.apb_read(REG_STATUS);
  const uint32_t irq_status = env.apb_read(REG_IRQ_STATUS);
  std::printf("OUT_DELAY %d, OUT_DELAY_MAX %d, STATUS 0x%x, IRQ_STATUS 0x%x, irq %d\n",
              cfg.out_delay, delay_max, status, irq_status, env.dut->irq);
  if (!(status & 1)) {
    env.fail("STATUS.DELAY_OVER is clear with OUT_DELAY above OUT_DELAY_MAX");
  }
  if (!(irq_status & (1u << 3)) || !env.dut->irq) {
    env.fail("DELAY_OVER interrupt not raised (IRQ_STATUS 0x%x, irq %d)", irq_status, env.dut->irq);
  }
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_counters(false);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  if (overrun == 0) {
    env.fail("CNT_OVERRUN reads 0 with OUT_DELAY at 56 line periods");
  }
  return env.finish("delay_over");
}

int test_reg_reset(Env& env) {
  TestCfg cfg = small_cfg();
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  struct Reset {
    const char* name;
    uint32_t addr;
    uint32_t value;
  };
  const Reset resets[] = {
      {"ID", 0x000, 0x43530100},     {"CTRL", 0x004, 0},          {"STATUS", 0x008, 0},
      {"FRAME_W", 0x010, 256},       {"FRAME_H", 0x014, 128},      {"OFFSET", 0x018, 0},
      {"EYE_X", 0x01C, 0},           {"EYE_DIST", 0x020, 64},      {"DMAX", 0x024, 63},
      {"ALPHA", 0x028, 0x0810},      {"TEX_THRESH", 0x02C, 32},    {"MASK_MIN", 0x030, 1},
      {"MASK_MAX", 0x034, 0},        {"OUT_DELAY", 0x038, 151104}, {"PRIOR_BASE0_LO", 0x040, 0},
      {"MARGIN", 0x03C, 0x002D0080},
      {"PRIOR_BASE0_HI", 0x044, 0},  {"PRIOR_BASE1_LO", 0x048, 0}, {"PRIOR_BASE1_HI", 0x04C, 0},
      {"MAP_BASE0_LO", 0x050, 0},    {"MAP_BASE0_HI", 0x054, 0},   {"MAP_BASE1_LO", 0x058, 0},
      {"MAP_BASE1_HI", 0x05C, 0},    {"LINE_PERIOD", 0x060, 0},    {"OUT_DELAY_MAX", 0x064, 0},
      {"FRAME_COUNT", 0x068, 0},     {"IRQ_STATUS", 0x080, 0},     {"IRQ_ENABLE", 0x084, 0},
      {"CNT_OVERRUN", 0x0A0, 0},     {"CNT_LINE_ERR", 0x0A4, 0},   {"CNT_LATE_PRIOR", 0x0A8, 0},
      {"CNT_LATE_LINE", 0x0AC, 0},   {"CNT_DRAM_ERR", 0x0B0, 0},   {"STAT_G_SEARCH", 0x0C0, 0},
      {"STAT_G_KEEP", 0x0C4, 0},     {"STAT_G_REJECT", 0x0C8, 0},  {"STAT_L_SEARCH", 0x0CC, 0},
      {"STAT_L_KEEP", 0x0D0, 0},     {"STAT_L_REJECT", 0x0D4, 0},  {"STAT_TEXTURED", 0x0D8, 0},
  };
  for (const Reset& reg : resets) {
    expect_reg(env, reg.name, reg.addr, reg.value);
  }
  if (env.dut->irq) {
    env.fail("irq high after reset");
  }

  // Access rules
  expect_reg(env, "unmapped 0x00C", 0x00C, 0, true);
  if (env.apb_write(0x00C, 0x1234) || !env.apb_slverr) {
    env.fail("write to unmapped 0x00C did not return pslverr");
  }
  if (!env.apb_write(REG_ID, 0) || env.apb_slverr) {
    env.fail("write to read-only ID returned pslverr");
  }
  expect_reg(env, "ID after a write", REG_ID, 0x43530100);
  env.apb_write(REG_PRIOR_BASE0_LO, 0xFFFFFFFF);
  expect_reg(env, "PRIOR_BASE0_LO low bits", REG_PRIOR_BASE0_LO, 0xFFFFF000);
  env.apb_write(REG_IRQ_ENABLE, 0xF);
  expect_reg(env, "IRQ_ENABLE", REG_IRQ_ENABLE, 0xF);
  env.apb_write(REG_FRAME_W, 128);

  // presetn brings them back
  env.assert_rst(2, true);
  env.run(kResetCycles);
  env.assert_rst(2, false);
  env.run(kResetCycles);
  expect_reg(env, "FRAME_W after presetn", REG_FRAME_W, 256);
  expect_reg(env, "PRIOR_BASE0_LO after presetn", REG_PRIOR_BASE0_LO, 0);
  expect_reg(env, "IRQ_ENABLE after presetn", REG_IRQ_ENABLE, 0);
  return env.finish("reg_reset");
}

}  // namespace

const std::vector<TestEntry>& tests() {
  static const std::vector<TestEntry> list = {
      {"smoke", test_smoke, "one frame at W 128, H 64, programmed over APB"},
      {"planes", test_planes, "three frames of slanted planes at W 256 with the prior"},
      {"backpressure", test_backpressure, "random tready on both eyes"},
      {"input_errors", test_input_errors, "short, long, missing and extra lines, skew past 64"},
      {"rst_pipe", test_rst_pipe, "rst_n alone in mid-traffic"},
      {"rst_apb", test_rst_apb, "presetn alone in mid-traffic"},
      {"rst_axi", test_rst_axi, "aresetn alone in mid-traffic"},
      {"dram_faults", test_dram_faults, "late prior row, read error, failed write"},
      {"flat", test_flat, "frames with no texture"},
      {"depth_edge", test_depth_edge, "depth edge with a candidate span over 32"},
      {"edge_offset", test_edge_offset, "searches past the image edge with nonzero OFFSET"},
      {"eye_s", test_eye_s, "EYE_X driving S beyond 1/2, written mid-frame"},
      {"delay_over", test_delay_over, "OUT_DELAY above OUT_DELAY_MAX"},
      {"reg_reset", test_reg_reset, "register reset values and access rules"},
  };
  return list;
}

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
  for (const tb::TestEntry& entry : tb::all_tests()) {
    if (test == entry.name) {
      std::printf("test %s: %s, seed %llu\n", entry.name, entry.what,
                  static_cast<unsigned long long>(seed));
      tb::Env env(context.get(), seed, run_dir + "/" + test);
      return entry.fn(env);
    }
  }
  std::printf("unknown test '%s', known:", test.c_str());
  for (const tb::TestEntry& entry : tb::all_tests()) {
    std::printf(" %s", entry.name);
  }
  std::printf("\n");
  return 2;
}
