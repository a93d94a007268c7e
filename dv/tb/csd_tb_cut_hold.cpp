// One eye held across the window check that follows a frame cut in mid-line,
// while the other eye is ready in every cycle

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "csd_tb.h"
#include "csd_tb_extra.h"
#include "csd_tb_stall.h"

namespace tb {

#ifndef CSD_TB_DEPTH

namespace {

constexpr int kResetCycles = 16;
constexpr int kLead = kBuildD / 2 + 160;
constexpr int kHeight = 32;
constexpr int kGapLines = 47 + 4;

// The design registers its window decision, so a check whose deciding beat
// lies this close to it is taken either way and printed as open
constexpr int64_t kOpenSlack = 2;

// One held eye around one cut frame. The cut frame C keeps cut_line + 1
// lines, its last one ended after pixels beats by the tuser[0] of the whole
// frame A. The held eye's sink goes low at the first beat of hold_line and
// high again at release_offset cycles after the release time of
// release_line of C, or after the window check of A's line 0 when
// release_line is -1.
struct HoldCase {
  int width = 64;
  int period = 206;
  int cut_line = 18;
  int pixels = 53;
  int held = 0;
  int hold_line = 14;
  int release_line = 17;
  int release_offset = 70;
  int eye_x = 0;  // EYE_X of the case's two frames

