// DRAM read and write errors answered in the same cycle, on both tops

#include <cstdio>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#ifdef CSD_TB_DEPTH
#include "csd_tb_depth.h"
#endif

namespace tb {

#if defined(CSD_TB_DEPTH) || (!defined(CSD_TB_FULL) && !defined(CSD_TB_LAYOUT))

namespace {

constexpr int kResetCycles = 16;

#ifdef CSD_TB_DEPTH
using Outputs = Depth;
#else
struct Outputs {};
#endif

// Error frames read every prior row with an error response, SLVERR on even
// rows and DECERR on odd ones, and every write of theirs is answered with
// SLVERR. Each error read waits for an error write response, and the two are
// placed so that the response comes a set number of cycles after the read's
// last beat, 0 in the first error frame. On csd_top the responses placed are
// those of the prior rows, on csd_depth_top those of the map lines. Every
// error must count one in CNT_DRAM_ERR, and every prior row of an error frame
// one late prior. A whole frame follows each error frame, with no prior
// because the error frame's prior write failed.
int run_dram_err_same(Env& env, Outputs* outputs, const char* name,
                      const std::vector<int>& offsets) {
  TestCfg cfg;
  cfg.width = 64;
  cfg.height = 32;
  cfg.period = 512;
  cfg.out_delay = 48 * cfg.period;
  cfg.gap_lines = 56;
  cfg.prior_en = true;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  cfg.regs.prior_en = true;
  env.program(cfg);
#ifdef CSD_TB_DEPTH
  outputs->program_map(true, 0x150000000ull, 0x160000000ull);
#endif

  const int rows = cfg.height / 4;
  std::vector<int> plans;
  int image = 0;
  auto frame = [&](bool errors) {
    FramePlan plan;
    plan.image = &scene->frames[image++ % scene->frames.size()];
    plan.gap_lines = cfg.gap_lines;
    for (int row = 0; errors && row < rows; ++row) {
      plan.late_rows.insert(row);
    }
    plan.prior_write_failed = errors;
    plans.push_back(env.plan_frame(plan));
  };
  frame(false);
  for (size_t k = 0; k < offsets.size(); ++k) {
    frame(true);
    frame(false);
  }
  for (int row = 0; row < rows; ++row) {
    env.dram.error_rows.insert(row);
  }
  env.dram.decerr_odd_rows = true;
#ifdef CSD_TB_DEPTH
  for (size_t k = 0; k < offsets.size(); ++k) {
    outputs->map_done_want[plans[2 * k + 1]] = false;
  }
  Dram* dram = &env.dram;
  env.dram.pair_write = [dram](uint64_t addr) {
    int buffer = -1;
    return dram->prior_row(addr, &buffer) < 0;
  };
#endif

  // Each error frame from two line periods before it to two before the next,
  // with CNT_DRAM_ERR read at the end of its window
  auto run_to = [&](uint64_t at) {
    while (env.cycle < at && !env.stopped) {
#ifdef CSD_TB_DEPTH
      outputs->take_due();
#endif
      env.tick();
    }
  };
  uint32_t counted_before = 0;
  size_t reads_before = 0, writes_before = 0;
  uint64_t errors_total = 0;
  for (size_t k = 0; k < offsets.size() && !env.stopped; ++k) {
    run_to(env.plans[plans[2 * k + 1]].start - 2ull * cfg.period);
    env.dram.error_active = true;
    env.dram.write_error_active = true;
    env.dram.pairs_left = rows;
    env.dram.pair_offset = offsets[k];
    run_to(env.plans[plans[2 * k + 2]].start - 2ull * cfg.period);
    env.dram.error_active = false;
    env.dram.write_error_active = false;
    env.dram.pairs_left = 0;

    const std::vector<uint64_t>& reads = env.dram.read_error_cycles;
    const std::vector<uint64_t>& writes = env.dram.write_error_cycles;
    int hits = 0;
    for (size_t r = reads_before; r < reads.size(); ++r) {
      for (size_t w = writes_before; w < writes.size(); ++w) {
        hits += static_cast<int64_t>(writes[w]) - static_cast<int64_t>(reads[r]) == offsets[k];
      }
    }
    const uint64_t errors = (reads.size() - reads_before) + (writes.size() - writes_before);
    errors_total += errors;
    const uint32_t counted = env.apb_read(REG_CNT_DRAM_ERR);
    std::printf("error frame %zu: %zu read errors, %zu write errors, %d write errors %d cycles "
                "after a read error's last beat; CNT_DRAM_ERR rose by %u (%llu expected)\n",
                k, reads.size() - reads_before, writes.size() - writes_before, hits, offsets[k],
                counted - counted_before, static_cast<unsigned long long>(errors));
    if (reads.size() - reads_before != static_cast<size_t>(rows) || hits != rows) {
      env.fail("error frame %zu: %zu read errors and %d write errors %d cycles after one, "
               "expected %d of each",
               k, reads.size() - reads_before, hits, offsets[k], rows);
    }
    if (counted - counted_before != errors) {
      env.fail("error frame %zu (write errors %d cycles after read errors): CNT_DRAM_ERR rose "
               "by %u, expected %llu",
               k, offsets[k], counted - counted_before, static_cast<unsigned long long>(errors));
    }
    counted_before = counted;
    reads_before = reads.size();
    writes_before = writes.size();
  }

#ifdef CSD_TB_DEPTH
  outputs->stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
#else
  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
#endif
  env.run(64);

  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t late_line = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior_want = static_cast<uint32_t>(rows * offsets.size());
  std::printf("CNT_DRAM_ERR %u (%llu expected), CNT_LATE_PRIOR %u (%u expected), CNT_OVERRUN %u, "
              "CNT_LINE_ERR %u, CNT_LATE_LINE %u (0 expected)\n",
              dram_err, static_cast<unsigned long long>(errors_total), late_prior,
              late_prior_want, overrun, line_err, late_line);
  if (dram_err != errors_total) {
    env.fail("CNT_DRAM_ERR reads %u, expected %llu", dram_err,
             static_cast<unsigned long long>(errors_total));
  }
  if (late_prior != late_prior_want) {
    env.fail("CNT_LATE_PRIOR reads %u, expected %u", late_prior, late_prior_want);
  }
  if (overrun || line_err || late_line) {
    env.fail("CNT_OVERRUN %u, CNT_LINE_ERR %u, CNT_LATE_LINE %u, expected 0", overrun, line_err,
             late_line);
  }
#ifdef CSD_TB_DEPTH
  outputs->check_latency(cfg, true);
  env.compare_frames();
  outputs->compare();
#else
  env.check_latency(cfg, true);
  env.compare_frames();
#endif
  return env.finish(name);
}

#ifndef CSD_TB_DEPTH
int test_dram_err_same_cycle(Env& env) {
  return run_dram_err_same(env, nullptr, "dram_err_same_cycle", {0, 1, -1});
}

const TestRegistrar dram_err_same_cycle_entry(
    "dram_err_same_cycle", test_dram_err_same_cycle,
    "every prior read and write of a frame answered with an error, each prior write response in "
    "the cycle of a read error's last beat, then one cycle after and one before it");
#endif

}  // namespace

#ifdef CSD_TB_DEPTH
int test_depth_dram_err_same_cycle(Env& env, Depth& depth) {
  return run_dram_err_same(env, &depth, "depth_dram_err_same_cycle", {0, -1, 1, -2, 2});
}
#endif

#endif

}  // namespace tb
