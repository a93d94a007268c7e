// Register map tests of csd_top and csd_depth_top

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#ifdef CSD_TB_DEPTH
#include "csd_tb_depth.h"
#endif
#include "verilated.h"

namespace tb {

#ifndef CSD_TB_FULL

namespace {

constexpr int kResetCycles = 16;
constexpr int kShortReset = 8;
constexpr uint32_t kAllOnes = 0xFFFFFFFFu;
// A level interrupt may follow its status and enable through a register
constexpr int kIrqCycles = 2;

enum class Access { ro, rw, w1c, rc };

struct RegDef {
  const char* name;
  uint32_t addr;
  Access access;
  uint32_t reset;
  uint32_t mask;   // bits that hold a value
  uint32_t loose;  // bits that may read either way in this build
};

std::vector<RegDef> register_map(bool depth_build) {
  // CTRL bit 1 is the map enable of the depth build and reads 0 in csd_top.
  // reg_map leaves it loose there, and reg_access checks it.
  const uint32_t ctrl_mask = depth_build ? 0x3 : 0x1;
  const uint32_t ctrl_loose = depth_build ? 0 : 0x2;
  return {
      {"ID", 0x000, Access::ro, 0x43530100, kAllOnes, 0},
      {"CTRL", 0x004, Access::rw, 0, ctrl_mask, ctrl_loose},
      {"STATUS", 0x008, Access::ro, 0, 0x3, 0},
      {"FRAME_W", 0x010, Access::rw, static_cast<uint32_t>(kBuildW), kFrameWMask, 0},
      {"FRAME_H", 0x014, Access::rw, static_cast<uint32_t>(kBuildH), kFrameHMask, 0},
      {"OFFSET", 0x018, Access::rw, 0, 0x1FF, 0},
      {"EYE_X", 0x01C, Access::rw, 0, 0xFFFF, 0},
      {"EYE_DIST", 0x020, Access::rw, 64, 0xFFFF, 0},
      {"DMAX", 0x024, Access::rw, static_cast<uint32_t>(kBuildD), 0xFF, 0},
      {"ALPHA", 0x028, Access::rw, 0x0810, 0xFFFF, 0},
      {"TEX_THRESH", 0x02C, Access::rw, 32, 0x3FF, 0},
      {"MASK_MIN", 0x030, Access::rw, 1, 0xFFFF, 0},
      {"MASK_MAX", 0x034, Access::rw, 0, 0xFFFF, 0},
      {"OUT_DELAY", 0x038, Access::rw, 151104, 0xFFFFFF, 0},
      {"MARGIN", 0x03C, Access::rw, 0x002D0080, 0x0FFF0FFF, 0},
      {"PRIOR_BASE0_LO", 0x040, Access::rw, 0, 0xFFFFF000, 0},
      {"PRIOR_BASE0_HI", 0x044, Access::rw, 0, 0xFF, 0},
      {"PRIOR_BASE1_LO", 0x048, Access::rw, 0, 0xFFFFF000, 0},
      {"PRIOR_BASE1_HI", 0x04C, Access::rw, 0, 0xFF, 0},
      {"MAP_BASE0_LO", 0x050, Access::rw, 0, 0xFFFFF000, 0},
      {"MAP_BASE0_HI", 0x054, Access::rw, 0, 0xFF, 0},
      {"MAP_BASE1_LO", 0x058, Access::rw, 0, 0xFFFFF000, 0},
      {"MAP_BASE1_HI", 0x05C, Access::rw, 0, 0xFF, 0},
      {"LINE_PERIOD", 0x060, Access::ro, 0, kAllOnes, 0},
      {"OUT_DELAY_MAX", 0x064, Access::ro, 0, kAllOnes, 0},
      {"FRAME_COUNT", 0x068, Access::ro, 0, kAllOnes, 0},
      {"IRQ_STATUS", 0x080, Access::w1c, 0, 0xF, 0},
      {"IRQ_ENABLE", 0x084, Access::rw, 0, 0xF, 0},
      {"CNT_OVERRUN", 0x0A0, Access::rc, 0, 0xFFFF, 0},
      {"CNT_LINE_ERR", 0x0A4, Access::rc, 0, 0xFFFF, 0},
      {"CNT_LATE_PRIOR", 0x0A8, Access::rc, 0, 0xFFFF, 0},
      {"CNT_LATE_LINE", 0x0AC, Access::rc, 0, 0xFFFF, 0},
      {"CNT_DRAM_ERR", 0x0B0, Access::rc, 0, 0xFFFF, 0},
      {"STAT_G_SEARCH", 0x0C0, Access::ro, 0, 0xFFFFF, 0},
      {"STAT_G_KEEP", 0x0C4, Access::ro, 0, 0xFFFFF, 0},
      {"STAT_G_REJECT", 0x0C8, Access::ro, 0, 0xFFFFF, 0},
      {"STAT_L_SEARCH", 0x0CC, Access::ro, 0, 0xFFFFF, 0},
      {"STAT_L_KEEP", 0x0D0, Access::ro, 0, 0xFFFFF, 0},
      {"STAT_L_REJECT", 0x0D4, Access::ro, 0, 0xFFFFF, 0},
      {"STAT_TEXTURED", 0x0D8, Access::ro, 0, 0xFFFFF, 0},
  };
}

// Either top's streams and checks
struct Bench {
  Env& env;
#ifdef CSD_TB_DEPTH
  Depth& depth;
#endif
  const char* name;
  bool depth_build = false;
  std::vector<RegDef> regs;

