// The prior across aresetn and prior reads across rst_n on csd_top

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "verilated.h"

namespace tb {

#if !defined(CSD_TB_FULL) && !defined(CSD_TB_LAYOUT) && !defined(CSD_TB_DEPTH)

namespace {

constexpr int kResetCycles = 16;
constexpr uint8_t kFill = 0xA5;

// Two weakly textured ramps whose disparity changes by about two pixels per
// fine row, so that a frame matched with the prior differs from one matched
// without it, and neighbouring prior rows differ in DRAM
const char* const kSceneConfig = R"({
 "d_max": 63,
 "sizes": [[128, 64]],
 "defaults": {"frames": 2, "offset": 0, "prior_en": 1, "mask_min": 1, "mask_max": 65535,
   "tex_thresh": 32, "alpha_g": 16, "alpha_l": 8, "eye_x": 0, "eye_dist": 64, "dmax": 63,
   "margin_g": 128, "margin_l": 40, "accuracy_target": 1},
 "scenes": {
  "ramp_a": {"seed": 411, "layers": [{"d0": 8, "dx": 10, "dy": 40, "texture": "noise", "contrast": 60}]},
  "ramp_b": {"seed": 412, "layers": [{"d0": 10, "dx": -8, "dy": 40, "texture": "noise", "contrast": 60}]}
 }
}
)";

const csd::Scene* load_scene(Env& env, const std::string& name, int width, int height) {
  std::system(("mkdir -p " + env.run_dir).c_str());
  const std::string config = env.run_dir + "/prior_rst_scenes.json";
  {
    std::ofstream out(config);
    out << kSceneConfig;
  }
  const std::string size = std::to_string(width) + "x" + std::to_string(height);
  const std::string command = "python3 dv/tests/cases/scenes.py --config " + config + " --out " +
                              env.run_dir + " --size " + size + " " + name + " > /dev/null";
  if (std::system(command.c_str()) != 0) {
    env.fail("scene generator failed: %s", command.c_str());
    return nullptr;
  }
  auto scene = std::make_unique<csd::Scene>();
  std::string error;
  const std::string path = env.run_dir + "/" + name + "_" + size + ".scn";
  if (!csd::read_scene(path, scene.get(), &error)) {
    env.fail("cannot read scene %s: %s", path.c_str(), error.c_str());
    return nullptr;
  }
  env.scenes.push_back(std::move(scene));
  return env.scenes.back().get();
}

struct Setup {
  TestCfg cfg;
  const csd::Scene* scene[2] = {nullptr, nullptr};
};

// Resets everything, programs the ramps' registers with the prior on and
// plans the frames, alternating the two ramps
bool start(Env& env, Setup& setup, int frame_count, const std::map<int, FramePlan>& special) {
  setup.cfg.prior_en = true;
  env.cfg = setup.cfg;
  env.reset_all(kResetCycles);
  setup.scene[0] = load_scene(env, "ramp_a", setup.cfg.width, setup.cfg.height);
  setup.scene[1] = setup.scene[0] ? load_scene(env, "ramp_b", setup.cfg.width, setup.cfg.height)
                                  : nullptr;
  if (!setup.scene[1]) {
    return false;
  }
  setup.cfg.regs = setup.scene[0]->regs;
  env.program(setup.cfg);
  for (int f = 0; f < frame_count; ++f) {
    const auto it = special.find(f);
    FramePlan plan = it == special.end() ? FramePlan() : it->second;
    plan.image = &setup.scene[f % 2]->frames[(f / 2) % 2];
    plan.gap_lines = setup.cfg.gap_lines;
    env.plan_frame(plan);
  }
  return true;
}

bool run_to_cycle(Env& env, uint64_t when) {
  while (env.cycle < when && !env.stopped) {
    env.tick();
  }
  return !env.stopped;
}

bool wait_sof(Env& env, int frame) {
  const uint64_t due = env.plans[frame].start + 4ull * env.cfg.period;
  return env.run_until([&]() { return static_cast<int>(env.frames.size()) > frame; },
                       due > env.cycle ? due - env.cycle : 1, "a start of frame");
}

uint64_t row_addr(const Env& env, int parity, int row) {
  return env.dram.base[parity] + static_cast<uint64_t>(row) * kPriorStride;
}

