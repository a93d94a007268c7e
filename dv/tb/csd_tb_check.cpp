// Harness checks: stage comparison with the model, latency, counters, accuracy

#include <algorithm>
#include <cstdio>
#include <iostream>
#include <stdexcept>
#include <sstream>

#include "Vcsd_top.h"
#include "csd_check.h"
#include "csd_tb.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kMismatchesShown = 4;
constexpr int kLatencySpread = 8;
constexpr int kLatencyPeriods = 80;

const char* const kStageName[ST_COUNT] = {"peak", "gres", "sparse", "dense", "fused", "path"};
const char* const kStageFields[ST_COUNT] = {
    "mask_on textured search row col", "lr_kept lr_k rl_kept rl_k amb", "lr_kept lr_d rl_kept rl_d",
    "none lr_valid lr_d rl_valid rl_d", "r flag", "cmds"};

// The netlist run (make gls-top) cannot read the nets that the monitor takes
// from inside csd_gmatch and csd_path, so those fields are left out there.
#ifdef CSD_GLS_GMATCH
constexpr bool kGresRlSeen = false;
#else
constexpr bool kGresRlSeen = true;
#endif
#ifdef CSD_GLS_PATH
constexpr bool kPathSeen = false;
#else
constexpr bool kPathSeen = true;
#endif

Tx make_tx(int frame, int row, int col, bool last, std::vector<int64_t> val) {
  Tx tx;
  tx.parity = frame & 1;
  tx.row = row;
  tx.col = col;
  tx.last = last;
  tx.val = std::move(val);
  return tx;
}

// Model transactions in the common shape
std::vector<Tx> model_tx(const csd::FrameResult& res, int stage) {
  std::vector<Tx> out;
  switch (stage) {
    case ST_PEAK:
      for (const auto& t : res.peaks) {
        out.push_back(make_tx(t.frame, t.brow, t.block, t.last,
                              {t.mask_on, t.textured, t.search, t.row, t.col}));
      }
      break;
    case ST_GRES:
      for (const auto& t : res.gres) {
        out.push_back(make_tx(t.frame, t.brow, t.block, t.last,
                              {t.lr_kept, t.lr_k, kGresRlSeen ? t.rl_kept : 0,
                               kGresRlSeen ? t.rl_k : 0, t.amb}));
      }
      break;
    case ST_SPARSE:
      for (const auto& t : res.sparse) {
        out.push_back(make_tx(t.frame, t.row, t.col, t.last, {t.lr_kept, t.lr_d, t.rl_kept, t.rl_d}));
      }
      break;
    case ST_DENSE:
      for (const auto& t : res.dense) {
        out.push_back(make_tx(t.frame, t.row, t.col, t.last,
                              {t.none, t.lr_valid, t.lr_d, t.rl_valid, t.rl_d}));
      }
      break;
    case ST_FUSED:
      for (const auto& t : res.fused) {
        out.push_back(make_tx(t.frame, t.row, t.x, t.last, {t.r, t.flag}));
      }
      break;
    case ST_PATH:
      for (const auto& t : res.paths) {
        out.push_back(make_tx(t.frame, t.line, t.index, t.last, {t.cmds}));
      }
      break;
    default: break;
  }
  return out;
}

std::string show(const Tx& tx, int stage) {
  std::ostringstream text;
  text << "{";
  for (size_t i = 0; i < tx.val.size(); ++i) {
    if (stage == ST_PATH) {
      char word[16];
      std::snprintf(word, sizeof word, "%08llx", static_cast<unsigned long long>(tx.val[i]));
      text << word;
    } else {
      text << (i ? " " : "") << tx.val[i];
    }
  }
  text << (tx.last ? " last" : "") << " p" << tx.parity << "}";
  return text.str();
}

bool same(const Tx& a, const Tx& b) {
  return a.parity == b.parity && a.row == b.row && a.col == b.col && a.last == b.last &&
         a.val == b.val;
}

}  // namespace