  const RegDef* find(uint32_t addr) const {
    for (const RegDef& reg : regs) {
      if (reg.addr == addr) {
        return &reg;
      }
    }
    return nullptr;
  }

  void tick() {
#ifdef CSD_TB_DEPTH
    depth.take_due();
#endif
    env.tick();
  }

  void write(uint32_t addr, uint32_t data) {
#ifdef CSD_TB_DEPTH
    depth.write(addr, data);
#else
    env.apb_write(addr, data);
#endif
  }
};

#ifdef CSD_TB_DEPTH
#define BENCH(env, depth, name) Bench bench{env, depth, name, true}
#else
#define BENCH(env, depth, name) Bench bench{env, name, false}
#endif

bool run_to(Bench& b, int plan, int line, int pixel) {
  Env& env = b.env;
  const uint64_t when = env.plans[plan].start + static_cast<int64_t>(line) * env.cfg.period + pixel;
  while (env.cycle < when && !env.stopped) {
    b.tick();
  }
  return !env.stopped;
}

void expect(Bench& b, const char* what, uint32_t addr, uint32_t want, bool want_err = false) {
  bool slverr = false;
  const uint32_t got = b.env.apb_read(addr, &slverr);
  if (got != want || slverr != want_err) {
    b.env.fail("%s: 0x%03x reads 0x%08x pslverr %d, expected 0x%08x pslverr %d", what, addr, got,
               slverr ? 1 : 0, want, want_err ? 1 : 0);
  }
}

// Every mapped register against its expected value, the loose bits aside
int check_all(Bench& b, const char* when, const std::vector<uint32_t>& want) {
  int bad = 0;
  for (size_t i = 0; i < b.regs.size(); ++i) {
    const RegDef& reg = b.regs[i];
    bool slverr = false;
    const uint32_t got = b.env.apb_read(reg.addr, &slverr);
    if ((got & ~reg.loose) != (want[i] & ~reg.loose) || slverr) {
      b.env.fail("%s: %s reads 0x%08x pslverr %d, expected 0x%08x", when, reg.name, got,
                 slverr ? 1 : 0, want[i]);
      ++bad;
    }
  }
  return bad;
}

std::vector<uint32_t> reset_values(const Bench& b) {
  std::vector<uint32_t> values;
  for (const RegDef& reg : b.regs) {
    values.push_back(reg.reset);
  }
  return values;
}

bool irq_after(Bench& b) {
  bool level = b.env.dut->irq;
  for (int i = 0; i < kIrqCycles; ++i) {
    b.tick();
    level = b.env.dut->irq;
  }
  return level;
}

// An access that starts in the first cycle after a release must complete
// with its data. Its wait states are checked by the apb_after_reset tests
// alone, so that they do not hide the rest of this one.
void first_access(Bench& b, const char* reset, uint32_t addr, uint32_t want) {
  Env& env = b.env;
  bool slverr = false;
  const uint32_t got = env.apb_read(addr, &slverr);
  std::printf("first APB read after %s: 0x%03x = 0x%08x, %d wait states\n", reset, addr, got,
              env.apb_waits);
  if (got != want || slverr) {
    env.fail("APB read of 0x%03x in the first cycle after %s: 0x%08x pslverr %d, expected "
             "0x%08x",
             addr, reset, got, slverr ? 1 : 0, want);
  }
}

// Address decode, access types and field widths, with no camera traffic
void static_checks(Bench& b) {
  Env& env = b.env;
  const std::vector<uint32_t> resets = reset_values(b);
  check_all(b, "after reset", resets);
  if (env.dut->irq) {
    env.fail("irq high after reset");
  }

  // Every word address, reads then writes
  int unmapped = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (!b.find(addr)) {
      ++unmapped;
      expect(b, "unmapped read", addr, 0, true);
    }
  }
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (!b.find(addr)) {
      env.apb_write(addr, kAllOnes);
      if (!env.apb_slverr) {
        env.fail("write to unmapped 0x%03x returned no pslverr", addr);
      }
    }
  }
  std::printf("%d unmapped word addresses read 0 with pslverr and refuse writes\n", unmapped);
  check_all(b, "after writes to every unmapped address", resets);

  // Read-only, write-one-to-clear and read-clear registers ignore a write of ones
  for (const RegDef& reg : b.regs) {
    if (reg.access == Access::rw) {
      continue;
    }
    env.apb_write(reg.addr, kAllOnes);
    if (env.apb_slverr) {
      env.fail("write to %s returned pslverr", reg.name);
    }
  }
  check_all(b, "after writes of ones to the read-only, W1C and RC registers", resets);
  if (env.dut->irq) {
    env.fail("irq high after writes to the read-only registers");
  }

  // Field widths: ones, zeros and two patterns, each register with its own
  // value so that an aliased address shows
  const uint32_t patterns[] = {kAllOnes, 0, 0xA5A5A5A5, 0x5A5A5A5A};
  for (uint32_t pattern : patterns) {
    std::vector<uint32_t> want = resets;
    for (size_t i = 0; i < b.regs.size(); ++i) {
      const RegDef& reg = b.regs[i];
      if (reg.access != Access::rw) {
        continue;
      }
      const uint32_t value = pattern ^ (reg.addr * 0x01010101u);
      b.write(reg.addr, value);
      if (env.apb_slverr) {
        env.fail("write to %s returned pslverr", reg.name);
      }
      want[i] = value & reg.mask;
    }
    char when[64];
    std::snprintf(when, sizeof when, "after writing pattern 0x%08x", pattern);
    check_all(b, when, want);
  }

