// Map overruns of csd_depth_top: the DRAM holds off its write channels

#include <algorithm>
#include <cstdio>
#include <exception>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vcsd_top.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"

namespace tb {

namespace {

constexpr int kResetCycles = 16;
constexpr uint64_t kMapBase0 = 0x150000000ull;
constexpr uint64_t kMapBase1 = 0x160000000ull;
constexpr uint32_t kIrqError = 1u << 1;
constexpr uint8_t kFill = 0xEE;  // no map byte: the high byte of a pixel is 0 or 1
constexpr int kBurstWords = 16;
constexpr int kBurstBytes = 16 * kBurstWords;
constexpr int kReleaseInto = 24;    // cycles from the first word of the release line
constexpr int kIdleWait = 200;      // cycles to wait for an idle write channel
constexpr int kPollAfter = 2;       // lines watched after the release line
constexpr int kErrorAfter = 8;      // cycles from a count to the IRQ_STATUS read
constexpr int kEventWindow = 10;    // cycles before the read before in which a count may start
constexpr int kQueueBursts = 2;     // bursts of the map queue
constexpr int kAheadBursts = 8;     // bursts W may run ahead of AW

enum class Hold { w, aw, both };

// A change of CNT_OVERRUN between two reads, with IRQ_STATUS and irq read
// kErrorAfter cycles later
struct Step {
  uint64_t before = 0;  // cycle of the read before
  uint64_t seen = 0;
  uint32_t from = 0;
  uint32_t to = 0;
  uint32_t status = 0;
  bool irq = false;
};

const char* hold_name(Hold hold) {
  switch (hold) {
    case Hold::w: return "WREADY";
    case Hold::aw: return "AWREADY";
    default: return "AWREADY and WREADY";
  }
}

struct Phase {
  int plan = 0;
  Hold hold = Hold::w;
  int first = 0;    // the hold starts in this line's second burst
  int release = 0;  // and ends in this line's first burst