std::vector<Tx> model_stage_tx(const csd::FrameResult& res, int stage) { return model_tx(res, stage); }

bool same_tx(const Tx& a, const Tx& b) { return same(a, b); }

bool Env::compare_frames() {
  std::printf("stage comparison (fields: ");
  for (int stage = 0; stage < ST_COUNT; ++stage) {
    std::printf("%s%s [%s]", stage ? ", " : "", kStageName[stage], kStageFields[stage]);
  }
  std::printf(")\n");
  if (!kGresRlSeen) {
    std::printf("gres rl_kept and rl_k not observed: csd_gmatch is a netlist\n");
  }
  if (!kPathSeen) {
    std::printf("path stage not observed: csd_path is a netlist\n");
  }

  // Stage records by input frame
  //
  // Line paths of a frame closed early can still be built after the frame two
  // on, which has the same parity, has started. They come in frame order and
  // from line 0 up, so a path record stays with the frame of the record before
  // it while its parity is the same and its line does not go back, and a new
  // frame is the next one of its parity with a complete block-row.
  std::vector<std::vector<Tx>> seen[ST_COUNT];
  for (int stage = 0; stage < ST_COUNT; ++stage) {
    seen[stage].resize(frames.size());
    InFrame* path_frame = nullptr;
    int path_line = 0;
    for (const Tx& tx : stage_tx[stage]) {
      InFrame* frame = frame_for(tx.parity, tx.cycle);
      if (!frame) {
        ++unmapped_tx;
        continue;
      }
      if (stage == ST_PATH && path_frame && path_frame->epoch == frame->epoch) {
        if (path_frame->parity == tx.parity && tx.row >= path_line) {
          frame = path_frame;
        } else {
          for (InFrame* next = path_frame + 1; next < frame; ++next) {
            if (next->parity == tx.parity && next->repaired.lines >= 16) {
              frame = next;
              break;
            }
          }
        }
      }
      if (stage == ST_PATH) {
        path_frame = frame;
        path_line = tx.row;
      }
      seen[stage][frame - frames.data()].push_back(tx);
    }
  }

  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  csd::Model model(build);
  int model_epoch = -1;
  expected.clear();
  for (const InFrame& frame : frames) {
    if (frame.epoch != model_epoch) {
      model.reset();
      model_epoch = frame.epoch;
    }
    try {
      expected.push_back(model.run_frame(frame.regs, frame.repaired, frame.ctl));
    } catch (const std::exception& error) {
      fail("model refused frame %d.%d: %s", frame.epoch, frame.ordinal, error.what());
      return false;
    }
  }

  // Stage records in input order
  //
  // Each stage takes the frames of a parity in input order, a frame's rows
  // from the top, so a record whose row and column move on stays with the
  // frame of the last record of its parity. Any other record opens the next
  // frame of its parity that has started and has records in the model, or
  // the next one that has started when none has.
  if (records_in_order) {
    unmapped_tx = 0;
    for (int stage = 0; stage < ST_COUNT; ++stage) {
      seen[stage].assign(frames.size(), {});
      int current[2] = {-1, -1};
      int row[2] = {0, 0}, col[2] = {0, 0};
      for (const Tx& tx : stage_tx[stage]) {
        const int parity = tx.parity;
        const InFrame* newest = frame_for(parity, tx.cycle);
        if (!newest) {
          ++unmapped_tx;
          continue;
        }
        const int limit = static_cast<int>(newest - frames.data());
        const bool moves_on = tx.row > row[parity] || (tx.row == row[parity] && tx.col > col[parity]);
        if (current[parity] < 0 || !moves_on ||
            frames[current[parity]].epoch != newest->epoch) {
          int next = -1, started = -1;
          for (int f = current[parity] + 1; f <= limit; ++f) {
            if (frames[f].parity != parity || frames[f].epoch != newest->epoch) {
              continue;
            }
            if (started < 0) {
              started = f;
            }
            if (!model_tx(expected[f], stage).empty()) {
              next = f;
              break;
            }
          }
          if (next < 0 && started < 0) {
            ++unmapped_tx;
            continue;
          }
          current[parity] = next >= 0 ? next : started;
        }
        row[parity] = tx.row;
        col[parity] = tx.col;
        seen[stage][current[parity]].push_back(tx);
      }
    }
  }
  if (unmapped_tx) {
    fail("%d stage transactions arrived outside every input frame", unmapped_tx);
  }

  bool all_ok = true;
  for (size_t f = 0; f < frames.size(); ++f) {
    InFrame& frame = frames[f];
    const csd::FrameResult& res = expected[f];
    if (!frame.compare) {
      std::printf("  frame %d.%d: not compared (input faults or reset)\n", frame.epoch,
                  frame.ordinal);
      continue;
    }

    // Stages
    std::string summary;
    for (int stage = 0; stage < ST_COUNT; ++stage) {
      if (stage == ST_PATH && !kPathSeen) {
        summary += std::string(" ") + kStageName[stage] + " not observed";
        continue;
      }
      const std::vector<Tx> want = model_tx(res, stage);
      const std::vector<Tx>& got = seen[stage][f];
      int bad = 0;
      const size_t common = std::min(want.size(), got.size());
      for (size_t i = 0; i < common; ++i) {
        if (!same(want[i], got[i])) {
          if (bad < kMismatchesShown) {
            std::printf("  mismatch %s frame %d.%d row %d col %d: expected %s seen row %d col %d %s\n",
                        kStageName[stage], frame.epoch, frame.ordinal, want[i].row, want[i].col,
                        show(want[i], stage).c_str(), got[i].row, got[i].col,
                        show(got[i], stage).c_str());
          }
          ++bad;
        }
      }
      if (want.size() != got.size()) {
        std::printf("  mismatch %s frame %d.%d: expected %zu beats, seen %zu\n", kStageName[stage],
                    frame.epoch, frame.ordinal, want.size(), got.size());
      }
      const bool ok = bad == 0 && want.size() == got.size();
      summary += std::string(" ") + kStageName[stage] + (ok ? " ok" : " BAD") + "(" +
                 std::to_string(got.size()) + "/" + std::to_string(want.size()) + ")";
      if (!ok) {
        fail("frame %d.%d stage %s: %d of %zu beats differ, %zu expected, %zu seen", frame.epoch,
             frame.ordinal, kStageName[stage], bad, common, want.size(), got.size());
        all_ok = false;
      }
    }

    // Eye lines
    for (int eye = 0; eye < eyes; ++eye) {
      std::vector<const EyeLineRec*> lines;
      for (const EyeLineRec& line : sinks[eye].lines) {
        if (line.epoch == frame.epoch && line.frame == frame.ordinal) {
          lines.push_back(&line);
        }
      }
      const auto& want = res.eye[eye];
      int bad = 0;
      int late = 0;
      for (size_t y = 0; y < std::min(want.size(), lines.size()); ++y) {
        if (stall_checked[eye]) {
          break;
        }
        const EyeLineRec& got = *lines[y];
        const bool black = std::all_of(got.pix.begin(), got.pix.end(),
                                       [](uint32_t pixel) { return pixel == kBlack; });
        if (frame.late_lines_ok && black && got.err && got.pix != want[y].pix) {
          ++late;
          continue;
        }
        int x_bad = -1;
        for (size_t x = 0; x < want[y].pix.size(); ++x) {
          if (x >= got.pix.size() || got.pix[x] != want[y].pix[x]) {
            x_bad = static_cast<int>(x);
            break;
          }
        }
        if (x_bad >= 0 || got.err != want[y].err) {
          if (bad < kMismatchesShown) {
            if (x_bad >= 0) {
              std::printf("  mismatch eye%d frame %d.%d row %zu col %d: expected %06x seen %06x\n",
                          eye, frame.epoch, frame.ordinal, y, x_bad, want[y].pix[x_bad],
                          x_bad < static_cast<int>(got.pix.size()) ? got.pix[x_bad] : 0u);
            } else {
              std::printf("  mismatch eye%d frame %d.%d row %zu: expected tuser[1] %d seen %d\n", eye,
                          frame.epoch, frame.ordinal, y, want[y].err ? 1 : 0, got.err ? 1 : 0);
            }
          }
          ++bad;
        }
      }
      // check_stall has judged a frame that the eye ended early
      const bool count_ok = want.size() == lines.size() || stall_checked[eye];
      if (!count_ok) {
        std::printf("  mismatch eye%d frame %d.%d: expected %zu lines, seen %zu\n", eye, frame.epoch,
                    frame.ordinal, want.size(), lines.size());
      }
      const bool ok = bad == 0 && count_ok;
      const char* verdict = stall_checked[eye] ? " by check_stall" : ok ? " ok" : " BAD";
      summary += std::string(" eye") + std::to_string(eye) + verdict + "(" +
                 std::to_string(lines.size()) + "/" + std::to_string(want.size()) +
                 (late ? ", " + std::to_string(late) + " late" : std::string()) + ")";
      if (!ok) {
        fail("frame %d.%d eye%d: %d lines differ, %zu expected, %zu seen", frame.epoch,
             frame.ordinal, eye, bad, want.size(), lines.size());
        all_ok = false;
      }
    }
    std::printf("  frame %d.%d:%s\n", frame.epoch, frame.ordinal, summary.c_str());
  }
  return all_ok;
}