// Model result of one frame with the run's frame controls, edited
csd::FrameResult model_variant(Env& env, size_t target,
                               const std::function<void(size_t, csd::FrameCtl&)>& edit) {
  csd::Build build;
  build.w_max = kBuildW;
  build.h_max = kBuildH;
  build.d_max = kBuildD;
  build.lanes = kBuildLanes;
  csd::Model model(build);
  csd::FrameResult result;
  int model_epoch = -1;
  for (size_t f = 0; f <= target && f < env.frames.size(); ++f) {
    const InFrame& frame = env.frames[f];
    if (frame.epoch != model_epoch) {
      model.reset();
      model_epoch = frame.epoch;
    }
    csd::FrameCtl ctl = frame.ctl;
    edit(f, ctl);
    result = model.run_frame(frame.regs, frame.repaired, ctl);
  }
  return result;
}

// Matching stages only: the prior reaches the outputs through them
constexpr int kMatchStages[] = {ST_GRES, ST_SPARSE, ST_DENSE, ST_FUSED, ST_PATH};

int count_diff(const std::vector<Tx>& a, const std::vector<Tx>& b) {
  int diff = static_cast<int>(std::max(a.size(), b.size()) - std::min(a.size(), b.size()));
  for (size_t i = 0; i < std::min(a.size(), b.size()); ++i) {
    diff += same_tx(a[i], b[i]) ? 0 : 1;
  }
  return diff;
}

int model_diff(const csd::FrameResult& a, const csd::FrameResult& b) {
  int diff = 0;
  for (int stage : kMatchStages) {
    diff += count_diff(model_stage_tx(a, stage), model_stage_tx(b, stage));
  }
  return diff;
}

std::vector<Tx> rtl_stage(Env& env, size_t frame, int stage) {
  std::vector<Tx> out;
  for (const Tx& tx : env.stage_tx[stage]) {
    if (env.frame_for(tx.parity, tx.cycle) == &env.frames[frame]) {
      out.push_back(tx);
    }
  }
  return out;
}

int rtl_diff(Env& env, size_t frame, const csd::FrameResult& want) {
  int diff = 0;
  for (int stage : kMatchStages) {
    diff += count_diff(model_stage_tx(want, stage), rtl_stage(env, frame, stage));
  }
  return diff;
}

// The observer frame must come out differently with and without the prior of
// the frame before it, or its comparison shows nothing about that prior
void check_tells_prior(Env& env, size_t observer) {
  if (observer >= env.expected.size() || observer == 0) {
    env.fail("frame %zu has no model result", observer);
    return;
  }
  const csd::FrameResult other = model_variant(env, observer, [&](size_t f, csd::FrameCtl& ctl) {
    if (f == observer - 1) {
      ctl.prior_write_failed = !ctl.prior_write_failed;
    }
  });
  const int diff = model_diff(env.expected[observer], other);
  std::printf("frame %zu: %d stage beats differ between the prior of frame %zu used and not used\n",
              observer, diff, observer - 1);
  if (diff == 0) {
    env.fail("frame %zu comes out the same with and without the prior of frame %zu", observer,
             observer - 1);
  }
}