  // presetn brings every register back, and the first access after it waits for nothing
  env.assert_rst(2, true);
  env.run(kShortReset);
  env.assert_rst(2, false);
  first_access(b, "presetn", REG_ID, 0x43530100);
  check_all(b, "after presetn", resets);

  // A write in the first cycle after presetn
  env.assert_rst(2, true);
  env.run(kShortReset);
  env.assert_rst(2, false);
  b.write(REG_EYE_DIST, 0x1234);
  if (env.apb_slverr) {
    env.fail("APB write in the first cycle after presetn returned pslverr");
  }
  expect(b, "EYE_DIST written in the first cycle after presetn", REG_EYE_DIST, 0x1234);
  b.write(REG_EYE_DIST, 64);
}

// Static register map first, then the live registers over four frames and
// the resets of each domain alone
int run_regmap(Bench& b) {
  Env& env = b.env;
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 56;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  b.regs = register_map(b.depth_build);
  static_checks(b);
  if (env.stopped) {
    return env.finish(b.name);
  }

  // Traffic
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(b.name);
  }
  cfg.regs = scene->regs;
  cfg.prior_en = true;
  env.program(cfg);
#ifdef CSD_TB_DEPTH
  b.depth.program_map(true, 0x170000000ull, 0x171000000ull);
#endif
  const int frames = 4;
  std::vector<int> plans;
  for (int f = 0; f < frames; ++f) {
    FramePlan plan;
    plan.image = &scene->frames[f % scene->frames.size()];
    plan.truth = static_cast<size_t>(f) < scene->truth.size() ? &scene->truth[f] : nullptr;
    plan.gap_lines = cfg.gap_lines;
    if (f == 1) {
      plan.faults[20] = {Fault::short_line, 40};
    }
    if (f == 3) {
      plan.cams_split = true;
      plan.faults[30] = {Fault::short_line, 70};
    }
    plans.push_back(env.plan_frame(plan));
  }

  // Measured values in the first frame
  if (!run_to(b, plans[0], 6, 0)) {
    return env.finish(b.name);
  }
  expect(b, "LINE_PERIOD", REG_LINE_PERIOD, cfg.period);
  expect(b, "OUT_DELAY_MAX", REG_OUT_DELAY_MAX, 50 * cfg.period - cfg.width - 64);
  expect(b, "FRAME_COUNT in frame 0", REG_FRAME_COUNT, 1);
  expect(b, "STATUS in frame 0 (no mask in the first frame)", REG_STATUS, 0);
  for (uint32_t addr : {REG_LINE_PERIOD, REG_OUT_DELAY_MAX, REG_FRAME_COUNT, REG_STATUS}) {
    env.apb_write(addr, 0);
  }
  expect(b, "LINE_PERIOD after a write", REG_LINE_PERIOD, cfg.period);
  expect(b, "OUT_DELAY_MAX after a write", REG_OUT_DELAY_MAX, 50 * cfg.period - cfg.width - 64);
  expect(b, "FRAME_COUNT after a write", REG_FRAME_COUNT, 1);

  // Line errors of frame 1 (short on both cameras), and ERROR behind a clear enable
  if (!run_to(b, plans[1], 24, 0)) {
    return env.finish(b.name);
  }
  expect(b, "CNT_LINE_ERR after a line short on both cameras", REG_CNT_LINE_ERR, 2);
  const uint32_t status_after_error = env.apb_read(REG_IRQ_STATUS);
  std::printf("IRQ_STATUS 0x%x after frame 0 and the line errors of frame 1\n", status_after_error);
  if ((status_after_error & 0x3) != 0x3) {
    env.fail("IRQ_STATUS 0x%x: FRAME_DONE of frame 0 and ERROR expected", status_after_error);
  }
  if (env.dut->irq) {
    env.fail("irq high with IRQ_ENABLE 0");
  }
  b.write(REG_CNT_LINE_ERR, 0);
  expect(b, "CNT_LINE_ERR after a write of 0", REG_CNT_LINE_ERR, 0);
  b.write(REG_IRQ_ENABLE, 0x8);
  if (irq_after(b)) {
    env.fail("irq high with only DELAY_OVER enabled and clear");
  }
  b.write(REG_IRQ_ENABLE, 0x2);
  if (!irq_after(b)) {
    env.fail("irq low with ERROR set and enabled");
  }
  b.write(REG_IRQ_STATUS, 0);
  expect(b, "IRQ_STATUS after a write of 0", REG_IRQ_STATUS, status_after_error & 0xF);
  b.write(REG_IRQ_STATUS, 0x1);
  expect(b, "IRQ_STATUS after clearing FRAME_DONE", REG_IRQ_STATUS, status_after_error & 0xE);
  if (!irq_after(b)) {
    env.fail("irq low with ERROR still set and enabled");
  }
  b.write(REG_IRQ_STATUS, 0x2);
  expect(b, "IRQ_STATUS after clearing ERROR", REG_IRQ_STATUS, status_after_error & 0xC);
  if (irq_after(b)) {
    env.fail("irq high after ERROR was cleared");
  }
  b.write(REG_IRQ_ENABLE, 0x1);

  // FRAME_DONE of frame 1 with its enable set; the statistics latch at the
  // starts of frames 2 and 3 and hold the totals of the frame two before
  std::vector<std::pair<int, std::vector<uint32_t>>> stats;
  auto read_stats = [&](int frame) {
    std::vector<uint32_t> values;
    for (uint32_t addr = REG_STAT_G_SEARCH; addr <= REG_STAT_TEXTURED; addr += 4) {
      values.push_back(env.apb_read(addr));
    }
    stats.push_back({frame, values});
  };
  if (!run_to(b, plans[2], -2, 0)) {
    return env.finish(b.name);
  }
  if (!irq_after(b)) {
    env.fail("irq low before the start of frame 2 with FRAME_DONE of frame 1 enabled");
  }
  read_stats(-1);
  if (!run_to(b, plans[2], 2, 0)) {
    return env.finish(b.name);
  }
  expect(b, "FRAME_COUNT in frame 2", REG_FRAME_COUNT, 3);
  read_stats(0);
  if (!run_to(b, plans[3], -2, 0)) {
    return env.finish(b.name);
  }
  read_stats(0);
  if (!run_to(b, plans[3], 2, 0)) {
    return env.finish(b.name);
  }
  read_stats(1);
  b.write(REG_IRQ_STATUS, 0xF);
  b.write(REG_IRQ_ENABLE, 0);

  // Frame 3 has a line short on the left camera only