// Every eye line against its camera line
void Env::check_latency(const TestCfg& test_cfg, bool ready_always) {
  for (int eye = 0; eye < 2; ++eye) {
    int64_t low = INT64_MAX, high = INT64_MIN, worst = 0;
    int counted = 0, excluded = 0;
    uint64_t previous_done = 0;
    int previous_frame = -1, previous_epoch = -1;
    for (const EyeLineRec& line : sinks[eye].lines) {
      const InFrame* frame = nullptr;
      for (const InFrame& f : frames) {
        if (f.epoch == line.epoch && f.ordinal == line.frame) {
          frame = &f;
        }
      }
      if (!frame || line.line >= static_cast<int>(frame->line_ts.size())) {
        fail("eye%d line %d of frame %d.%d has no camera line", eye, line.line, line.epoch,
             line.frame);
        continue;
      }
      const uint64_t ts = frame->line_ts[line.line];
      const int64_t latency = static_cast<int64_t>(line.present) - static_cast<int64_t>(ts);
      worst = std::max(worst, latency);
      // Under backpressure a line may wait for the previous one to leave
      const bool waited = previous_epoch == line.epoch && previous_frame >= 0 &&
                          previous_done + 1 >= ts + frame->out_delay;
      previous_done = line.done;
      previous_frame = line.frame;
      previous_epoch = line.epoch;
      if (!ready_always && waited) {
        ++excluded;
        continue;
      }
      const int64_t offset = latency - frame->out_delay;
      low = std::min(low, offset);
      high = std::max(high, offset);
      ++counted;
    }
    const int64_t limit = static_cast<int64_t>(kLatencyPeriods) * test_cfg.period;
    if (counted == 0) {
      std::printf("latency eye%d: no lines measured\n", eye);
      fail("latency eye%d: no eye lines to measure", eye);
      continue;
    }
    std::printf("latency eye%d: %d lines (%d waited on backpressure), OUT_DELAY %+lld to %+lld cycles, "
                "spread %lld (limit %d), worst %lld cycles = %.2f line periods (limit %d)\n",
                eye, counted, excluded, static_cast<long long>(low), static_cast<long long>(high),
                static_cast<long long>(high - low), kLatencySpread, static_cast<long long>(worst),
                static_cast<double>(worst) / test_cfg.period, kLatencyPeriods);
    if (high - low > kLatencySpread) {
      fail("latency eye%d: spread %lld cycles exceeds %d", eye, static_cast<long long>(high - low),
           kLatencySpread);
    }
    if (worst > limit) {
      fail("latency eye%d: %lld cycles exceeds %d line periods", eye, static_cast<long long>(worst),
           kLatencyPeriods);
    }
  }
}