// The answer to a frame's last prior row against the cut. Each offset is the
// fall of aresetn less the cycle in which BVALID of that row's burst is first
// driven, so the cut comes 3 cycles after the fall. From offset 1 on the
// answer comes before the fall, and the frame must be the next frame's prior.
// At 0 and below the slave, reset with aresetn, never answers it, and the
// next frame must have none.
int test_rst_axi_prior_sweep(Env& env) {
  const std::vector<int> offsets = {-2, -1, 0, 1, 2, 3, 4};
  const int hits = static_cast<int>(offsets.size());
  Setup setup;
  if (!start(env, setup, hits + 1, {})) {
    return env.finish("rst_axi_prior_sweep");
  }
  const TestCfg& cfg = setup.cfg;
  const int last_row = cfg.height / 4 - 1;

  for (int k = 0; k < hits && !env.stopped; ++k) {
    const int offset = offsets[k];
    if (!wait_sof(env, k)) {
      break;
    }
    const uint64_t addr = row_addr(env, env.frames[k].parity, last_row);
    env.dram.hold_b_addr = addr;
    if (!env.run_until([&]() { return env.dram.response_next(addr); },
                       static_cast<uint64_t>(cfg.height + 40) * cfg.period,
                       "the write response of the last prior row")) {
      break;
    }
    env.run(4);
    const uint64_t answer = env.cycle + 2;
    const uint64_t fall = answer + offset;
    while (env.cycle <= std::max(answer, fall) && !env.stopped) {
      if (env.cycle == fall) {
        env.assert_rst(1, true);
      }
      if (env.cycle == answer) {
        env.dram.hold_b_addr = ~uint64_t{0};
      }
      env.tick();
    }
    const bool answered = offset > 0 && !env.dram.response_next(addr);
    if (offset > 0 && !answered) {
      env.fail("frame %d: the last prior row was not answered in cycle %llu", k,
               static_cast<unsigned long long>(answer));
    }
    run_to_cycle(env, fall + kResetCycles);
    env.assert_rst(1, false);
    env.frames[k].ctl.prior_write_failed = offset <= 0;
    std::printf("frame %d: last prior row %s in cycle %llu, aresetn falls in cycle %llu "
                "(offset %+d, cut %+d), so frame %d %s the prior of frame %d\n",
                k, answered ? "answered" : "held", static_cast<unsigned long long>(answer),
                static_cast<unsigned long long>(fall), offset, offset + 3, k + 1,
                offset > 0 ? "uses" : "has no prior, not", k);
  }

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  env.check_prior_memory();
  for (int k = 1; k <= hits && k < static_cast<int>(env.frames.size()); ++k) {
    check_tells_prior(env, k);
  }
  return env.finish("rst_axi_prior_sweep");
}

// Rows without a prior that a frame starting inside an AXI reset may have.
// interface.rst gives no rule for the rows fetched while the AXI side is in
// reset, so every set is allowed, and the one seen is printed.
void check_frame_in_reset(Env& env, size_t frame) {
  const std::vector<std::set<int>> choices = {{}, {0}, {0, 1}};
  int matched = -1;
  std::string seen;
  for (size_t c = 0; c < choices.size(); ++c) {
    const csd::FrameResult want = model_variant(env, frame, [&](size_t f, csd::FrameCtl& ctl) {
      if (f == frame) {
        ctl.late_prior_rows = choices[c];
      }
    });
    const int diff = rtl_diff(env, frame, want);
    seen += " " + std::to_string(diff);
    if (diff == 0 && matched < 0) {
      matched = static_cast<int>(c);
    }
  }
  // Not allowed, printed to show what the frame did: no prior at all
  const csd::FrameResult none = model_variant(env, frame, [&](size_t f, csd::FrameCtl& ctl) {
    if (f + 1 == frame) {
      ctl.prior_write_failed = true;
    }
  });
  std::printf("frame %zu: stage beats differing from the model with no prior in rows {}, {0} and "
              "{0, 1}:%s, and with no prior at all: %d\n", frame, seen.c_str(),
              rtl_diff(env, frame, none));
  if (matched < 0) {
    env.fail("frame %zu, started inside aresetn, matches the model with none of the allowed sets "
             "of rows without a prior", frame);
  }
}