#ifdef CSD_TB_DEPTH
  b.depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
#else
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
#endif
  env.run(64);
  expect(b, "CNT_LINE_ERR after a line short on the left camera", REG_CNT_LINE_ERR, 1);
  expect(b, "FRAME_COUNT after four frames", REG_FRAME_COUNT, frames);
  for (uint32_t addr : {REG_CNT_OVERRUN, REG_CNT_LATE_PRIOR, REG_CNT_LATE_LINE, REG_CNT_DRAM_ERR}) {
    expect(b, "error counter of clean traffic", addr, 0);
  }
  const uint32_t status_end = env.apb_read(REG_IRQ_STATUS);
  std::printf("IRQ_STATUS 0x%x after the last frame\n", status_end);
  if ((status_end & 0x3) != 0x3) {
    env.fail("IRQ_STATUS 0x%x after the last frame: FRAME_DONE and ERROR expected", status_end);
  }

  // rst_n alone keeps the registers and counters, and FRAME_COUNT starts again
  std::vector<uint32_t> before;
  for (const RegDef& reg : b.regs) {
    before.push_back(env.apb_read(reg.addr));
  }
  env.assert_rst(0, true);
  env.run(kShortReset);
  env.assert_rst(0, false);
  first_access(b, "rst_n", REG_OUT_DELAY, cfg.out_delay);
  std::string open;
  for (size_t i = 0; i < b.regs.size(); ++i) {
    const RegDef& reg = b.regs[i];
    const uint32_t got = env.apb_read(reg.addr);
    if (reg.addr == REG_FRAME_COUNT) {
      if (got != 0) {
        env.fail("FRAME_COUNT reads %u after rst_n, which it counts from", got);
      }
    } else if (reg.access == Access::rw || reg.access == Access::rc || reg.addr == REG_IRQ_STATUS) {
      if (got != before[i]) {
        env.fail("%s reads 0x%08x after rst_n alone, 0x%08x before", reg.name, got, before[i]);
      }
    } else if (got != before[i]) {
      open += std::string(" ") + reg.name + " " + std::to_string(before[i]) + " to " +
              std::to_string(got);
    }
  }
  std::printf("read-only registers changed by rst_n alone (not checked):%s\n",
              open.empty() ? " none" : open.c_str());

  // aresetn alone, with a read and a write in the first cycle after it
  env.assert_rst(1, true);
  env.run(kShortReset);
  env.assert_rst(1, false);
  first_access(b, "aresetn", REG_CNT_LINE_ERR, 1);
  b.write(REG_TEX_THRESH, 0x155);
  expect(b, "TEX_THRESH written just after aresetn", REG_TEX_THRESH, 0x155);

  // presetn alone clears counters, status and the interrupt
  b.write(REG_IRQ_ENABLE, 0xF);
  if (!irq_after(b)) {
    env.fail("irq low with FRAME_DONE and ERROR set and enabled");
  }
  env.assert_rst(2, true);
  env.run(kShortReset);
  if (env.dut->irq) {
    env.fail("irq high while presetn is asserted");
  }
  env.assert_rst(2, false);
  first_access(b, "presetn", REG_CTRL, 0);
  open.clear();
  for (const RegDef& reg : b.regs) {
    const uint32_t got = env.apb_read(reg.addr);
    const bool measured = reg.addr == REG_LINE_PERIOD || reg.addr == REG_OUT_DELAY_MAX ||
                          reg.addr == REG_FRAME_COUNT || reg.addr == REG_STATUS;
    if (measured) {
      open += std::string(" ") + reg.name + " " + std::to_string(got);
    } else if (got != reg.reset) {
      env.fail("%s reads 0x%08x after presetn alone, reset value 0x%08x", reg.name, got, reg.reset);
    }
  }
  std::printf("measured registers after presetn (not checked):%s\n", open.c_str());
  if (env.dut->irq) {
    env.fail("irq high after presetn");
  }
  env.run(64);

  // Results of the frames
#ifdef CSD_TB_DEPTH
  b.depth.check_latency(cfg, true);
  env.compare_frames();
  b.depth.compare();