// Error counters over APB
void Env::check_counters(bool expect_clean) {
  struct Counter {
    const char* name;
    uint32_t addr;
  };
  const Counter counters[] = {{"CNT_OVERRUN", REG_CNT_OVERRUN},   {"CNT_LINE_ERR", REG_CNT_LINE_ERR},
                              {"CNT_LATE_PRIOR", REG_CNT_LATE_PRIOR}, {"CNT_LATE_LINE", REG_CNT_LATE_LINE},
                              {"CNT_DRAM_ERR", REG_CNT_DRAM_ERR}};
  std::string text = "counters:";
  for (const Counter& counter : counters) {
    const uint32_t value = apb_read(counter.addr);
    text += std::string(" ") + counter.name + " " + std::to_string(value);
    if (expect_clean && value != 0) {
      fail("%s reads %u, expected 0 with the outputs ready", counter.name, value);
    }
  }
  const uint32_t period = apb_read(REG_LINE_PERIOD);
  const uint32_t frame_count = apb_read(REG_FRAME_COUNT);
  text += " LINE_PERIOD " + std::to_string(period) + " FRAME_COUNT " + std::to_string(frame_count);
  std::printf("%s\n", text.c_str());
  if (expect_clean && period != static_cast<uint32_t>(cfg.period)) {
    fail("LINE_PERIOD reads %u, the cameras run at %d", period, cfg.period);
  }
}

