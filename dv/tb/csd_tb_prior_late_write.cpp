// Prior writes answered so late that the next frame fetches rows before their answer

#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"

namespace tb {

#if !defined(CSD_TB_FULL) && !defined(CSD_TB_LAYOUT) && !defined(CSD_TB_DEPTH)

namespace {

constexpr int kResetCycles = 16;

// The DRAM answers each prior write of frames 0, 1 and 2, and commits its
// data, 46, 52 and 58 line periods after the burst, so the answers to one
// frame's rows fall among the next frame's row fetches at the least frame
// period and the least line period. In the test build the answers come 2 to
// 32 line periods before the fetches at 34 to 46 line periods. A row whose read is not issued has no prior, and the row counts
// one late prior when its matcher asks for it. The rows that a frame does
// not fetch are taken from the AR channel and set as rows without prior in
// the model, so every stage must still match, and CNT_LATE_PRIOR must count
// them. Reads are answered within 200 cycles, so no row that is read comes
// late. The rows that the fetch times of design.rst (row j at line 4j - 4)
// put before their answer are printed next to them.
int test_prior_late_write(Env& env) {
  TestCfg cfg;
  cfg.width = 64;
  cfg.height = 32;
  cfg.period = std::max(cfg.width + 64, (90 * cfg.width + 7 * kBuildLanes - 1) / (7 * kBuildLanes));
  cfg.out_delay = 48 * cfg.period;
  cfg.gap_lines = cfg.out_delay / cfg.period + 4;
  cfg.prior_en = true;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish("prior_late_write");
  }
  cfg.regs = scene->regs;
  cfg.regs.prior_en = true;
  env.program(cfg);
  env.dram.max_latency = 200;
  env.dram.commit_at_response = true;

  const std::vector<int> delays = {46, 52, 58, 0, 0};
  std::vector<int> plans;
  for (size_t f = 0; f < delays.size(); ++f) {
    FramePlan plan;
    plan.image = &scene->frames[f % scene->frames.size()];
    plan.gap_lines = cfg.gap_lines;
    plans.push_back(env.plan_frame(plan));
  }

  // A frame's delay from its first write on, which comes after the last
  // answer of the frame before
  for (size_t f = 0; f < delays.size() && !env.stopped; ++f) {
    const uint64_t at = env.plans[plans[f]].start + 4ull * cfg.period;
    env.run_until([&]() { return env.cycle >= at; }, at - env.cycle + 1, "the frame's line 4");
    env.dram.write_delay = delays[f] * cfg.period;
  }
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 60ull * cfg.period);
  env.run(64);

  // Fetches and answers of every row, frame by frame
  const int rows = cfg.height / 4;
  uint32_t skipped_total = 0;
  for (size_t f = 1; f < env.frames.size(); ++f) {
    InFrame& frame = env.frames[f];
    const InFrame& before = env.frames[f - 1];
    const uint64_t end = f + 1 < env.frames.size() ? env.frames[f + 1].sof_cycle : env.cycle;
    std::set<int> skipped;
    std::string table;
    for (int row = 0; row < rows; ++row) {
      bool fetched = false;
      for (const auto& [addr, cycle] : env.dram.read_log) {
        int buffer = -1;
        fetched = fetched || (env.dram.prior_row(addr, &buffer) == row && buffer == before.parity &&
                              cycle >= frame.sof_cycle && cycle < end);
      }
      uint64_t answered = 0;
      for (const auto& [addr, cycle] : env.dram.answer_log) {
        int buffer = -1;
        if (env.dram.prior_row(addr, &buffer) == row && buffer == before.parity &&
            cycle > before.sof_cycle && cycle < end) {
          answered = cycle;
        }
      }
      const uint64_t fetch_at =
          row == 0 ? frame.sof_cycle : frame.line_ts[static_cast<size_t>(4 * row - 4)];
      if (!fetched) {
        skipped.insert(row);
      }
      table += " " + std::to_string(row) + (fetched ? ":read" : ":skipped") + "(answered " +
               std::to_string(static_cast<int64_t>(answered) - static_cast<int64_t>(fetch_at)) +
               " cycles from the fetch)";
    }
    std::printf("frame %zu rows:%s\n", f, table.c_str());
    frame.ctl.late_prior_rows = skipped;
    skipped_total += static_cast<uint32_t>(skipped.size());
  }

  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t late_line = env.apb_read(REG_CNT_LATE_LINE);
  std::printf("CNT_LATE_PRIOR %u (%u expected, one per row not read), CNT_DRAM_ERR %u, "
              "CNT_OVERRUN %u, CNT_LINE_ERR %u, CNT_LATE_LINE %u (0 expected)\n",
              late_prior, skipped_total, dram_err, overrun, line_err, late_line);
  if (skipped_total == 0) {
    env.fail("every prior row was read, so no row was fetched before its write was answered");
  }
  if (late_prior != skipped_total) {
    env.fail("CNT_LATE_PRIOR reads %u, expected %u", late_prior, skipped_total);
  }
  if (dram_err || overrun || line_err || late_line) {
    env.fail("CNT_DRAM_ERR %u, CNT_OVERRUN %u, CNT_LINE_ERR %u, CNT_LATE_LINE %u, expected 0",
             dram_err, overrun, line_err, late_line);
  }
  env.check_latency(cfg, true);
  env.compare_frames();
  return env.finish("prior_late_write");
}

const TestRegistrar prior_late_write_entry(
    "prior_late_write", test_prior_late_write,
    "prior writes answered 46, 52 and 58 line periods after their bursts, among the next frame's "
    "row fetches");

}  // namespace

#endif

}  // namespace tb