#else
  env.check_latency(cfg, true);
  env.compare_frames();
#endif
  const char* const names[] = {"G_SEARCH", "G_KEEP", "G_REJECT", "L_SEARCH",
                               "L_KEEP",   "L_REJECT", "TEXTURED"};
  for (const auto& [frame, values] : stats) {
    std::string text = "STAT registers, expected totals of frame " + std::to_string(frame) + ":";
    for (int i = 0; i < 7; ++i) {
      int want = 0;
      if (frame >= 0) {
        if (frame >= static_cast<int>(env.expected.size())) {
          env.fail("no model result for frame %d", frame);
          break;
        }
        const csd::Stats& st = env.expected[frame].stats;
        const int totals[7] = {st.g_search, st.g_keep,   st.g_reject, st.l_search,
                               st.l_keep,   st.l_reject, st.textured};
        want = totals[i];
      }
      text += std::string(" ") + names[i] + " " + std::to_string(values[i]) + "/" +
              std::to_string(want);
      if (values[i] != static_cast<uint32_t>(want)) {
        env.fail("STAT_%s reads %u, expected %d (frame %d)", names[i], values[i], want, frame);
      }
    }
    std::printf("%s\n", text.c_str());
  }
  return env.finish(b.name);
}

// Wait states of a read and a write that start soon after each reset alone.
// After rst_n or aresetn the first cycle already has pready in the access
// phase. After presetn, pready stays low until the register reset has been
// out for a cycle, 7 cycles after the release, so an access whose setup is in
// cycle n after the release waits 7 - n cycles, and none from cycle 7 on.
constexpr int kPresetnReadyCycle = 7;

int run_apb_after_reset(Bench& b) {
  Env& env = b.env;
  TestCfg cfg;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const char* const names[3] = {"rst_n", "aresetn", "presetn"};
  for (int which = 0; which < 3; ++which) {
    const int last_start = which == 2 ? kPresetnReadyCycle + 1 : 1;
    for (int start = 1; start <= last_start; ++start) {
      for (int write = 0; write < 2; ++write) {
        env.assert_rst(which, true);
        env.run(kShortReset);
        env.assert_rst(which, false);
        env.run(start - 1);
        bool slverr = false;
        uint32_t got = 0;
        if (write) {
          b.write(REG_MASK_MAX, 0x2A5);
          slverr = env.apb_slverr;
        } else {
          got = env.apb_read(REG_ID, &slverr);
        }
        const int waits = env.apb_waits;
        const int want = which == 2 ? std::max(0, kPresetnReadyCycle - start) : 0;
        std::printf("%s starting in cycle %d after %s: %d wait states (expected %d), pslverr %d\n",
                    write ? "write" : "read", start, names[which], waits, want, slverr ? 1 : 0);
        if (waits != want || slverr || (!write && got != 0x43530100)) {
          env.fail("APB %s starting in cycle %d after %s alone: %d wait states, pslverr %d, data "
                   "0x%08x (%d wait states, no error expected)",
                   write ? "write" : "read", start, names[which], waits, slverr ? 1 : 0, got, want);
        }
        if (write) {
          const uint32_t value = env.apb_read(REG_MASK_MAX);
          if (value != 0x2A5) {
            env.fail("MASK_MAX written in cycle %d after %s reads 0x%x", start, names[which],
                     value);
          }
          b.write(REG_MASK_MAX, 0);
        }
        env.run(kResetCycles);
      }
    }
  }
  return env.finish(b.name);
}


// Byte lanes that a pstrb value selects
uint32_t strobe_lanes(uint32_t strobe) {
  uint32_t lanes = 0;
  for (int byte = 0; byte < 4; ++byte) {
    if ((strobe >> byte) & 1) {
      lanes |= 0xFFu << (8 * byte);
    }
  }
  return lanes;
}

// One write with its own strobes and protection type. The harness's register
// shadow takes the whole word, so callers program the registers again before
// any frame.
bool write_with(Env& env, uint32_t addr, uint32_t data, uint32_t strobe, uint32_t prot) {
  env.apb_pstrb = strobe;
  env.apb_pprot = prot;
  const bool ok = env.apb_write(addr, data);
  env.apb_pstrb = 0xF;
  env.apb_pprot = 0;
  return ok;
}

uint32_t read_with(Env& env, uint32_t addr, uint32_t prot, bool* slverr) {
  env.apb_pprot = prot;
  const uint32_t value = env.apb_read(addr, slverr);
  env.apb_pprot = 0;
  return value;
}

TestCfg register_cfg() {
  TestCfg cfg;
  cfg.width = 128;
  cfg.height = 64;
  cfg.period = 512;
  cfg.out_delay = 48 * 512;
  cfg.gap_lines = 64;
  return cfg;
}

void stream_all(Bench& b, uint64_t extra) {
#ifdef CSD_TB_DEPTH
  b.depth.stream(extra);
#else
  b.env.stream(extra);
#endif
  b.env.run(64);
}

void compare_all(Bench& b) {
  b.env.compare_frames();
#ifdef CSD_TB_DEPTH
  b.depth.compare();
#endif
}