// Accuracy of the RTL's own sparse and fused rows against the scene truth
void Env::check_accuracy(bool enforce) {
  csd::Accuracy total;
  csd::Accuracy model_total;
  int measured = 0;
  for (size_t f = 0; f < frames.size() && f < expected.size(); ++f) {
    const InFrame& frame = frames[f];
    if (!frame.compare || !frame.truth) {
      continue;
    }
    csd::FrameResult rtl;
    for (const Tx& tx : stage_tx[ST_SPARSE]) {
      if (frame_for(tx.parity, tx.cycle) == &frame) {
        rtl.sparse.push_back({tx.parity, tx.row, tx.col, tx.last, tx.val[0] != 0,
                              static_cast<int>(tx.val[1]), tx.val[2] != 0,
                              static_cast<int>(tx.val[3])});
      }
    }
    for (const Tx& tx : stage_tx[ST_FUSED]) {
      if (frame_for(tx.parity, tx.cycle) == &frame) {
        rtl.fused.push_back({tx.parity, tx.row, tx.col, tx.last, static_cast<int>(tx.val[0]),
                             tx.val[1] != 0});
      }
    }
    for (const Tx& tx : stage_tx[ST_PATH]) {
      if (frame_for(tx.parity, tx.cycle) == &frame) {
        rtl.paths.push_back({tx.parity, tx.row, tx.col, tx.last, static_cast<uint32_t>(tx.val[0])});
      }
    }
    for (const Tx& tx : stage_tx[ST_DENSE]) {
      if (frame_for(tx.parity, tx.cycle) == &frame) {
        rtl.dense.push_back({tx.parity, tx.row, tx.col, tx.last, tx.val[0] != 0, tx.val[1] != 0,
                             static_cast<int>(tx.val[2]), tx.val[3] != 0,
                             static_cast<int>(tx.val[4])});
      }
    }
    std::printf("accuracy misses, frame %d.%d:\n", frame.epoch, frame.ordinal);
    std::ostringstream discard;
    const csd::Accuracy a = csd::measure_accuracy(rtl, *frame.truth, 6, std::cout);
    const csd::Accuracy m = csd::measure_accuracy(expected[f], *frame.truth, 0, discard);
    total.add(a);
    model_total.add(m);
    ++measured;
  }
  if (measured == 0) {
    std::printf("accuracy: no compared frame with ground truth\n");
    if (enforce) {
      fail("accuracy: nothing to measure");
    }
    return;
  }
  std::printf("accuracy (RTL, %d frames): valid disparities within 1 px %.3f (%d of %d, target "
              "0.95), textured unoccluded pixels valid %.3f (%d of %d, target 0.80), sparse kept "
              "within 1 px %.3f (%d of %d), sparse grid valid %.3f\n",
              measured, total.beat_accuracy(), total.beats_close, total.beats, total.beat_valid(),
              total.line_valid, total.line_pixels, total.sparse_accuracy(), total.kept_close,
              total.kept, total.sparse_valid());
  std::printf("accuracy (model, same frames): valid disparities within 1 px %.3f (%d of %d), "
              "textured unoccluded pixels valid %.3f\n",
              model_total.beat_accuracy(), model_total.beats_close, model_total.beats,
              model_total.beat_valid());
  std::string why;
  if (enforce && !csd::accuracy_meets(total, &why)) {
    fail("accuracy: %s (valid disparities within 1 px %.3f, textured valid %.3f, %d of %d frames "
         "without texture)",
         why.c_str(), total.beat_accuracy(), total.beat_valid(), total.untextured_frames,
         total.frames);
  }
}