// Starts of frame inside aresetn. A frame that starts while aresetn is low is
// open between the cut and the AXI side leaving reset, so it is no prior for
// the next frame. A frame that starts 8 cycles after the AXI side has left
// reset is.
int test_rst_axi_prior_sof(Env& env) {
  struct Hit {
    int frame;
    int fall;  // cycles from the planned start of frame
    bool open;
  };
  const std::vector<Hit> hits = {{2, -4, true}, {4, -14, true}, {6, -30, false}};
  std::map<int, FramePlan> special;
  for (const Hit& hit : hits) {
    FramePlan plan;
    plan.prior_write_failed = hit.open;
    if (hit.open) {
      plan.compare = false;
      plan.expect_lines = 64;
    }
    special[hit.frame] = plan;
  }
  Setup setup;
  if (!start(env, setup, 8, special)) {
    return env.finish("rst_axi_prior_sof");
  }
  const TestCfg& cfg = setup.cfg;

  std::vector<std::pair<uint64_t, uint64_t>> pulses;
  for (const Hit& hit : hits) {
    const uint64_t fall = env.plans[hit.frame].start + hit.fall;
    if (!run_to_cycle(env, fall)) {
      break;
    }
    env.assert_rst(1, true);
    run_to_cycle(env, fall + kResetCycles);
    env.assert_rst(1, false);
    pulses.push_back({fall, fall + kResetCycles});
  }

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  for (size_t h = 0; h < pulses.size(); ++h) {
    const Hit& hit = hits[h];
    if (hit.frame >= static_cast<int>(env.frames.size())) {
      env.fail("frame %d never started", hit.frame);
      continue;
    }
    const uint64_t sof = env.frames[hit.frame].sof_cycle;
    const uint64_t fall = pulses[h].first;
    const uint64_t rise = pulses[h].second;
    const bool inside = sof >= fall && sof < rise;
    std::printf("frame %d starts in cycle %llu, aresetn low in cycles %llu to %llu, AXI side out of "
                "reset in cycle %llu: start %s the reset, frame %d %s its prior\n",
                hit.frame, static_cast<unsigned long long>(sof), static_cast<unsigned long long>(fall),
                static_cast<unsigned long long>(rise - 1), static_cast<unsigned long long>(rise + 6),
                inside ? "inside" : "outside", hit.frame + 1, hit.open ? "must not use" : "must use");
    if (inside != hit.open || (!hit.open && sof < rise + 6)) {
      env.fail("frame %d: start of frame not placed as planned against the reset", hit.frame);
    }
  }
  env.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  env.check_prior_memory();
  for (const Hit& hit : hits) {
    if (hit.open) {
      check_frame_in_reset(env, hit.frame);
    }
    check_tells_prior(env, hit.frame + 1);
  }
  return env.finish("rst_axi_prior_sof");
}

// Index of the first stage record at or after `from` that belongs to a frame
// and row and satisfies `want`, or -1
int find_record(Env& env, int stage, size_t from, size_t frame, int row,
                const std::function<bool(const Tx&)>& want) {
  const auto& list = env.stage_tx[stage];
  for (size_t i = from; i < list.size(); ++i) {
    if (list[i].row == row && want(list[i]) &&
        env.frame_for(list[i].parity, list[i].cycle) == &env.frames[frame]) {
      return static_cast<int>(i);
    }
  }
  return -1;
}

int find_dense(Env& env, size_t from, size_t frame, int row,
               const std::function<bool(const Tx&)>& want) {
  return find_record(env, ST_DENSE, from, frame, row, want);
}

using Snapshot = std::map<uint64_t, std::vector<uint8_t>>;

Snapshot snapshot(const Env& env, int parity, int rows) {
  Snapshot out;
  for (int row = 0; row < rows; ++row) {
    for (int byte = 0; byte < kPriorStride; byte += 16) {
      const uint64_t addr = row_addr(env, parity, row) + byte;
      const auto it = env.dram.mem.find(addr);
      out[addr] = it == env.dram.mem.end() ? std::vector<uint8_t>() : it->second;
    }
  }
  return out;
}