// pstrb, pprot, address bits 1:0 and bits outside the fields, then the
// strobes of a write to IRQ_STATUS and to an error counter after one frame
int run_reg_access(Bench& b) {
  Env& env = b.env;
  TestCfg cfg = register_cfg();
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  b.regs = register_map(b.depth_build);

  // Byte strobes on every read-write register, each lane set and cleared
  // against the other lanes at the opposite value
  const uint32_t strobes[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5, 0xA, 0xE, 0x7};
  int strobe_checks = 0;
  for (const RegDef& reg : b.regs) {
    if (reg.access != Access::rw) {
      continue;
    }
    std::string bad;
    for (uint32_t strobe : strobes) {
      const uint32_t lanes = strobe_lanes(strobe);
      for (int set = 0; set < 2; ++set) {
        const uint32_t start = set ? 0 : kAllOnes;
        const uint32_t data = set ? kAllOnes : 0;
        env.apb_write(reg.addr, start);
        if (!write_with(env, reg.addr, data, strobe, 0)) {
          env.fail("%s: write with pstrb 0x%x returned pslverr or no pready", reg.name, strobe);
        }
        const uint32_t want = ((data & lanes) | (start & ~lanes)) & reg.mask;
        const uint32_t got = env.apb_read(reg.addr);
        ++strobe_checks;
        if ((got & ~reg.loose) != (want & ~reg.loose) && bad.size() < 160) {
          char text[96];
          std::snprintf(text, sizeof text, " pstrb 0x%x over 0x%08x: 0x%08x for 0x%08x", strobe,
                        start & reg.mask, got, want);
          bad += text;
        }
      }
    }
    if (!bad.empty()) {
      env.fail("%s does not take its bytes by pstrb:%s", reg.name, bad.c_str());
    }
    env.apb_write(reg.addr, reg.reset);
  }
  std::printf("%d writes with byte strobes to the read-write registers\n", strobe_checks);

  // Strobes on read-only registers and unmapped addresses
  for (const RegDef& reg : b.regs) {
    if (reg.access != Access::ro) {
      continue;
    }
    for (uint32_t strobe : {0x1u, 0x6u, 0x8u}) {
      if (!write_with(env, reg.addr, kAllOnes, strobe, 0)) {
        env.fail("write to read-only %s with pstrb 0x%x returned pslverr", reg.name, strobe);
      }
    }
  }
  for (uint32_t addr : {0x00Cu, 0x070u, 0xFFCu}) {
    for (uint32_t strobe : {0x0u, 0x1u, 0xAu}) {
      write_with(env, addr, kAllOnes, strobe, 0);
      if (!env.apb_slverr) {
        env.fail("write to unmapped 0x%03x with pstrb 0x%x returned no pslverr", addr, strobe);
      }
    }
  }
  check_all(b, "after strobed writes", reset_values(b));

  // Bits outside the fields. In csd_top CTRL bit 1 is one of them.
  for (uint32_t value : {0x3u, 0x2u, 0xFFFFFFFEu}) {
    b.write(REG_CTRL, value);
    const uint32_t want = value & (b.depth_build ? 0x3u : 0x1u);
    const uint32_t got = env.apb_read(REG_CTRL);
    std::printf("CTRL after a write of 0x%08x reads 0x%08x (expected 0x%08x)\n", value, got, want);
    if (got != want) {
      env.fail("CTRL reads 0x%08x after a write of 0x%08x, expected 0x%08x%s", got, value, want,
               b.depth_build ? "" : " (bit 1 holds no field in csd_top)");
    }
  }
  b.write(REG_CTRL, 0);

  // pprot has no effect on any access
  for (uint32_t prot = 0; prot < 8; ++prot) {
    bool slverr = false;
    uint32_t got = read_with(env, REG_ID, prot, &slverr);
    if (got != 0x43530100 || slverr) {
      env.fail("ID read with pprot %u: 0x%08x pslverr %d", prot, got, slverr ? 1 : 0);
    }
    const uint32_t value = 0x1000 + prot * 0x111;
    if (!write_with(env, REG_EYE_DIST, value, 0xF, prot)) {
      env.fail("EYE_DIST write with pprot %u returned pslverr", prot);
    }
    got = read_with(env, REG_EYE_DIST, prot, &slverr);
    if (got != value || slverr) {
      env.fail("EYE_DIST written and read with pprot %u: 0x%08x pslverr %d, expected 0x%08x", prot,
               got, slverr ? 1 : 0, value);
    }
    if (!write_with(env, REG_STATUS, kAllOnes, 0xF, prot)) {
      env.fail("write to read-only STATUS with pprot %u returned pslverr", prot);
    }
    got = read_with(env, 0x00C, prot, &slverr);
    if (got != 0 || !slverr) {
      env.fail("unmapped read with pprot %u: 0x%08x pslverr %d, expected 0 with pslverr", prot, got,
               slverr ? 1 : 0);
    }
    write_with(env, 0x00C, kAllOnes, 0xF, prot);
    if (!env.apb_slverr) {
      env.fail("unmapped write with pprot %u returned no pslverr", prot);
    }
  }
  b.write(REG_EYE_DIST, 64);

  // An address that is not word aligned is unmapped
  for (uint32_t low = 1; low < 4; ++low) {
    bool slverr = false;
    uint32_t got = env.apb_read(REG_ID + low, &slverr);
    if (got != 0 || !slverr) {
      env.fail("read of 0x%03x: 0x%08x pslverr %d, expected 0 with pslverr", REG_ID + low, got,
               slverr ? 1 : 0);
    }
    env.apb_write(REG_MASK_MAX + low, 0x2A0 + low);
    if (!env.apb_slverr) {
      env.fail("write to 0x%03x returned no pslverr", REG_MASK_MAX + low);
    }
    got = env.apb_read(REG_MASK_MAX, &slverr);
    if (got != 0) {
      env.fail("MASK_MAX reads 0x%08x after a write to 0x%03x", got, REG_MASK_MAX + low);
    }
  }
  b.write(REG_MASK_MAX, 0);
  check_all(b, "after accesses with pprot and unaligned addresses", reset_values(b));
  if (env.stopped) {
    return env.finish(b.name);
  }

  // One frame with a line short on both cameras sets FRAME_DONE, ERROR and
  // CNT_LINE_ERR
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(b.name);
  }
  cfg.regs = scene->regs;
  env.program(cfg);