// The prior buffers in DRAM against the model's grid fields of the last
// frame of each parity
void Env::check_prior_memory() {
  for (int parity = 0; parity < 2; ++parity) {
    int last = -1;
    for (size_t f = 0; f < frames.size() && f < expected.size(); ++f) {
      if (frames[f].epoch == epoch && frames[f].parity == parity && frames[f].compare &&
          frames[f].regs.prior_en && !frames[f].ctl.prior_write_failed) {
        last = static_cast<int>(f);
      }
    }
    if (last < 0) {
      continue;
    }
    int bad = 0, checked = 0;
    for (const csd::PriorTx& t : expected[last].dense) {
      const uint64_t addr = dram.base[parity] + static_cast<uint64_t>(t.row) * kPriorStride + 2 * t.col;
      const int want_lr = t.lr_valid ? std::min(t.lr_d, 254) : 255;
      const int want_rl = t.rl_valid ? std::min(t.rl_d, 254) : 255;
      const int got_lr = dram.peek(addr);
      const int got_rl = dram.peek(addr + 1);
      ++checked;
      if (want_lr != got_lr || want_rl != got_rl) {
        if (bad < kMismatchesShown) {
          std::printf("  mismatch prior buffer %d frame %d.%d row %d col %d: expected %d/%d seen %d/%d\n",
                      parity, frames[last].epoch, frames[last].ordinal, t.row, t.col, want_lr,
                      want_rl, got_lr, got_rl);
        }
        ++bad;
      }
    }
    std::printf("prior buffer %d: %d of %d samples differ from frame %d.%d\n", parity, bad, checked,
                frames[last].epoch, frames[last].ordinal);
    if (bad) {
      fail("prior buffer %d in DRAM: %d samples differ", parity, bad);
    }
  }
}

int Env::finish(const char* name) {
  const int assertion_errors = context->errorCount() - assertion_baseline;
  if (assertion_errors) {
    fail("%d SystemVerilog assertion failures", assertion_errors);
  }
  std::printf("cycles %llu, camera pixels lost %llu, eye beats %llu/%llu, DRAM reads %llu writes %llu "
              "(%llu W beats ahead of their address)\n",
              static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(cams.lost),
              static_cast<unsigned long long>(sinks[0].beats),
              static_cast<unsigned long long>(sinks[1].beats),
              static_cast<unsigned long long>(dram.reads), static_cast<unsigned long long>(dram.writes),
              static_cast<unsigned long long>(dram.early_beats));
  if (errors) {
    std::printf("FAIL %s (%d errors)\n", name, errors);
    return 1;
  }
  std::printf("PASS %s\n", name);
  return 0;
}

}  // namespace tb