// A prior row whose column 0 falls between the cut and the AXI side leaving
// reset. The prior writer must drop that row to its end, so the row keeps its
// old bytes and neither the row before it nor, for row 0, the other buffer is
// written. The rows before it hold what csd_dense sent before the fall, and
// the rows after it are written at their own addresses (design.rst, prior
// writer). The frame is no prior for the next one.
int test_rst_axi_prior_row(Env& env) {
  struct Hit {
    int frame;
    int row;
  };
  const std::vector<Hit> hits = {{2, 0}, {4, 5}};
  std::map<int, FramePlan> special;
  for (const Hit& hit : hits) {
    FramePlan plan;
    plan.prior_write_failed = true;
    plan.compare = false;
    plan.expect_lines = 64;
    special[hit.frame] = plan;
  }
  Setup setup;
  if (!start(env, setup, 7, special)) {
    return env.finish("rst_axi_prior_row");
  }
  const TestCfg& cfg = setup.cfg;
  const int rows = cfg.height / 4;

  for (const Hit& hit : hits) {
    const int k = hit.frame;
    if (!wait_sof(env, k)) {
      break;
    }
    const int parity = env.frames[k].parity;
    size_t cursor = env.stage_tx[ST_DENSE].size();
    // New records only, so that a wait does not rescan the whole list every cycle
    auto scan = [&](int row, const std::function<bool(const Tx&)>& want) {
      const int index = find_dense(env, cursor, k, row, want);
      if (index < 0) {
        cursor = env.stage_tx[ST_DENSE].size();
      }
      return index;
    };
    for (const auto& entry : snapshot(env, parity, rows)) {
      env.dram.mem[entry.first].assign(16, kFill);
    }

    // Fall: shortly before column 0 of the row, timed from the last sparse
    // row that ends before it, with the time from that row to column 0 in
    // the frame before less up to 100 cycles. The frame's start and the prior
    // row before are no anchors, because the time from the start to row 0
    // depends on the image and differs by 850 cycles between frames 1 and 2,
    // and row 5 begins more than 8 line periods after row 4 has been sent.
    const int first = find_dense(env, 0, k - 1, hit.row, [](const Tx& tx) { return tx.col == 0; });
    if (first < 0) {
      env.fail("frame %d sent no prior row %d", k - 1, hit.row);
      break;
    }
    const uint64_t col0_before = env.stage_tx[ST_DENSE][first].cycle;
    int anchor_row = -1;
    uint64_t anchor_before = 0;
    for (const Tx& tx : env.stage_tx[ST_SPARSE]) {
      if (tx.last && tx.cycle + 16 <= col0_before &&
          env.frame_for(tx.parity, tx.cycle) == &env.frames[k - 1]) {
        anchor_row = tx.row;
        anchor_before = tx.cycle;
      }
    }
    if (anchor_row < 0) {
      env.fail("frame %d: no sparse row ends 16 cycles or more before prior row %d", k - 1,
               hit.row);
      break;
    }
    const uint64_t lead = col0_before - anchor_before;
    const uint64_t margin = std::min<uint64_t>(100, lead / 2);
    const size_t from = env.stage_tx[ST_SPARSE].size();
    int anchor = -1;
    if (!env.run_until(
            [&]() {
              anchor = find_record(env, ST_SPARSE, from, k, anchor_row,
                                   [](const Tx& tx) { return tx.last; });
              return anchor >= 0;
            },
            static_cast<uint64_t>(4 * hit.row + 40) * cfg.period, "the sparse row before the cut")) {
      break;
    }
    const uint64_t fall = env.stage_tx[ST_SPARSE][anchor].cycle + lead - margin;
    std::printf("frame %d: sparse row %d ended %llu cycles before column 0 of prior row %d, "
                "aresetn falls %llu cycles after it in frame %d\n",
                k - 1, anchor_row, static_cast<unsigned long long>(lead), hit.row,
                static_cast<unsigned long long>(lead - margin), k);
    if (!run_to_cycle(env, fall)) {
      break;
    }
    if (find_dense(env, 0, k, hit.row, [](const Tx&) { return true; }) >= 0) {
      env.fail("frame %d: prior row %d began before the fall of aresetn", k, hit.row);
      break;
    }
    cursor = env.stage_tx[ST_DENSE].size();
    const Snapshot other = snapshot(env, 1 - parity, rows);
    env.assert_rst(1, true);
    int col0 = -1;
    if (!env.run_until(
            [&]() {
              if (col0 < 0) {
                col0 = scan(hit.row, [](const Tx& tx) { return tx.col == 0; });
              }
              return col0 >= 0 && env.cycle >= fall + 8;
            },
            8ull * cfg.period, "column 0 of the prior row")) {
      break;
    }
    env.run(2);
    const uint64_t rise = env.cycle;
    env.assert_rst(1, false);
    const uint64_t first_beat = env.stage_tx[ST_DENSE][col0].cycle;
    if (first_beat < fall + 3 || first_beat >= rise + 6) {
      env.fail("frame %d: column 0 of prior row %d in cycle %llu, outside the quiesce %llu to %llu",
               k, hit.row, static_cast<unsigned long long>(first_beat),
               static_cast<unsigned long long>(fall + 3), static_cast<unsigned long long>(rise + 5));
    }

    // Memory, at the next start of frame
    if (!wait_sof(env, k + 1)) {
      break;
    }
    int after = 0;
    int bad_rows = 0, bad_cut = 0, bad_other = 0, checked = 0;
    for (int row = 0; row < rows; ++row) {
      int bad = 0;
      for (const Tx& tx : rtl_stage(env, k, ST_DENSE)) {
        if (tx.row != row) {
          continue;
        }
        if (row == hit.row && tx.cycle >= rise + 6) {
          ++after;
        }
        const uint64_t addr = row_addr(env, parity, row) + 2 * tx.col;
        const int want_lr = row == hit.row ? kFill : tx.val[1] ? std::min<int>(tx.val[2], 254) : 255;
        const int want_rl = row == hit.row ? kFill : tx.val[3] ? std::min<int>(tx.val[4], 254) : 255;
        const int got_lr = env.dram.peek(addr);
        const int got_rl = env.dram.peek(addr + 1);
        ++checked;
        if (got_lr != want_lr || got_rl != want_rl) {
          if (bad < 2) {
            std::printf("  frame %d prior row %d col %d: expected %d/%d in DRAM, seen %d/%d\n", k, row,
                        tx.col, want_lr, want_rl, got_lr, got_rl);
          }
          ++bad;
        }
      }
      if (bad) {
        row == hit.row ? ++bad_cut : ++bad_rows;
      }
    }
    for (const auto& [addr, old] : other) {
      const auto it = env.dram.mem.find(addr);
      const std::vector<uint8_t> now = it == env.dram.mem.end() ? std::vector<uint8_t>() : it->second;
      if (now != old) {
        if (bad_other < 2) {
          int buffer = -1;
          const int row = env.dram.prior_row(addr, &buffer);
          std::printf("  prior buffer %d row %d written at byte %llu while frame %d wrote buffer %d\n",
                      buffer, row, static_cast<unsigned long long>(addr & (kPriorStride - 1)), k, parity);
        }
        ++bad_other;
      }
    }
    std::printf("frame %d: aresetn low in cycles %llu to %llu, column 0 of prior row %d in cycle %llu, "
                "%d of its beats after the AXI side left reset; %d samples checked, rows other than "
                "%d differing %d, row %d written %s, other buffer words changed %d\n",
                k, static_cast<unsigned long long>(fall), static_cast<unsigned long long>(rise - 1),
                hit.row, static_cast<unsigned long long>(first_beat), after, checked, hit.row, bad_rows,
                hit.row, bad_cut ? "(wrong)" : "nowhere", bad_other);
    if (after == 0) {
      env.fail("frame %d: no beat of prior row %d came after the AXI side left reset", k, hit.row);
    }
    if (bad_rows) {
      env.fail("frame %d: %d prior rows other than the cut row %d differ from csd_dense's in DRAM", k,
               bad_rows, hit.row);
    }
    if (bad_cut) {
      env.fail("frame %d: prior row %d, cut by aresetn at column 0, was written in part", k, hit.row);
    }
    if (bad_other) {
      env.fail("frame %d: %d words of the other prior buffer changed while its prior was written", k,
               bad_other);
    }
  }

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  env.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  env.check_prior_memory();
  for (const Hit& hit : hits) {
    check_tells_prior(env, hit.frame + 1);
  }
  return env.finish("rst_axi_prior_row");
}