#ifdef CSD_TB_DEPTH
  b.depth.program_map(false, 0x172000000ull, 0x173000000ull);
#endif
  b.write(REG_IRQ_ENABLE, 0);
  FramePlan plan;
  plan.image = &scene->frames[0];
  plan.truth = scene->truth.empty() ? nullptr : &scene->truth[0];
  plan.gap_lines = cfg.gap_lines;
  plan.faults[20] = {Fault::short_line, 40};
  env.plan_frame(plan);
  stream_all(b, static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);

  const uint32_t status = env.apb_read(REG_IRQ_STATUS);
  std::printf("IRQ_STATUS 0x%x after the frame\n", status);
  if ((status & 0x3) != 0x3) {
    env.fail("IRQ_STATUS 0x%x after a frame with a line error: FRAME_DONE and ERROR expected",
             status);
  }
  for (uint32_t strobe : {0x0u, 0x2u, 0xEu}) {
    write_with(env, REG_IRQ_STATUS, kAllOnes, strobe, 0);
    const uint32_t got = env.apb_read(REG_IRQ_STATUS);
    if (got != status) {
      env.fail("IRQ_STATUS reads 0x%x after a write of ones with pstrb 0x%x, 0x%x before (byte 0 "
               "not strobed)",
               got, strobe, status);
    }
  }
  write_with(env, REG_IRQ_STATUS, 0xFFFFFF01u, 0x1, 0);
  expect(b, "IRQ_STATUS after a write of 1 to FRAME_DONE with pstrb 0x1", REG_IRQ_STATUS,
         status & ~0x1u);
  write_with(env, REG_IRQ_STATUS, 0x2, 0xF, 0x7);
  expect(b, "IRQ_STATUS after a write of 1 to ERROR with pprot 7", REG_IRQ_STATUS, status & ~0x3u);

  // A counter is cleared by a write whatever its strobes
  expect(b, "CNT_LINE_ERR after a line short on both cameras", REG_CNT_LINE_ERR, 2);
  write_with(env, REG_CNT_LINE_ERR, 0, 0x0, 0);
  if (env.apb_slverr) {
    env.fail("write to CNT_LINE_ERR with pstrb 0 returned pslverr");
  }
  expect(b, "CNT_LINE_ERR after a write with pstrb 0", REG_CNT_LINE_ERR, 0);

  compare_all(b);
  return env.finish(b.name);
}