  // Filled while planning and running
  int plan_cut = -1;
  int plan_next = -1;
  bool skipped = false;
  int64_t hold_at = 0;
  int64_t release_at = 0;
  int64_t check = 0;
  int64_t check_late = 0;  // cycles after the W + 64 rule
  int64_t next_after = 0;  // cycles from the cut line's timestamp to the next line 0's
  int64_t deadline_after = 0;  // cycles from the check to the next line 0's deadline
};

// A line of the run on one eye, with the times the window rule gives it
struct Slot {
  int frame = 0;  // index into env.frames
  int line = 0;
  int width = 0;
  int64_t release = 0;
  int64_t deadline = 0;
  int64_t due = 0;
  int64_t check = -1;
  int64_t first_rule = 0;
  int back = 0;
  int sent = -1;
  bool dropped = false;
  int64_t dropped_at = -1;
  int64_t left = -1;
};

// Lines back from a checked line to the last one that must be finished.
// Line 0 looks back over the last interval of the frame before, line 2 to
// that frame's last line, and line 4i - 2 to the end of interval i - 2.
int lines_back(int y, int prev_lines) {
  if (prev_lines <= 0 && y < 4) {
    return 0;
  }
  if (y == 0) {
    return 1 + std::min(prev_lines, ((prev_lines + 1) & 3) + 1);
  }
  if (y == 2) {
    return 3;
  }
  return y % 4 == 2 ? 5 : 0;
}

// Release, deadline, due time and window check of every line in the epoch.
// A line is due at its release time plus W - 1, or W after the line before
// it is due when that is later. A check comes W + 64 before the deadline of
// its line, or when the last line it needs is due if that is later.
std::vector<Slot> plan_slots(const Env& env, int epoch) {
  std::vector<Slot> slots;
  int prev_lines = 0;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& frame = env.frames[f];
    if (frame.epoch != epoch) {
      continue;
    }
    for (int y = 0; y < static_cast<int>(frame.line_ts.size()); ++y) {
      Slot slot;
      slot.frame = static_cast<int>(f);
      slot.line = y;
      slot.width = frame.regs.width;
      slot.release = static_cast<int64_t>(frame.line_ts[y]) + frame.out_delay;
      slot.deadline = slot.release - kLead;
      slot.due = slot.release + slot.width - 1;
      if (!slots.empty()) {
        slot.due = std::max(slot.due, slots.back().due + slot.width);
      }
      slot.back = lines_back(y, prev_lines);
      if (slot.back > static_cast<int>(slots.size())) {
        slot.back = 0;
      }
      if (slot.back > 0) {
        slot.first_rule = slot.deadline - (slot.width + 64);
        slot.check = std::max(slot.first_rule, slots[slots.size() - slot.back].due);
      }
      slots.push_back(slot);
    }
    prev_lines = static_cast<int>(frame.line_ts.size());
  }
  return slots;
}

struct Judged {
  std::vector<std::pair<int, std::string>> failures;  // frame index and text
  std::vector<std::pair<int, std::string>> open;
  std::vector<std::pair<int, std::string>> outside;
  std::vector<size_t> close;  // slots whose check was decided within kOpenSlack
  std::vector<Slot> slots;
  StallLoss loss;
  std::vector<std::pair<int, bool>> lost_frames;  // frame and whether the loss is sure
};

// Predicts from the window rule which lines the eye sends and which it
// drops, taking from the run only the cycles at which the sink took each
// line's last beat, and checks every sent line: presented at its release
// time or in the cycle after the line before it has left, with the model's
// beats and tuser[1]. A line that the eye was sending when it left its
// window may end in black beats. The checks in flip are decided the other
// way.
Judged judge(const Env& env, int eye, const std::set<size_t>& flip) {
  const std::vector<EyeLineRec>& sent = env.sinks[eye].lines;
  Judged out;
  out.slots = plan_slots(env, env.epoch);
  std::vector<Slot>& slots = out.slots;
  auto fail = [&](int frame, const std::string& text) { out.failures.push_back({frame, text}); };
  auto where = [&](const Slot& slot) {
    return "eye" + std::to_string(eye) + " frame " + std::to_string(slot.frame) + " line " +
           std::to_string(slot.line);
  };

  size_t next = 0, taken = 0, last_presented = SIZE_MAX;
  auto take_presented = [&](int64_t until) {
    while (next < slots.size() && taken < sent.size() &&
           static_cast<int64_t>(sent[taken].present) <= until) {
      last_presented = next;
      slots[next++].sent = static_cast<int>(taken++);
    }
  };
  for (size_t i = 0; i < slots.size(); ++i) {
    if (slots[i].back <= 0) {
      continue;
    }
    const int64_t check = slots[i].check;
    take_presented(check);
    const size_t must = i - static_cast<size_t>(slots[i].back);
    const bool sending = taken > 0 && static_cast<int64_t>(sent[taken - 1].done) > check;
    const bool behind = next <= must;
    bool outside = behind || (sending && last_presented <= must);
    const bool close_done =
        taken > 0 && last_presented <= must &&
        std::llabs(static_cast<int64_t>(sent[taken - 1].done) - check) <= kOpenSlack;
    const bool close_start = outside && taken < sent.size() &&
                             static_cast<int64_t>(sent[taken].present) - check <= kOpenSlack;
    if (close_done || close_start) {
      out.close.push_back(i);
    }
    if (flip.count(i)) {
      outside = !outside;
    }
    if (!outside) {
      continue;
    }
    out.outside.push_back({slots[i].frame, "frame " + std::to_string(slots[i].frame) + " line " +
                                               std::to_string(slots[i].line)});
    if (sending && last_presented < slots.size() && slots[last_presented].left < 0) {
      slots[last_presented].left = check;
    }
    size_t end = i + 1;
    while (end < slots.size() && slots[end].line != 0) {
      ++end;
    }
    for (size_t j = next; j < end; ++j) {
      slots[j].dropped = true;
      slots[j].dropped_at = check;
    }
    next = std::max(next, end);
  }
  take_presented(INT64_MAX);
  if (taken < sent.size()) {
    fail(-1, "eye" + std::to_string(eye) + " sent " + std::to_string(sent.size() - taken) +
                 " lines more than the window rule gives, the first presented at cycle " +
                 std::to_string(sent[taken].present));
  }

  const EyeLineRec* previous = nullptr;
  const Slot* previous_slot = nullptr;
  for (const Slot& slot : slots) {
    if (slot.dropped) {
      out.loss.dropped.push_back(
          {env.frames[slot.frame].line_ts[slot.line], std::max(slot.deadline, slot.dropped_at)});
      continue;
    }
    if (slot.sent < 0) {
      fail(slot.frame, where(slot) + " was neither sent nor dropped");
      continue;
    }
    const EyeLineRec& got = sent[slot.sent];
    out.loss.sent.push_back({slot.frame, slot.line});
    const int64_t present = static_cast<int64_t>(got.present);
    int64_t want_present = slot.release;
    if (previous && static_cast<int64_t>(previous->done) + 1 > slot.release) {
      want_present = static_cast<int64_t>(previous->done) + 1;
      if (slot.line == 0 && previous_slot && previous_slot->left >= 0) {
        out.open.push_back({slot.frame, where(slot) + " waited " +
                                            std::to_string(want_present - slot.release) +
                                            " cycles for a line finished after leaving the window"});
      }
    }
    if (present != want_present) {
      fail(slot.frame, where(slot) + " presented at cycle " + std::to_string(present) + ", " +
                           std::to_string(present - slot.release) +
                           " cycles from its release time, expected " +
                           std::to_string(want_present - slot.release));
    }
    previous = &got;
    previous_slot = &slot;
    if (got.sof != (slot.line == 0)) {
      fail(slot.frame, where(slot) + ": tuser[0] " + std::to_string(got.sof ? 1 : 0));
    }
    if (slot.frame >= static_cast<int>(env.expected.size()) ||
        slot.line >= static_cast<int>(env.expected[slot.frame].eye[eye].size())) {
      fail(slot.frame, where(slot) + " has no model line");
      continue;
    }
    const auto& want = env.expected[slot.frame].eye[eye][slot.line];
    if (got.err != want.err) {
      fail(slot.frame, where(slot) + ": tuser[1] " + std::to_string(got.err ? 1 : 0) +
                           ", the model has " + std::to_string(want.err ? 1 : 0));
    }
    size_t true_beats = 0;
    while (true_beats < want.pix.size() && true_beats < got.pix.size() &&
           got.pix[true_beats] == want.pix[true_beats]) {
      ++true_beats;
    }
    const bool whole = got.pix.size() == want.pix.size() && true_beats == want.pix.size();
    const bool black_tail =
        got.pix.size() == want.pix.size() &&
        std::all_of(got.pix.begin() + static_cast<std::ptrdiff_t>(true_beats), got.pix.end(),
                    [](uint32_t beat) { return beat == kBlack; });
    if (slot.left >= 0 && black_tail) {
      size_t own = want.pix.size();
      while (own > 0 && want.pix[own - 1] == kBlack) {
        --own;
      }
      if (!whole || own < want.pix.size()) {
        out.loss.lost.push_back({slot.left, got.done, !whole});
        out.lost_frames.push_back({slot.frame, !whole});
      }
    } else if (!whole) {
      const bool black = std::all_of(got.pix.begin(), got.pix.end(),
                                     [](uint32_t beat) { return beat == kBlack; });
      fail(slot.frame, where(slot) + (black ? " is black" : " differs from the model") +
                           " from beat " + std::to_string(true_beats) +
                           (slot.left >= 0 ? " and is not a black tail" : ""));
    }
  }
  return out;
}

// judge, then each check that lay too close to call decided the other way
// in turn, kept when that leaves fewer failures and reported as open
Judged judge_eye(const Env& env, int eye) {
  std::set<size_t> flip;
  Judged best = judge(env, eye, flip);
  const std::vector<size_t> close = best.close;
  for (size_t index : close) {
    std::set<size_t> trial = flip;
    trial.insert(index);
    Judged other = judge(env, eye, trial);
    if (other.failures.size() < best.failures.size()) {
      flip = trial;
      best = std::move(other);
    }
  }
  for (size_t index : flip) {
    const Slot& slot = best.slots[index];
    best.open.push_back({slot.frame, "eye" + std::to_string(eye) + " check of frame " +
                                         std::to_string(slot.frame) + " line " +
                                         std::to_string(slot.line) + " at cycle " +
                                         std::to_string(slot.check) + " went the other way, within " +
                                         std::to_string(kOpenSlack) + " cycles of its beat"});
  }
  return best;
}

// Hold and release times of a case from the timestamps of the cut frame and
// of the next frame's line 0, the same rule as plan_slots
void case_times(HoldCase* c, const std::vector<uint64_t>& cut_ts, uint64_t next_ts, int out_delay) {
  const int width = c->width;
  std::vector<int64_t> release, due;
  for (uint64_t ts : cut_ts) {
    release.push_back(static_cast<int64_t>(ts) + out_delay);
    due.push_back(std::max(release.back() + width - 1, due.empty() ? 0 : due.back() + width));
  }
  const int lines = static_cast<int>(cut_ts.size());
  const int back = lines_back(0, lines);
  const int64_t next_release = static_cast<int64_t>(next_ts) + out_delay;
  const int64_t first_rule = next_release - kLead - (width + 64);
  c->check = std::max(first_rule, due[lines - back]);
  c->check_late = c->check - first_rule;
  c->next_after = static_cast<int64_t>(next_ts) - static_cast<int64_t>(cut_ts.back());
  c->deadline_after = next_release - kLead - c->check;
  c->hold_at = release[c->hold_line];
  c->release_at = c->release_line < 0 ? c->check + c->release_offset
                                      : release[c->release_line] + c->release_offset;
}

// The cut frame and the whole frame after it, at the case's size. The
// estimated times decide whether the hold starts before its release.
void plan_case(Env& env, const csd::Scene& scene, int* image, HoldCase* c) {
  FramePlan cut;
  cut.image = &scene.frames[(*image)++ % scene.frames.size()];
  cut.lines_sent = c->cut_line + 1;
  cut.faults[c->cut_line] = {Fault::short_line, c->pixels};
  cut.open_lines.insert(c->cut_line);
  cut.restart_after = c->pixels;
  c->plan_cut = env.plan_frame(cut);

  FramePlan next;
  next.image = &scene.frames[(*image)++ % scene.frames.size()];
  next.gap_lines = kGapLines;
  c->plan_next = env.plan_frame(next);

  std::vector<uint64_t> ts;
  for (int y = 0; y <= c->cut_line; ++y) {
    ts.push_back(env.plans[c->plan_cut].start + static_cast<uint64_t>(y) * c->period);
  }
  case_times(c, ts, env.plans[c->plan_next].start + 2, env.cfg.out_delay);
  c->skipped = c->hold_line > c->cut_line || c->release_at <= c->hold_at;
}

const InFrame* frame_of_plan(const Env& env, int plan) {
  for (const InFrame& frame : env.frames) {
    if (frame.plan == plan) {
      return &frame;
    }
  }
  return nullptr;
}

bool advance(Env& env, int64_t at, const char* what) {
  if (static_cast<int64_t>(env.cycle) > at) {
    env.fail("%s at cycle %lld comes after the current cycle %llu", what,
             static_cast<long long>(at), static_cast<unsigned long long>(env.cycle));
    return false;
  }
  env.run(static_cast<uint64_t>(at) - env.cycle);
  return !env.stopped;
}

// Holds and releases the eye of one case, once its frames have entered far
// enough to give the exact times
void run_case(Env& env, HoldCase* c, std::vector<OverrunReading>* readings, const char* when) {
  const int plan_cut = c->plan_cut, plan_next = c->plan_next;

  // CNT_OVERRUN, then EYE_X, in the blanking before the cut frame and far
  // from both starts of frame
  if (!advance(env,
               std::max<int64_t>(static_cast<int64_t>(env.plans[plan_cut].start) - 20 * c->period,
                                 static_cast<int64_t>(env.cycle)),
               "the EYE_X write")) {
    return;
  }
  readings->push_back(read_overruns(env, when));
  if (env.shadow.eye_x != c->eye_x) {
    env.apb_write(REG_EYE_X, static_cast<uint32_t>(c->eye_x) & 0xFFFF);
  }

  const bool entered = env.run_until(
      [&]() {
        const InFrame* next = frame_of_plan(env, plan_next);
        return next && !next->line_ts.empty();
      },
      std::max<uint64_t>(env.plans[plan_next].start + 4ull * c->period, env.cycle + 1) - env.cycle,
      "line 0 after the cut frame to enter");
  const InFrame* cut = frame_of_plan(env, plan_cut);
  const InFrame* next = frame_of_plan(env, plan_next);
  if (!entered || !cut || !next ||
      static_cast<int>(cut->line_ts.size()) != c->cut_line + 1) {
    env.fail("cut frame of plan %d did not enter with %d lines", plan_cut, c->cut_line + 1);
    c->skipped = true;
    return;
  }
  case_times(c, cut->line_ts, next->line_ts[0], cut->out_delay);
  if (c->skipped || c->release_at <= c->hold_at) {
    c->skipped = true;
    return;
  }
  EyeSink& sink = env.sinks[c->held];
  if (!advance(env, c->hold_at, "the hold")) {
    return;
  }
  sink.ready_percent = 0;
  if (!advance(env, c->release_at, "the release")) {
    return;
  }
  sink.ready_percent = 100;
}

std::string case_name(const HoldCase& c) {
  char text[200];
  std::snprintf(text, sizeof text, "W %d EYE_X %d cut in line %d after %d pixels, eye%d held "
                "from line %d to %+d cycles from %s", c.width, c.eye_x, c.cut_line, c.pixels,
                c.held, c.hold_line, c.release_offset,
                c.release_line < 0 ? "the check of line 0"
                                   : ("the release time of line " + std::to_string(c.release_line))
                                         .c_str());
  return text;
}

TestCfg hold_cfg(int width, int period) {
  TestCfg cfg;
  cfg.width = width;
  cfg.height = kHeight;
  cfg.period = period;
  cfg.out_delay = 47 * period;
  cfg.gap_lines = kGapLines;
  return cfg;
}

// Programs the size of a group of cases, plans a whole frame ahead of them
// and one after, and runs them. Every group starts once both eyes have sent
// or dropped everything before it.
bool run_group(Env& env, std::vector<HoldCase>* cases, size_t from, size_t to, bool first,
               std::vector<OverrunReading>* readings, const std::vector<std::string>& whens) {
  const HoldCase& head = (*cases)[from];
  TestCfg cfg = hold_cfg(head.width, head.period);
  if (first) {
    env.cfg = cfg;
    env.reset_all(kResetCycles);
  }
  const std::string scene_name = plusarg(env, "scene", "slanted_planes");
  const csd::Scene* scene = env.load_scene(scene_name, cfg.width, cfg.height);
  if (!scene) {
    return false;
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  std::printf("scene %s: OFFSET %d, EYE_X %d, EYE_DIST %d, DMAX %d\n", scene_name.c_str(),
              cfg.regs.offset, cfg.regs.eye_x, cfg.regs.eye_dist, cfg.regs.dmax);
  std::printf("group of %zu cases: W %d, H %d, P %d, OUT_DELAY %d (47 P), lead %d, prior off, "
              "from cycle %llu\n",
              to - from, cfg.width, cfg.height, cfg.period, cfg.out_delay, kLead,
              static_cast<unsigned long long>(env.cycle));
  int image = 0;
  FramePlan whole;
  whole.image = &scene->frames[image++ % scene->frames.size()];
  whole.gap_lines = kGapLines;
  env.plan_frame(whole);
  for (size_t k = from; k < to; ++k) {
    plan_case(env, *scene, &image, &(*cases)[k]);
  }
  whole.image = &scene->frames[image++ % scene->frames.size()];
  env.plan_frame(whole);
  for (size_t k = from; k < to && !env.stopped; ++k) {
    run_case(env, &(*cases)[k], readings, whens[k].c_str());
  }
  const uint64_t last_slot = env.next_line_slot > env.cycle ? env.next_line_slot - env.cycle : 0;
  if (!env.run_until([&]() { return env.cams.idle(); }, last_slot + 4ull * cfg.period,
                     "the cameras to send every planned line")) {
    return false;
  }
  env.run(static_cast<uint64_t>(cfg.out_delay) + 6ull * cfg.period);
  return !env.stopped;
}

// Runs the cases in groups of one size each, then judges both eyes line by
// line and reads the counters once at the end.
//
// The sinks number frames by tuser[0], so an eye that drops a frame whole
// numbers every later frame one too low. judge places every line by the
// window rule instead, the sinks take the width of the group in flight, and
// the harness's watchdog, which goes by those numbers, is pushed out past the
// end of the run. Every run has a fixed length, and a line that never came
// fails in judge as neither sent nor dropped.
int run_cases(Env& env, const char* name, std::vector<HoldCase> cases) {
  env.per_frame_width = false;
  env.frames_may_end_early = true;
  env.stall_checked[0] = true;
  env.stall_checked[1] = true;
  env.watchdog_extra_periods = 128 * static_cast<int>(cases.size() + 4);
  env.sinks[0].ready_always = false;
  env.sinks[1].ready_always = false;
  env.sinks[0].ready_percent = 100;
  env.sinks[1].ready_percent = 100;
  const std::string eye_x = plusarg(env, "eye_x", "");
  for (HoldCase& c : cases) {
    c.eye_x = eye_x.empty() ? c.eye_x : std::atoi(eye_x.c_str());
  }

  std::vector<OverrunReading> readings;
  std::vector<std::string> whens;
  for (size_t k = 0; k < cases.size(); ++k) {
    whens.push_back("before case " + std::to_string(k));
  }
  for (size_t from = 0; from < cases.size() && !env.stopped;) {
    size_t to = from + 1;
    while (to < cases.size() && cases[to].width == cases[from].width &&
           cases[to].period == cases[from].period) {
      ++to;
    }
    if (!run_group(env, &cases, from, to, from == 0, &readings, whens)) {
      break;
    }
    from = to;
  }
  env.run(64);
  env.compare_frames();

  // Frames of each case: its cut frame and the whole frame after it
  std::map<int, size_t> case_of_frame;
  for (size_t k = 0; k < cases.size(); ++k) {
    for (size_t f = 0; f < env.frames.size(); ++f) {
      if (env.frames[f].plan == cases[k].plan_cut || env.frames[f].plan == cases[k].plan_next) {
        case_of_frame[static_cast<int>(f)] = k;
      }
    }
  }
  auto case_index = [&](int frame) -> int {
    const auto it = case_of_frame.find(frame);
    return it == case_of_frame.end() ? -1 : static_cast<int>(it->second);
  };

  Judged judged[2] = {judge_eye(env, 0), judge_eye(env, 1)};
  std::vector<StallLoss> losses = {judged[0].loss, judged[1].loss};
  struct Tally {
    int failures[2] = {0, 0};
    int dropped[2] = {0, 0};
    int lost_sure = 0, lost_maybe = 0;
    std::string outside[2];
    std::vector<std::string> texts;
  };
  std::vector<Tally> tally(cases.size() + 1);  // the last one for frames outside every case
  auto tally_of = [&](int frame) -> Tally& {
    const int k = case_index(frame);
    return tally[k < 0 ? cases.size() : static_cast<size_t>(k)];
  };
  for (int eye = 0; eye < 2; ++eye) {
    for (const auto& [frame, text] : judged[eye].failures) {
      Tally& t = tally_of(frame);
      ++t.failures[eye];
      if (t.texts.size() < 4) {
        t.texts.push_back(text);
      }
    }
    for (const auto& [frame, text] : judged[eye].outside) {
      tally_of(frame).outside[eye] += " " + text;
    }
    for (const Slot& slot : judged[eye].slots) {
      tally_of(slot.frame).dropped[eye] += slot.dropped ? 1 : 0;
    }
    for (const auto& [frame, sure] : judged[eye].lost_frames) {
      ++(sure ? tally_of(frame).lost_sure : tally_of(frame).lost_maybe);
    }
    for (const auto& [frame, text] : judged[eye].open) {
      const int k = case_index(frame);
      std::printf("open (%s): %s\n", k < 0 ? "outside every case" : case_name(cases[k]).c_str(),
                  text.c_str());
    }
  }

  if (!env.stopped) {
    readings.push_back(read_overruns(env, "at the end"));
  }
  int failed_cases = 0, skipped = 0, late_checks = 0, ready_failed = 0, overrun_cases = 0;
  for (size_t k = 0; k <= cases.size(); ++k) {
    const Tally& t = tally[k];
    if (k == cases.size()) {
      if (t.failures[0] || t.failures[1] || !t.outside[0].empty() || !t.outside[1].empty()) {
        std::printf("frames outside every case: %d failures on eye0, %d on eye1, outside at%s%s\n",
                    t.failures[0], t.failures[1], t.outside[0].c_str(), t.outside[1].c_str());
        for (const std::string& text : t.texts) {
          std::printf("    %s\n", text.c_str());
        }
        env.fail("frames outside every case have %d failures or checks outside the window",
                 t.failures[0] + t.failures[1]);
      }
      continue;
    }
    const HoldCase& c = cases[k];
    if (c.skipped) {
      ++skipped;
      std::printf("case %zu (%s): not run, %s\n", k, case_name(c).c_str(),
                  c.hold_line > c.cut_line ? "the cut frame has no such line"
                                           : "the release comes before the hold would start");
      continue;
    }
    const int ready = 1 - c.held;
    late_checks += c.check_late > 0 ? 1 : 0;

    // Overruns counted between the reading before this case and the next
    // one, against the lines the case dropped or sent with a black tail
    // Where the path of the next line 0 was written, as the observation
    // point sees it
    std::string path_text = "not seen";
    const InFrame* next = frame_of_plan(env, c.plan_next);
    for (const Tx& tx : env.stage_tx[ST_PATH]) {
      if (next && tx.row == 0 && tx.parity == next->parity && tx.cycle >= next->sof_cycle) {
        path_text = std::to_string(static_cast<int64_t>(tx.cycle) - c.check) + " cycles from the check";
        break;
      }
    }

    std::string overrun_text = "not read";
    bool overrun_bad = false;
    if (readings.size() == cases.size() + 1) {
      const int counted = static_cast<int>(readings[k + 1].value - readings[k].value);
      const int low = t.dropped[0] + t.dropped[1] + t.lost_sure;
      const int high = low + t.lost_maybe;
      overrun_bad = counted < low || counted > high;
      overrun_text = std::to_string(counted) + " (" + std::to_string(low) +
                     (high > low ? " to " + std::to_string(high) : std::string()) + " expected)";
    }
    std::printf("case %zu (%s): line 0 %lld cycles after the cut line, its check %lld cycles "
                "after the W + 64 rule, its deadline %+lld from the check, its path written %s, hold "
                "%lld cycles, release "
                "%+lld from the check; held eye dropped %d lines, outside at%s; ready eye dropped "
                "%d, outside at%s; CNT_OVERRUN %s; failures %d on the held eye, %d on the ready "
                "eye\n",
                k, case_name(c).c_str(), static_cast<long long>(c.next_after),
                static_cast<long long>(c.check_late), static_cast<long long>(c.deadline_after),
                path_text.c_str(),
                static_cast<long long>(c.release_at - c.hold_at),
                static_cast<long long>(c.release_at - c.check), t.dropped[c.held],
                t.outside[c.held].empty() ? " none" : t.outside[c.held].c_str(), t.dropped[ready],
                t.outside[ready].empty() ? " none" : t.outside[ready].c_str(),
                overrun_text.c_str(), t.failures[c.held], t.failures[ready]);
    for (const std::string& text : t.texts) {
      std::printf("    %s\n", text.c_str());
    }
    if (!t.outside[ready].empty()) {
      std::printf("    the ready eye%d was found outside its window\n", ready);
    }
    if (overrun_bad) {
      std::printf("    CNT_OVERRUN counted %s in this case\n", overrun_text.c_str());
      ++overrun_cases;
    }
    const bool bad = t.failures[0] || t.failures[1] || !t.outside[ready].empty() || overrun_bad;
    failed_cases += bad ? 1 : 0;
    ready_failed += t.failures[ready] || !t.outside[ready].empty() ? 1 : 0;
  }
  std::printf("%zu cases: %zu run, %d not run, %d with a check of line 0 later than the W + 64 "
              "rule, %d failed, %d of them on the ready eye, %d with a wrong overrun count\n",
              cases.size(), cases.size() - skipped, skipped, late_checks, failed_cases,
              ready_failed, overrun_cases);
  if (failed_cases) {
    env.fail("%d of %zu cases failed, %d of them on the ready eye", failed_cases,
             cases.size() - skipped, ready_failed);
  }
  if (static_cast<size_t>(skipped) == cases.size()) {
    env.fail("no case was run");
  }

  // Counters: the dropped lines and lines with black tails of both eyes, no
  // late line, and per cut frame one line error per camera for the cut line
  // and one for the missing lines
  if (env.stopped) {
    env.fail("counters not checked, because the run stopped early");
  } else {
    check_stall_counters(env, losses, static_cast<uint32_t>(3 * cases.size()), 0);
  }
  return env.finish(name);
}

// EYE_X 40 with eye 0 held and -40 with eye 1 held. On the test build's
// slanted_planes at W 64 and P 206, with eye 0 held, the ready eye went late
// at EYE_X 20 and 40 and not at -80, -40, -20, 0 or 80.
int held_eye_x(int held) { return held == 0 ? 40 : -40; }

HoldCase eye_case(int held, int width, int period, int cut_line, int pixels) {
  HoldCase c;
  c.width = width;
  c.period = period;
  c.cut_line = cut_line;
  c.pixels = pixels;
  c.held = held;
  c.hold_line = 14;
  c.release_line = 17;
  c.release_offset = 70;
  c.eye_x = held_eye_x(held);
  return c;
}

#ifndef CSD_TB_FULL

// Frame 1 cut by frame 2's tuser[0] after 53 pixels of its line 18, eye 0
// held from the first beat of line 14 until 70 cycles after the release time
// of line 17, eye 1 ready. The check of frame 2's line 0 needs line 17 and
// comes when that line is due, 123 cycles after the W + 64 rule and 5 cycles
// before the deadline of that line 0. Eye 0 is outside there, finishes line
// 14 and drops lines 15 to 18 and frame 2. Eye 1 must send every line at its
// release time, frame 2's line 0 right after the last beat of line 18, equal
// to the model.
int test_cut_hold_eye0(Env& env) {
  return run_cases(env, "cut_hold_eye0", {eye_case(0, 64, 206, 18, 53)});
}

int test_cut_hold_eye1(Env& env) {
  return run_cases(env, "cut_hold_eye1", {eye_case(1, 64, 206, 18, 53)});
}

// Hold starts at lines 12 to 18 of the cut frame, releases from 100 cycles
// before to 100 cycles after the check of the next frame's line 0, cuts in
// lines 17, 18 and 19, at W 64 (P 206, 53 pixels in the cut line) and W 128
// (P 412, 72 pixels), the held eye alternating from case to case. At W 128
// a cut line of 53 pixels would overflow the skids, and 72 still lets the
// next line 0 enter less than W cycles after it. +release_step=N sets the
// step of the releases (40 unless given), +cases=A-B runs cases A to B of the
// list only.
int test_cut_hold_sweep(Env& env) {
  const int step = std::max(1, std::atoi(plusarg(env, "release_step", "40").c_str()));
  std::vector<HoldCase> cases;
  const int sizes[2][3] = {{64, 206, 53}, {128, 412, 72}};
  for (const auto& size : sizes) {
    for (int cut_line = 17; cut_line <= 19; ++cut_line) {
      for (int hold_line = 12; hold_line <= 18; ++hold_line) {
        for (int offset = -100; offset <= 100; offset += step) {
          HoldCase c;
          c.width = size[0];
          c.period = size[1];
          c.pixels = size[2];
          c.cut_line = cut_line;
          c.hold_line = hold_line;
          c.release_line = -1;
          c.release_offset = offset;
          cases.push_back(c);
        }
      }
    }
  }
  // The held eye alternates over the cases that run
  std::vector<HoldCase> run;
  for (HoldCase c : cases) {
    std::vector<uint64_t> ts;
    for (int y = 0; y <= c.cut_line; ++y) {
      ts.push_back(static_cast<uint64_t>(y) * c.period);
    }
    HoldCase probe = c;
    if (c.hold_line <= c.cut_line) {
      case_times(&probe, ts, static_cast<uint64_t>(c.cut_line) * c.period + c.pixels + 2,
                 47 * c.period);
    }
    if (c.hold_line > c.cut_line || probe.release_at <= probe.hold_at) {
      std::printf("not run: %s, %s\n", case_name(c).c_str(),
                  c.hold_line > c.cut_line ? "the cut frame has no such line"
                                           : "the release comes before the hold would start");
      continue;
    }
    c.held = static_cast<int>(run.size() & 1);
    c.eye_x = held_eye_x(c.held);
    run.push_back(c);
  }
  std::printf("%zu cases of %zu run, release step %d cycles\n", run.size(), cases.size(), step);

  // +cases=A-B keeps cases A to B of that list, for a closer look at a few
  const std::string range = plusarg(env, "cases", "");
  if (!range.empty()) {
    const size_t dash = range.find('-');
    const size_t low = std::strtoul(range.c_str(), nullptr, 10);
    const size_t high =
        dash == std::string::npos ? low : std::strtoul(range.c_str() + dash + 1, nullptr, 10);
    if (low > high || high >= run.size()) {
      env.fail("+cases=%s is outside cases 0 to %zu", range.c_str(), run.size() - 1);
      return env.finish("cut_hold_sweep");
    }
    run = std::vector<HoldCase>(run.begin() + low, run.begin() + high + 1);
    std::printf("cases %zu to %zu only\n", low, high);
  }
  return run_cases(env, "cut_hold_sweep", run);
}

const TestRegistrar reg_cut_hold_eye0(
    "cut_hold_eye0", test_cut_hold_eye0,
    "W 64 at P 206, a frame cut in line 18 after 53 pixels, eye 0 held from line 14 to 70 cycles "
    "after the release time of line 17, eye 1 ready");
const TestRegistrar reg_cut_hold_eye1(
    "cut_hold_eye1", test_cut_hold_eye1,
    "as cut_hold_eye0 with eye 1 held and eye 0 ready");
const TestRegistrar reg_cut_hold_sweep(
    "cut_hold_sweep", test_cut_hold_sweep,
    "holds from lines 12 to 18 of frames cut in lines 17 to 19, released around the check of the "
    "next line 0, at W 64 and 128");

#else

// Full size at W 64 and P 128: a frame cut in line 19 after 53 pixels with
// eye 0 held from line 14 to 70 cycles after the release time of line 17,
// then the same with eye 1 held. The check of the next line 0 needs line 17
// and comes when that line is due, 167 cycles after the W + 64 rule.
int test_full_cut_hold(Env& env) {
  return run_cases(env, "full_cut_hold",
                   {eye_case(0, 64, 128, 19, 53), eye_case(1, 64, 128, 19, 53)});
}

const TestRegistrar reg_full_cut_hold(
    "full_cut_hold", test_full_cut_hold,
    "full size, W 64 at P 128, frames cut in line 19, each eye in turn held across the check of "
    "the next line 0");

#endif

}  // namespace

#endif

}  // namespace tb