// A prior read issued before rst_n and answered after it. Frame 2 reads row 1
// of buffer 1, the slave holds that answer, and rst_n cuts the frame. The
// slave, which aresetn alone resets, answers the held read just before the
// first read of the new pipeline, so that an answer taken for a row of the
// new pipeline would take the place of that row or shift every later row by
// one. The held row is overwritten with "no sample" bytes first. Frame 4, the
// second after rst_n, must use the prior of frame 3 whole.
int test_rst_pipe_late_read(Env& env) {
  constexpr int kRow = 1;
  std::map<int, FramePlan> special;
  FramePlan cut;
  cut.compare = false;
  cut.expect_lines = 0;
  special[2] = cut;
  Setup setup;
  if (!start(env, setup, 6, special)) {
    return env.finish("rst_pipe_late_read");
  }
  const TestCfg& cfg = setup.cfg;

  if (!run_to_cycle(env, env.plans[2].start - 16)) {
    return env.finish("rst_pipe_late_read");
  }
  env.dram.late_rows = {kRow};
  env.dram.late_delay = 1 << 30;
  env.dram.late_active = true;
  const uint64_t stale_addr = row_addr(env, 1, kRow);
  if (!env.run_until(
          [&]() { return env.dram.last_ar_cycle >= env.plans[2].start && env.dram.last_ar_addr == stale_addr; },
          4ull * cfg.period, "the read of prior row 1 in frame 2")) {
    return env.finish("rst_pipe_late_read");
  }
  env.dram.late_active = false;
  const uint64_t stale_cycle = env.dram.last_ar_cycle;
  if (!run_to_cycle(env, env.plans[2].start + 2ull * cfg.period + 30)) {
    return env.finish("rst_pipe_late_read");
  }
  env.assert_rst(0, true);
  env.run(kResetCycles);
  env.assert_rst(0, false);
  const uint64_t release = env.cycle;

  if (!env.run_until([&]() { return env.dram.last_ar_cycle >= release; },
                     env.plans[5].start - env.cycle, "the first prior read after rst_n")) {
    return env.finish("rst_pipe_late_read");
  }
  const uint64_t new_addr = env.dram.last_ar_addr;
  const uint64_t new_cycle = env.dram.last_ar_cycle;
  int new_buffer = -1;
  const int new_row = env.dram.prior_row(new_addr, &new_buffer);
  const uint64_t beats_before = env.dram.read_beats;
  for (int byte = 0; byte < kPriorStride; byte += 16) {
    env.dram.mem[stale_addr + byte].assign(16, 0xFF);
  }
  env.dram.answer_reads_by(env.cycle + 1);
  std::printf("read of buffer 1 row %d in cycle %llu, rst_n low in cycles %llu to %llu, first read "
              "after it of buffer %d row %d in cycle %llu (frames 3 and 4 start in cycles %llu and "
              "%llu), every held read answered from cycle %llu\n",
              kRow, static_cast<unsigned long long>(stale_cycle),
              static_cast<unsigned long long>(release - kResetCycles),
              static_cast<unsigned long long>(release - 1), new_buffer, new_row,
              static_cast<unsigned long long>(new_cycle),
              static_cast<unsigned long long>(env.plans[3].start),
              static_cast<unsigned long long>(env.plans[4].start),
              static_cast<unsigned long long>(env.cycle + 1));

  env.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);
  std::printf("%llu read beats after the held answer was let go\n",
              static_cast<unsigned long long>(env.dram.read_beats - beats_before));
  env.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  env.check_prior_memory();
  if (env.frames.size() > 4) {
    int diff = 0;
    for (int row : {0, kRow}) {
      const csd::FrameResult other = model_variant(env, 4, [&](size_t f, csd::FrameCtl& ctl) {
        if (f == 4) {
          ctl.late_prior_rows = {row};
        }
      });
      const int d = model_diff(env.expected[4], other);
      std::printf("frame 4: %d stage beats differ with prior row %d missing\n", d, row);
      diff += d;
    }
    if (diff == 0) {
      env.fail("frame 4 comes out the same with or without prior rows 0 and %d", kRow);
    }
  } else {
    env.fail("frame 4 never started");
  }
  const uint32_t late = env.apb_read(REG_CNT_LATE_PRIOR);
  std::printf("CNT_LATE_PRIOR %u\n", late);
  return env.finish("rst_pipe_late_read");
}

const TestRegistrar sweep_entry(
    "rst_axi_prior_sweep", test_rst_axi_prior_sweep,
    "aresetn from 2 cycles before to 4 cycles after the answer to a frame's last prior row");
const TestRegistrar sof_entry("rst_axi_prior_sof", test_rst_axi_prior_sof,
                              "a start of frame inside aresetn, and one just after it");
const TestRegistrar row_entry("rst_axi_prior_row", test_rst_axi_prior_row,
                              "aresetn over column 0 of prior rows 0 and 5");
const TestRegistrar late_read_entry("rst_pipe_late_read", test_rst_pipe_late_read,
                                    "a prior read issued before rst_n and answered after it");

}  // namespace

#endif

}  // namespace tb