// LINE_PERIOD, OUT_DELAY_MAX, FRAME_COUNT and STATUS under rst_n alone and
// under presetn alone, over four frames. The second frame runs above the
// maximum delay so that STATUS.DELAY_OVER is set when rst_n comes.
int run_reg_measured(Bench& b) {
  Env& env = b.env;
  TestCfg cfg = register_cfg();
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  b.regs = register_map(b.depth_build);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(b.name);
  }
  cfg.regs = scene->regs;
  auto setup = [&]() {
    env.program(cfg);
#ifdef CSD_TB_DEPTH
    b.depth.program_map(false, 0x174000000ull, 0x175000000ull);
#endif
  };
  setup();
  const uint32_t period = static_cast<uint32_t>(cfg.period);
  const uint32_t delay_max = 50 * period - cfg.width - 64;
  const int over_delay = 56 * cfg.period;
  const uint64_t drain = static_cast<uint64_t>(over_delay) + 40ull * cfg.period;

  auto frame = [&](int index, bool compare) {
    FramePlan plan;
    const size_t n = scene->frames.size();
    plan.image = &scene->frames[index % n];
    plan.truth = index % n < scene->truth.size() ? &scene->truth[index % n] : nullptr;
    plan.gap_lines = cfg.gap_lines;
    if (!compare) {
      plan.compare = false;
      plan.expect_lines = cfg.height;
    }
    return env.plan_frame(plan);
  };
  auto pulse = [&](int which) {
    env.assert_rst(which, true);
    env.run(kShortReset);
    env.assert_rst(which, false);
  };
  auto measured = [&](const char* when, uint32_t want_period, uint32_t want_max,
                      uint32_t want_count, uint32_t status_mask, uint32_t want_status) {
    const uint32_t got_period = env.apb_read(REG_LINE_PERIOD);
    const uint32_t got_max = env.apb_read(REG_OUT_DELAY_MAX);
    const uint32_t got_count = env.apb_read(REG_FRAME_COUNT);
    const uint32_t got_status = env.apb_read(REG_STATUS);
    std::printf("%s: LINE_PERIOD %u, OUT_DELAY_MAX %u, FRAME_COUNT %u, STATUS 0x%x (expected %u, "
                "%u, %u, 0x%x under mask 0x%x)\n",
                when, got_period, got_max, got_count, got_status, want_period, want_max,
                want_count, want_status, status_mask);
    if (got_period != want_period || got_max != want_max || got_count != want_count ||
        (got_status & status_mask) != want_status) {
      env.fail("%s: LINE_PERIOD %u, OUT_DELAY_MAX %u, FRAME_COUNT %u, STATUS 0x%x, expected %u, "
               "%u, %u and STATUS 0x%x under mask 0x%x",
               when, got_period, got_max, got_count, got_status, want_period, want_max, want_count,
               want_status, status_mask);
    }
  };

  // Frame 0 within the limits
  const int first = frame(0, true);
  if (!run_to(b, first, 6, 0)) {
    return env.finish(b.name);
  }
  measured("line 6 of frame 0", period, delay_max, 1, 0x3, 0);
  stream_all(b, drain);

  // rst_n alone keeps the measured values and restarts FRAME_COUNT
  pulse(0);
  measured("after rst_n alone", period, delay_max, 0, 0x3, 0);

  // Frame 1 above the maximum, then rst_n alone with DELAY_OVER set
  env.err_rise_ok[0] = true;
  env.err_rise_ok[1] = true;
  env.apb_write(REG_OUT_DELAY, over_delay);
  const int over = frame(1, false);
  if (!run_to(b, over, 6, 0)) {
    return env.finish(b.name);
  }
  measured("line 6 of frame 1 at OUT_DELAY 56 P", period, delay_max, 1, 0x1, 1);
  stream_all(b, drain);
  const uint32_t status_before = env.apb_read(REG_STATUS);
  const uint32_t irq_before = env.apb_read(REG_IRQ_STATUS);
  std::printf("before rst_n: STATUS 0x%x, IRQ_STATUS 0x%x\n", status_before, irq_before);
  if (!(irq_before & 0x8)) {
    env.fail("IRQ_STATUS 0x%x after a frame above OUT_DELAY_MAX: DELAY_OVER expected", irq_before);
  }
  pulse(0);
  measured("after rst_n alone with DELAY_OVER set", period, delay_max, 0, 0x3, 1);
  expect(b, "IRQ_STATUS after rst_n alone", REG_IRQ_STATUS, irq_before);
  env.err_rise_ok[0] = false;
  env.err_rise_ok[1] = false;

  // Frame 2 within the limits, then presetn alone: every register at its
  // reset value, the measured ones included
  env.apb_write(REG_OUT_DELAY, cfg.out_delay);
  b.write(REG_IRQ_STATUS, 0xF);
  const int third = frame(0, true);
  if (!run_to(b, third, 6, 0)) {
    return env.finish(b.name);
  }
  measured("line 6 of frame 2", period, delay_max, 1, 0x1, 0);
  stream_all(b, drain);
  pulse(2);
  check_all(b, "after presetn alone", reset_values(b));
  measured("after presetn alone", 0, 0, 0, 0x3, 0);

  // Measured again after presetn
  setup();
  const int fourth = frame(1, true);
  if (!run_to(b, fourth, 6, 0)) {
    return env.finish(b.name);
  }
  measured("line 6 of frame 3 after presetn", period, delay_max, 1, 0x1, 0);
  stream_all(b, drain);

  compare_all(b);
  return env.finish(b.name);
}

}  // namespace

#ifdef CSD_TB_DEPTH

int test_depth_apb_after_reset(Env& env, Depth& depth) {
  BENCH(env, depth, "depth_apb_after_reset");
  return run_apb_after_reset(bench);
}

int test_depth_reg_map(Env& env, Depth& depth) {
  BENCH(env, depth, "depth_reg_map");
  return run_regmap(bench);
}

int test_depth_reg_access(Env& env, Depth& depth) {
  BENCH(env, depth, "depth_reg_access");
  return run_reg_access(bench);
}

int test_depth_reg_measured(Env& env, Depth& depth) {
  BENCH(env, depth, "depth_reg_measured");
  return run_reg_measured(bench);
}

#else

namespace {

int test_reg_map(Env& env) {
  BENCH(env, depth, "reg_map");
  return run_regmap(bench);
}

int test_apb_after_reset(Env& env) {
  BENCH(env, depth, "apb_after_reset");
  return run_apb_after_reset(bench);
}

int test_reg_access(Env& env) {
  BENCH(env, depth, "reg_access");
  return run_reg_access(bench);
}

int test_reg_measured(Env& env) {
  BENCH(env, depth, "reg_measured");
  return run_reg_measured(bench);
}

const TestRegistrar apb_after_reset_entry(
    "apb_after_reset", test_apb_after_reset,
    "wait states of a read and a write soon after each reset alone");

const TestRegistrar reg_access_entry(
    "reg_access", test_reg_access,
    "pstrb on every read-write register, pprot, unaligned addresses, bits outside the fields, "
    "then strobed writes to IRQ_STATUS and an error counter after one frame");

const TestRegistrar reg_measured_entry(
    "reg_measured", test_reg_measured,
    "LINE_PERIOD, OUT_DELAY_MAX, FRAME_COUNT and STATUS under rst_n alone, with DELAY_OVER clear "
    "and set, and under presetn alone, over four frames");

const TestRegistrar reg_map_entry(
    "reg_map", test_reg_map,
    "every address, access type and field width, then counters, statistics, interrupt and each "
    "reset alone over four frames");

}  // namespace

#endif

#endif  // CSD_TB_FULL

}  // namespace tb