  uint64_t hold_at = 0;
  uint64_t release_at = 0;
  uint64_t aw_bursts = 0;  // AW handshakes during the hold
  uint64_t w_beats = 0;    // W handshakes during the hold
  uint64_t w_early = 0;    // of them, beats ahead of their burst's AW
  uint32_t overrun_before = 0;
  std::vector<Step> steps;  // every change of CNT_OVERRUN while watched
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

// Runs until the line has passed the given number of map words, or with a
// negative count its last word
const MapLineRec* run_to_words(Env& env, Depth& depth, int plan, int line, int words) {
  while (!env.stopped) {
    const int frame = frame_of_plan(env, plan);
    const MapLineRec* rec = frame >= 0 ? map_line_of(env, depth, frame, line) : nullptr;
    if (rec && (words < 0 ? rec->last != 0 : rec->words >= words)) {
      return rec;
    }
    depth.take_due();
    env.tick();
  }
  return nullptr;
}

void set_hold(Env& env, Hold hold, bool on) {
  env.dram.hold_w = on && hold != Hold::aw;
  env.dram.hold_aw = on && hold != Hold::w;
}

void fill_buffer(Env& env, uint64_t base, int width, int height) {
  for (int y = 0; y < height; ++y) {
    const uint64_t addr = csd::map_line_addr(base, y, kBuildW);
    for (int i = 0; i < 2 * width; i += 16) {
      env.dram.mem[addr + i].assign(16, kFill);
    }
  }
}

// Reads CNT_OVERRUN back to back until done, noting every change
template <typename Done>
bool watch(Env& env, Depth& depth, Phase& phase, uint32_t* count, uint64_t* last_read, Done done) {
  while (!env.stopped) {
    depth.take_due();
    if (done()) {
      return true;
    }
    const uint32_t value = env.apb_read(REG_CNT_OVERRUN);
    if (value != *count) {
      Step step;
      step.before = *last_read;
      step.seen = env.cycle;
      step.from = *count;
      step.to = value;
      env.run(kErrorAfter);
      step.status = env.apb_read(REG_IRQ_STATUS);
      step.irq = depth.irq;
      phase.steps.push_back(step);
      *count = value;
    }
    *last_read = env.cycle;
  }
  return false;
}

// One hold: from the second burst of line first, once the write channel is
// idle, to 24 cycles into the first burst of line release
bool run_phase(Env& env, Depth& depth, Phase& phase) {
  const int words = env.cfg.width / 8;
  phase.overrun_before = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t status = env.apb_read(REG_IRQ_STATUS);
  if (status & kIrqError) {
    env.fail("IRQ_STATUS.ERROR set before the %s hold at line %d", hold_name(phase.hold),
             phase.first);
  }

  // The second burst has its first words queued and no job yet, and every
  // burst before it has left, so the queue holds the open burst only
  if (!run_to_words(env, depth, phase.plan, phase.first, kBurstWords + 2)) {
    return false;
  }
  int waited = 0;
  while ((env.dut->axi_wvalid || env.dut->axi_awvalid) && waited < kIdleWait && !env.stopped) {
    depth.take_due();
    env.tick();
    ++waited;
  }
  const int frame = frame_of_plan(env, phase.plan);
  const MapLineRec* rec = map_line_of(env, depth, frame, phase.first);
  if (env.dut->axi_wvalid || env.dut->axi_awvalid || !rec || rec->words >= words) {
    env.fail("the write channel is not idle in the second burst of line %d (%d words in, wvalid "
             "%d awvalid %d)",
             phase.first, rec ? rec->words : -1, env.dut->axi_wvalid ? 1 : 0,
             env.dut->axi_awvalid ? 1 : 0);
    return false;
  }
  set_hold(env, phase.hold, true);
  phase.hold_at = env.cycle;
  const uint64_t writes_from = env.dram.writes;
  const uint64_t beats_from = env.dram.write_beats;
  const uint64_t early_from = env.dram.early_beats;
  std::printf("%s held low from cycle %llu, %d words into map line %d of frame %d.%d\n",
              hold_name(phase.hold), static_cast<unsigned long long>(env.cycle), rec->words,
              phase.first, env.frames[frame].epoch, env.frames[frame].ordinal);

  uint32_t count = phase.overrun_before;
  uint64_t last_read = env.cycle;
  auto release_line_in = [&]() { return map_line_of(env, depth, frame, phase.release) != nullptr; };
  if (!watch(env, depth, phase, &count, &last_read, release_line_in)) {
    return false;
  }
  const uint64_t release_first = map_line_of(env, depth, frame, phase.release)->first;
  while (env.cycle < release_first + kReleaseInto && !env.stopped) {
    depth.take_due();
    env.tick();
  }
  if (map_line_of(env, depth, frame, phase.release)->words >= kBurstWords) {
    env.fail("release line %d reached its second burst before the release", phase.release);
  }
  phase.aw_bursts = env.dram.writes - writes_from;
  phase.w_beats = env.dram.write_beats - beats_from;
  phase.w_early = env.dram.early_beats - early_from;
  set_hold(env, phase.hold, false);
  phase.release_at = env.cycle;
  std::printf("%s released at cycle %llu, %d cycles after the first map word of line %d\n",
              hold_name(phase.hold), static_cast<unsigned long long>(env.cycle),
              static_cast<int>(env.cycle - release_first), phase.release);
  auto watched_out = [&]() {
    const MapLineRec* rec = map_line_of(env, depth, frame, phase.release + kPollAfter);
    return rec && rec->last && env.cycle > rec->last + kEventWindow;
  };
  if (!watch(env, depth, phase, &count, &last_read, watched_out)) {
    return false;
  }

  // ERROR cleared for the next hold
  env.apb_write(REG_IRQ_STATUS, kIrqError);
  env.run(4);
  const uint32_t cleared = env.apb_read(REG_IRQ_STATUS);
  if (cleared & kIrqError) {
    env.fail("IRQ_STATUS.ERROR still set after a write of one to it (0x%x)", cleared);
  }
  return true;
}

enum class LineState { written, untouched, cut, partial };

const char* state_name(LineState state) {
  switch (state) {
    case LineState::written: return "written";
    case LineState::untouched: return "untouched";
    case LineState::cut: return "cut";
    default: return "PARTIAL";
  }
}

// Every line of a held frame is in DRAM whole, not at all, or cut after its
// first bursts, and the write addresses match. Returns the lines not written
// whole, each with the number of bursts it has in DRAM (-1 when neither
// untouched nor cut).
std::map<int, int> check_held_map(Env& env, Depth& depth, int plan) {
  std::map<int, int> dropped;
  const int frame = frame_of_plan(env, plan);
  if (frame < 0 || frame >= static_cast<int>(depth.snaps.size()) || !depth.snaps[frame].taken) {
    env.fail("held frame of plan %d has no map snapshot", plan);
    return dropped;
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
    return dropped;
  }

  // Write addresses of the frame's buffer, by line
  const uint64_t stride = csd::map_stride(kBuildW);
  std::map<int, std::vector<std::pair<uint64_t, int>>> aws;  // line -> offset, len
  for (const AwRec& aw : depth.aw_log) {
    if (aw.cycle <= in.sof_cycle || aw.cycle > snap.cycle || aw.addr < snap.base ||
        aw.addr >= snap.base + static_cast<uint64_t>(in.regs.height) * stride) {
      continue;
    }
    aws[static_cast<int>((aw.addr - snap.base) / stride)].push_back({(aw.addr - snap.base) % stride, aw.len});
  }

  const int bursts = 2 * in.regs.width / kBurstBytes;
  int written = 0;
  for (int y = 0; y < static_cast<int>(snap.lines.size()) && y < static_cast<int>(want.lines.size()); ++y) {
    const std::vector<uint8_t> exp = csd::map_line_bytes(want.lines[y]);
    const std::vector<uint8_t>& got = snap.lines[y];
    LineState state = LineState::partial;
    if (got == exp) {
      state = LineState::written;
    } else if (std::all_of(got.begin(), got.end(), [](uint8_t b) { return b == kFill; })) {
      state = LineState::untouched;
    }
    std::string bursts_seen;
    int prefix = 0;
    bool prefix_open = true;
    bool rest_untouched = true;
    for (int b = 0; b < bursts; ++b) {
      const bool same = std::equal(got.begin() + b * kBurstBytes, got.begin() + (b + 1) * kBurstBytes,
                                   exp.begin() + b * kBurstBytes);
      const bool fill = std::all_of(got.begin() + b * kBurstBytes, got.begin() + (b + 1) * kBurstBytes,
                                    [](uint8_t v) { return v == kFill; });
      bursts_seen += same ? " new" : fill ? " untouched" : " other";
      if (prefix_open && same) {
        ++prefix;
      } else {
        prefix_open = false;
        rest_untouched = rest_untouched && fill;
      }
    }

    // A burst without room drops the rest of its line, and the bursts queued
    // before it are still written
    if (state == LineState::partial && prefix > 0 && prefix < bursts && rest_untouched) {
      state = LineState::cut;
    }

    // Every burst of a written line once at its place, none of a dropped line
    std::vector<std::pair<uint64_t, int>> want_aw;
    if (state == LineState::written || state == LineState::cut) {
      for (int b = 0; b < (state == LineState::cut ? prefix : bursts); ++b) {
        want_aw.push_back({static_cast<uint64_t>(b) * kBurstBytes, kBurstWords - 1});
      }
    }
    std::vector<std::pair<uint64_t, int>> seen_aw = aws[y];
    std::sort(seen_aw.begin(), seen_aw.end());
    std::string aw_text;
    for (const auto& aw : seen_aw) {
      aw_text += " +" + std::to_string(aw.first) + "/" + std::to_string(aw.second + 1);
    }
    if (state == LineState::partial) {
      env.fail("frame %d.%d map line %d at 0x%llx is neither whole, untouched nor cut: bursts%s, "
               "writes%s",
               in.epoch, in.ordinal, y,
               static_cast<unsigned long long>(csd::map_line_addr(snap.base, y, kBuildW)),
               bursts_seen.c_str(), aw_text.empty() ? " none" : aw_text.c_str());
      dropped[y] = -1;
    } else if (seen_aw != want_aw) {
      env.fail("frame %d.%d map line %d %s: AXI writes (offset/beats)%s, expected %s", in.epoch,
               in.ordinal, y, state_name(state), aw_text.empty() ? " none" : aw_text.c_str(),
               state == LineState::written ? "one per burst"
               : state == LineState::cut   ? "one per burst before the cut"
                                           : "none");
    }
    if (state == LineState::untouched || state == LineState::cut) {
      dropped[y] = state == LineState::cut ? prefix : 0;
    } else if (state == LineState::written) {
      ++written;
    }
  }
  std::string text;
  for (const auto& line : dropped) {
    text += " " + std::to_string(line.first);
  }
  std::printf("frame %d.%d map buffer %d: %d lines written whole, not written whole:%s\n", in.epoch,
              in.ordinal, in.parity, written, text.empty() ? " none" : text.c_str());
  return dropped;
}

// Dropped lines of one hold against the rule, and each count of CNT_OVERRUN
// against the burst that caused it
void check_phase(Env& env, const Depth& depth, Phase& phase, const std::map<int, int>& dropped,
                 uint32_t* total) {
  const InFrame& in = env.frames[frame_of_plan(env, phase.plan)];
  std::map<int, int> mine;
  for (const auto& line : dropped) {
    if (line.first >= phase.first && line.first <= phase.release + kPollAfter) {
      mine.insert(line);
    }
  }
  std::string text;
  for (const auto& line : mine) {
    text += " " + std::to_string(line.first) + "(" + std::to_string(line.second) + ")";
  }
  std::printf("%s hold from line %d to line %d: dropped lines (bursts in DRAM)%s\n",
              hold_name(phase.hold), phase.first, phase.release, text.empty() ? " none" : text.c_str());

  // Bursts of the hold that find room, counted from the open burst of line
  // first: the queue's two, and with AWREADY alone also the bursts W sends
  // ahead of their addresses. The next one finds none, its line keeps the
  // bursts before it, and every later line until the release is dropped whole.
  const int per_line = in.regs.width * 2 / kBurstBytes;
  const int kept = kQueueBursts + (phase.hold == Hold::aw ? kAheadBursts : 0);
  const int refused = phase.first * per_line + 1 + kept;
  const int cut_line = refused / per_line;
  const int cut_burst = refused % per_line;
  // What the held channel's partner sends during the hold: with WREADY low
  // AW announces the queue's two bursts, with AWREADY low W sends 8 bursts
  // ahead of their addresses, and with both low nothing leaves
  const uint64_t want_aw = phase.hold == Hold::w ? kQueueBursts : 0;
  const uint64_t want_w = phase.hold == Hold::aw ? kAheadBursts * kBurstWords : 0;
  std::printf("%s hold: %llu AW handshakes, %llu W beats, %llu of them ahead of their address\n",
              hold_name(phase.hold), static_cast<unsigned long long>(phase.aw_bursts),
              static_cast<unsigned long long>(phase.w_beats),
              static_cast<unsigned long long>(phase.w_early));
  if (phase.aw_bursts != want_aw || phase.w_beats != want_w || phase.w_early != want_w) {
    env.fail("%s hold: %llu AW handshakes and %llu W beats (%llu ahead of their address), expected "
             "%llu and %llu (all ahead)",
             hold_name(phase.hold), static_cast<unsigned long long>(phase.aw_bursts),
             static_cast<unsigned long long>(phase.w_beats),
             static_cast<unsigned long long>(phase.w_early), static_cast<unsigned long long>(want_aw),
             static_cast<unsigned long long>(want_w));
  }

  std::map<int, int> want;
  std::string want_text;
  for (int y = cut_line; y <= phase.release; ++y) {
    want[y] = y == cut_line ? cut_burst : 0;
    want_text += " " + std::to_string(y) + "(" + std::to_string(want[y]) + ")";
  }
  if (mine != want) {
    env.fail("%s hold: map lines (bursts in DRAM) expected dropped%s, dropped%s", hold_name(phase.hold),
             want_text.c_str(), text.empty() ? " none" : text.c_str());
  }

  // One overrun per dropped line, counted at the first word of the burst
  // that found no room
  std::map<int, int> counted;
  for (const Step& step : phase.steps) {
    std::string bursts;
    int line = -1, burst = -1, candidates = 0;
    for (const MapLineRec& rec : depth.map_lines) {
      if (rec.parity != in.parity || rec.first <= in.sof_cycle) {
        continue;
      }
      for (size_t b = 0; b < rec.bursts.size(); ++b) {
        if (rec.bursts[b] + kEventWindow >= step.before && rec.bursts[b] <= step.seen) {
          line = rec.line;
          burst = static_cast<int>(b);
          ++candidates;
          bursts += " " + std::to_string(rec.line) + "." + std::to_string(b) + " (" +
                    std::to_string(step.seen - rec.bursts[b]) + " cycles before)";
        }
      }
    }
    const bool error = (step.status & kIrqError) != 0;
    std::printf("  CNT_OVERRUN %u -> %u read at cycle %llu, bursts (line.burst) begun since the "
                "read before:%s, IRQ_STATUS 0x%x, irq %d\n",
                step.from, step.to, static_cast<unsigned long long>(step.seen),
                bursts.empty() ? " none" : bursts.c_str(), step.status, step.irq ? 1 : 0);
    if (step.to != step.from + 1) {
      env.fail("CNT_OVERRUN went from %u to %u between two reads %llu cycles apart, expected one "
               "step", step.from, step.to, static_cast<unsigned long long>(step.seen - step.before));
    }
    if (candidates != 1 || !mine.count(line)) {
      env.fail("CNT_OVERRUN %u -> %u at cycle %llu: expected the first word of one burst of a "
               "dropped line just before, found%s", step.from, step.to,
               static_cast<unsigned long long>(step.seen), bursts.empty() ? " none" : bursts.c_str());
    } else {
      counted[line] += 1;
      const int want_burst = line == cut_line ? cut_burst : 0;
      if (burst != want_burst) {
        env.fail("map line %d counted at its burst %d, expected at burst %d", line, burst,
                 want_burst);
      }
    }
    if (!error || !step.irq) {
      env.fail("IRQ_STATUS 0x%x and irq %d %d cycles after CNT_OVERRUN counted, expected ERROR "
               "set and irq high", step.status, step.irq ? 1 : 0, kErrorAfter);
    }
  }
  for (const auto& [y, bursts] : mine) {
    if (counted[y] != 1) {
      env.fail("dropped map line %d counted %d times, expected once", y, counted[y]);
    }
  }
  *total += static_cast<uint32_t>(mine.size());
}

}  // namespace

int test_depth_map_overrun(Env& env, Depth& depth) {
  TestCfg cfg;
  cfg.width = 256;
  cfg.height = 128;
  cfg.period = 832;
  cfg.out_delay = 48 * 832;
  cfg.gap_lines = 56;
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene("slanted_planes", cfg.width, cfg.height);
  if (!scene) {
    env.compare_frames();
    depth.compare();
    return env.finish("depth_map_overrun");
  }
  cfg.regs = scene->regs;
  cfg.prior_en = false;  // the map alone on the write channel
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  depth.write(REG_IRQ_ENABLE, kIrqMapDone | kIrqError);

  auto plan_of = [&](int index) {
    FramePlan plan;
    const size_t n = scene->frames.size();
    plan.image = &scene->frames[index % n];
    plan.truth = index % n < scene->truth.size() ? &scene->truth[index % n] : nullptr;
    plan.gap_lines = cfg.gap_lines;
    return plan;
  };
  env.plan_frame(plan_of(0));
  const int held_a = env.plan_frame(plan_of(1));
  const int held_b = env.plan_frame(plan_of(0));
  env.plan_frame(plan_of(1));
  for (int plan : {held_a, held_b}) {
    depth.map_by_test.insert(plan);
    depth.map_done_want[plan] = false;
  }

  // W alone, AW alone, then both, each from the second burst of a line
  std::vector<Phase> phases(3);
  phases[0].plan = held_a;
  phases[0].hold = Hold::w;
  phases[0].first = 20;
  phases[0].release = 26;
  phases[1].plan = held_a;
  phases[1].hold = Hold::aw;
  phases[1].first = 60;
  phases[1].release = 66;
  phases[2].plan = held_b;
  phases[2].hold = Hold::both;
  phases[2].first = 40;
  phases[2].release = 47;

  std::set<int> filled;
  for (Phase& phase : phases) {
    if (!filled.count(phase.plan)) {
      while (frame_of_plan(env, phase.plan) < 0 && !env.stopped) {
        depth.take_due();
        env.tick();
      }
      if (env.stopped) {
        break;
      }
      const InFrame& in = env.frames[frame_of_plan(env, phase.plan)];
      fill_buffer(env, in.parity ? kMapBase1 : kMapBase0, cfg.width, cfg.height);
      filled.insert(phase.plan);
    }
    if (!run_phase(env, depth, phase)) {
      set_hold(env, phase.hold, false);
      break;
    }
  }

  depth.stream(static_cast<uint64_t>(cfg.out_delay) + 40ull * cfg.period);
  env.run(64);

  // Streams on time and whole
  depth.check_latency(cfg, true);
  env.check_counters(false);
  env.compare_frames();
  depth.compare();

  // Map lines and counts
  uint32_t total = 0;
  std::map<int, std::map<int, int>> dropped;
  for (int plan : {held_a, held_b}) {
    dropped[plan] = check_held_map(env, depth, plan);
  }
  for (Phase& phase : phases) {
    if (phase.release_at) {
      check_phase(env, depth, phase, dropped[phase.plan], &total);
    } else {
      env.fail("the %s hold from line %d did not run to its release", hold_name(phase.hold),
               phase.first);
    }
  }
  size_t all = 0;
  for (const auto& frame : dropped) {
    all += frame.second.size();
  }
  if (all != total) {
    env.fail("%zu map lines dropped in all, %u of them near a hold", all, total);
  }
  struct Counter {
    const char* name;
    uint32_t addr;
    uint32_t want;
  };
  const Counter counters[] = {{"CNT_OVERRUN", REG_CNT_OVERRUN, static_cast<uint32_t>(all)},
                              {"CNT_LINE_ERR", REG_CNT_LINE_ERR, 0},
                              {"CNT_LATE_PRIOR", REG_CNT_LATE_PRIOR, 0},
                              {"CNT_LATE_LINE", REG_CNT_LATE_LINE, 0},
                              {"CNT_DRAM_ERR", REG_CNT_DRAM_ERR, 0}};
  for (const Counter& counter : counters) {
    const uint32_t value = env.apb_read(counter.addr);
    std::printf("%s %u (expected %u)\n", counter.name, value, counter.want);
    if (value != counter.want) {
      env.fail("%s reads %u at the end, expected %u", counter.name, value, counter.want);
    }
  }
  return env.finish("depth_map_overrun");
}

}  // namespace tb
