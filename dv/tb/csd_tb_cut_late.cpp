// Eye line 0 after a frame cut in mid-line, around late window checks in runs
// of one-line frames and soon after the cut line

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

namespace tb {

// The cases are sized for the test build
#if !defined(CSD_TB_DEPTH) && !defined(CSD_TB_FULL) && !defined(CSD_TB_LAYOUT)

namespace {

constexpr int kResetCycles = 16;
constexpr int kLead = kBuildD / 2 + 160;
constexpr int kHeight = 32;
constexpr int kGapLines = 47 + 4;
constexpr int kShown = 4;

// The design registers its window decision, so a check whose deciding beat
// lies this close to it is taken either way and printed as open
constexpr int64_t kOpenSlack = 2;

// One case: a frame cut by a tuser[0] after pixels beats of its line
// cut_line, one-line frames each cut after run[k] pixels, then a whole
// frame whose line 0 is a short line of first_pixels when that is above 0.
// The held eye's sink goes low at the release time of hold_line of the cut
// frame and high again offset cycles after the check of the line 0 that
// follows the cut frame. held -1 keeps both sinks ready.
struct LateCase {
  int width = 64;
  int period = 206;
  int cut_line = 18;
  int pixels = 58;
  std::vector<int> run;
  int first_pixels = 0;
  int held = 0;
  int hold_line = 14;
  int offset = 0;
  int eye_x = 0;

  // Filled while planning and running
  std::vector<int> plans;
  bool skipped = false;
  std::string why_skipped;
  int64_t hold_at = 0;
  int64_t release_at = 0;
  int64_t check = 0;
  int64_t check_late = 0;  // cycles after the W + 64 rule
  int64_t entry_after = 0;  // from the cut line's timestamp to the next line 0's
  std::string deadlines;  // line 0 checks that come after the next line 0's deadline
};

// One line in input order with its window check. A line is due until the
// later of its release time plus W - 1 and W after the line before is due,
// and the check comes W + 64 before the deadline (early) or when the last
// line that must be finished is no longer due, whichever is later.
struct Entry {
  int frame = 0;
  int line = 0;
  int width = 0;
  int64_t release = 0;
  int64_t deadline = 0;
  int64_t due = 0;
  int must = -1;
  int64_t early = -1;
  int64_t check = -1;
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

struct FrameLines {
  int index = 0;
  int width = 0;
  int out_delay = 0;
  std::vector<uint64_t> ts;
};

std::vector<Entry> entries_of(const std::vector<FrameLines>& frames) {
  std::vector<Entry> out;
  for (size_t f = 0; f < frames.size(); ++f) {
    const int prev_lines = f ? static_cast<int>(frames[f - 1].ts.size()) : 0;
    for (size_t y = 0; y < frames[f].ts.size(); ++y) {
      Entry e;
      e.frame = frames[f].index;
      e.line = static_cast<int>(y);
      e.width = frames[f].width;
      e.release = static_cast<int64_t>(frames[f].ts[y]) + frames[f].out_delay;
      e.deadline = e.release - kLead;
      e.due = e.release + e.width - 1;
      if (!out.empty()) {
        e.due = std::max(e.due, out.back().due + e.width);
      }
      const int back = lines_back(e.line, prev_lines);
      if (back > 0 && back <= static_cast<int>(out.size())) {
        e.must = static_cast<int>(out.size()) - back;
        e.early = e.deadline - (e.width + 64);
        e.check = std::max(e.early, out[e.must].due);
      }
      out.push_back(e);
    }
  }
  return out;
}

std::vector<FrameLines> entered_lines(const Env& env) {
  std::vector<FrameLines> frames;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& in = env.frames[f];
    if (in.epoch != env.epoch) {
      continue;
    }
    frames.push_back({static_cast<int>(f), in.regs.width, in.out_delay, in.line_ts});
  }
  return frames;
}

// What one eye did against the window rule
struct Walk {
  std::vector<int> sent;  // record per entry, -1 when not sent
  std::vector<bool> dropped;
  std::vector<int64_t> left;  // check that found the eye outside while it sent the entry
  std::vector<int64_t> dropped_at;
  std::vector<bool> missed;
  std::vector<int> outside;
  std::vector<std::string> reason;
  std::vector<int> close;
  std::vector<std::pair<int, int>> stray;  // record and the dropped entry it was sent for
  // Entry, check and cycle: a line that the eye should have presented before
  // a check and had not, with the line before it finished
  struct Unsent {
    int entry = 0;
    int64_t check = 0;
    int64_t want = 0;
  };
  std::vector<Unsent> unsent;
  size_t extra = 0;
};

// Records go to the lines in order, skipping the dropped ones. At a check
// only records of lines up to the one that must be finished are taken, so a
// record that starts before a late check stays free for its own line when
// that check drops a frame whole. An eye outside its window finishes the
// line it is sending and drops every later line up to the first line 0 after
// the checked line. The line finished after a drop counts as unfinished at
// the check of a line 0 when its last beat came after that line's early
// time, even when the check itself comes later (interface.rst, output
// backpressure).
//
// A record with tuser[0] goes to a line 0 released by its first beat: the
// next line when it starts at its release time or right after the record
// before, else a later kept line 0 (the one released in that cycle, or the
// first), else the latest dropped one, which makes it a stray. A record
// without tuser[0] follows the line of the record before. Checks in flip
// are decided the other way.
//
// A check that finds a line not started although the line before it had
// finished and its release time had passed drops the frame as the eye did,
// so that later records keep their lines, and the line is kept in unsent,
// because the eye should have presented it.
Walk walk(const std::vector<Entry>& entries, const std::vector<EyeLineRec>& recs,
          const std::set<int>& flip) {
  Walk w;
  const size_t n = entries.size();
  w.sent.assign(n, -1);
  w.dropped.assign(n, false);
  w.left.assign(n, -1);
  w.dropped_at.assign(n, -1);
  w.missed.assign(n, false);
  size_t next = 0, taken = 0, last = SIZE_MAX, previous = SIZE_MAX;
  auto take = [&](int64_t until, size_t limit) {
    while (taken < recs.size() && static_cast<int64_t>(recs[taken].present) <= until) {
      while (next < n && w.dropped[next]) {
        ++next;
      }
      const EyeLineRec& rec = recs[taken];
      const int64_t present = static_cast<int64_t>(rec.present);
      const int64_t waited_until = taken ? static_cast<int64_t>(recs[taken - 1].done) + 1 : -1;
      size_t to = next;
      bool stray = false;
      if (rec.sof) {
        const bool fits = next < n && entries[next].line == 0 && entries[next].release <= present &&
                          (present == entries[next].release || present <= waited_until);
        if (!fits) {
          to = SIZE_MAX;
          for (size_t j = next; j < n && entries[j].release <= present; ++j) {
            if (entries[j].line == 0 && !w.dropped[j] &&
                (to == SIZE_MAX || entries[j].release == present)) {
              to = j;
            }
          }
          for (size_t j = std::min(next, n); to == SIZE_MAX && j-- > 0;) {
            if (entries[j].line == 0 && w.dropped[j] && entries[j].release <= present) {
              to = j;
              stray = true;
            }
          }
          if (to == SIZE_MAX) {
            to = next;
          }
          for (size_t j = next; j < to && !stray; ++j) {
            w.missed[j] = !w.dropped[j];
          }
          if (!stray) {
            next = to;
          }
        }
      } else if (previous != SIZE_MAX && previous + 1 < n && w.dropped[previous + 1] &&
                 entries[previous + 1].frame == entries[previous].frame) {
        to = previous + 1;
        stray = true;
      }
      if (stray) {
        w.stray.push_back({static_cast<int>(taken++), static_cast<int>(to)});
        previous = to;
        continue;
      }
      if (to >= n || to > limit) {
        break;
      }
      next = to;
      last = previous = next;
      w.sent[next++] = static_cast<int>(taken++);
    }
  };
  for (size_t i = 0; i < n; ++i) {
    const Entry& e = entries[i];
    if (e.must < 0) {
      continue;
    }
    const size_t must = static_cast<size_t>(e.must);
    take(e.check, must);
    while (next < n && w.dropped[next]) {
      ++next;
    }
    const bool any = last != SIZE_MAX;
    const int64_t last_done = any ? static_cast<int64_t>(recs[w.sent[last]].done) : 0;
    const bool sending = any && last <= must && last_done > e.check;
    const bool behind = next <= must;
    const bool tail_rule = e.line == 0 && any && last <= must && w.left[last] >= 0;
    const bool tail = tail_rule && last_done > e.early;
    bool out = behind || sending || tail;
    const bool close_done = any && last <= must && std::llabs(last_done - e.check) <= kOpenSlack;
    const bool close_start = out && taken < recs.size() &&
                             static_cast<int64_t>(recs[taken].present) - e.check <= kOpenSlack;
    const bool close_tail = tail_rule && std::llabs(last_done - e.early) <= kOpenSlack;
    if (close_done || close_start || close_tail) {
      w.close.push_back(static_cast<int>(i));
    }
    if (flip.count(static_cast<int>(i))) {
      out = !out;
    }
    if (!out) {
      continue;
    }
    w.outside.push_back(static_cast<int>(i));
    if (behind && !sending && next < n) {
      const int64_t want = std::max(entries[next].release, any ? last_done + 1 : INT64_MIN);
      if (want + kOpenSlack < e.check) {
        w.unsent.push_back({static_cast<int>(next), e.check, want});
      }
    }
    const Entry& held = entries[any ? last : 0];
    const std::string sent_line =
        "frame " + std::to_string(held.frame) + " line " + std::to_string(held.line);
    w.reason.push_back(behind    ? "line " + std::to_string(entries[std::min(next, n - 1)].line) +
                                       " of frame " +
                                       std::to_string(entries[std::min(next, n - 1)].frame) +
                                       " not started"
                       : sending ? sent_line + " still being sent"
                       : tail    ? sent_line + ", finished after a drop, ended at " +
                                       std::to_string(last_done) + ", after the early time " +
                                       std::to_string(e.early)
                                 : "decided the other way");
    if (sending && w.left[last] < 0) {
      w.left[last] = e.check;
    }
    size_t end = i + 1;
    while (end < n && entries[end].line != 0) {
      ++end;
    }
    for (size_t j = next; j < end; ++j) {
      w.dropped[j] = true;
      w.dropped_at[j] = e.check;
    }
    next = std::max(next, end);
  }
  take(INT64_MAX, SIZE_MAX);
  w.extra = recs.size() - taken;
  return w;
}

std::string entry_name(int eye, const Entry& e) {
  return "eye" + std::to_string(eye) + " frame " + std::to_string(e.frame) + " line " +
         std::to_string(e.line);
}

// Result of one eye against one walk
struct EyeResult {
  Walk w;
  std::vector<std::pair<int, std::string>> failures;  // frame and text
  std::vector<std::pair<int, std::string>> notes;
  std::map<int, int> dropped;  // per frame
  int lost_sure = 0, lost_maybe = 0;
  std::set<int> late_sent;  // entries sent as late lines
  std::vector<int> flipped;
};

// Model beats of a line: a frame of fewer than 16 lines has no path, so its
// lines leave black with tuser[1] as late lines
bool model_line(const Env& env, int eye, const Entry& e, std::vector<uint32_t>* beats, bool* err) {
  const InFrame& in = env.frames[e.frame];
  if (in.line_ts.size() < 16) {
    beats->assign(static_cast<size_t>(e.width), kBlack);
    *err = true;
    return true;
  }
  if (e.frame >= static_cast<int>(env.expected.size()) ||
      e.line >= static_cast<int>(env.expected[e.frame].eye[eye].size())) {
    return false;
  }
  const auto& want = env.expected[e.frame].eye[eye][e.line];
  *beats = want.pix;
  *err = want.err;
  return true;
}

// Checks every line the walk gives the eye: presented at its release time or
// in the cycle after the line before it has left, tuser[0] on line 0 only,
// and the model's beats and tuser[1]. A line the eye was sending when it left
// its window may end in black beats.
EyeResult judge_walk(const Env& env, int eye, const std::vector<Entry>& entries,
                     const std::set<int>& flip) {
  const std::vector<EyeLineRec>& recs = env.sinks[eye].lines;
  EyeResult r;
  r.w = walk(entries, recs, flip);
  const Walk& w = r.w;
  auto fail = [&](int frame, const std::string& text) { r.failures.push_back({frame, text}); };
  if (w.extra) {
    fail(-1, "eye" + std::to_string(eye) + " sent " + std::to_string(w.extra) +
                 " lines more than the window rule gives");
  }
  for (const auto& [record, entry] : w.stray) {
    fail(entries[entry].frame, entry_name(eye, entries[entry]) + " sent at cycle " +
                                   std::to_string(recs[record].present) +
                                   ", although the check at " +
                                   std::to_string(w.dropped_at[entry]) + " drops it");
  }
  for (const Walk::Unsent& u : w.unsent) {
    const Entry& e = entries[u.entry];
    fail(e.frame, entry_name(eye, e) + " was not presented at cycle " + std::to_string(u.want) +
                      ", its release time or right after the line before, and the check at " +
                      std::to_string(u.check) + " then found it not started");
  }
  const EyeLineRec* previous = nullptr;
  for (size_t i = 0; i < entries.size(); ++i) {
    const Entry& e = entries[i];
    if (w.dropped[i]) {
      ++r.dropped[e.frame];
      continue;
    }
    if (w.sent[i] < 0) {
      fail(e.frame, entry_name(eye, e) + " was not sent, although the window rule keeps it" +
                        (w.missed[i] ? " (the eye went on to a later frame)" : ""));
      continue;
    }
    const EyeLineRec& got = recs[w.sent[i]];
    const int64_t present = static_cast<int64_t>(got.present);
    int64_t want_present = e.release;
    if (previous && static_cast<int64_t>(previous->done) + 1 > e.release) {
      want_present = static_cast<int64_t>(previous->done) + 1;
    }
    if (present != want_present) {
      fail(e.frame, entry_name(eye, e) + " presented at cycle " + std::to_string(present) + ", " +
                        std::to_string(present - e.release) +
                        " cycles from its release time, expected " +
                        std::to_string(want_present - e.release));
    }
    previous = &got;
    if (got.sof != (e.line == 0)) {
      fail(e.frame, entry_name(eye, e) + ": tuser[0] " + std::to_string(got.sof ? 1 : 0));
    }
    std::vector<uint32_t> beats;
    bool err = false;
    if (!model_line(env, eye, e, &beats, &err)) {
      fail(e.frame, entry_name(eye, e) + " has no model line");
      continue;
    }
    size_t same = 0;
    while (same < beats.size() && same < got.pix.size() && got.pix[same] == beats[same]) {
      ++same;
    }
    const bool whole = same == beats.size() && got.pix.size() == beats.size();
    const bool black = std::all_of(got.pix.begin(), got.pix.end(),
                                   [](uint32_t beat) { return beat == kBlack; });
    const bool black_tail =
        got.pix.size() == beats.size() &&
        std::all_of(got.pix.begin() + static_cast<std::ptrdiff_t>(same), got.pix.end(),
                    [](uint32_t beat) { return beat == kBlack; });
    if (env.frames[e.frame].line_ts.size() < 16 && whole && got.err) {
      r.late_sent.insert(static_cast<int>(i));
    }
    if (w.left[i] >= 0 && black_tail) {
      size_t own = beats.size();
      while (own > 0 && beats[own - 1] == kBlack) {
        --own;
      }
      if (!whole) {
        ++r.lost_sure;
      } else if (own < beats.size()) {
        ++r.lost_maybe;
      }
      r.notes.push_back({e.frame, entry_name(eye, e) + " finished after leaving the window at " +
                                      std::to_string(w.left[i]) + ", beats 0 to " +
                                      std::to_string(same ? same - 1 : 0) + " as the model"});
    } else if (!whole) {
      const bool late_line = black && got.err && got.pix.size() == beats.size();
      fail(e.frame, entry_name(eye, e) +
                        (late_line ? " left as a late line (black, tuser[1])"
                                   : " differs from the model from beat " + std::to_string(same)) +
                        (w.left[i] >= 0 ? ", not a black tail" : ""));
    }
    if (got.err != err && !(w.left[i] >= 0 && got.err)) {
      fail(e.frame, entry_name(eye, e) + ": tuser[1] " + std::to_string(got.err ? 1 : 0) +
                        ", the model has " + std::to_string(err ? 1 : 0));
    }
  }
  return r;
}

// judge_walk, then each check that lay too close to call decided the other
// way in turn, kept when that leaves fewer failures and reported as open
EyeResult judge_eye(const Env& env, int eye, const std::vector<Entry>& entries) {
  std::set<int> flip;
  EyeResult best = judge_walk(env, eye, entries, flip);
  const std::vector<int> close = best.w.close;
  for (int index : close) {
    std::set<int> trial = flip;
    trial.insert(index);
    EyeResult other = judge_walk(env, eye, entries, trial);
    if (other.failures.size() < best.failures.size()) {
      flip = trial;
      best = std::move(other);
    }
  }
  best.flipped.assign(flip.begin(), flip.end());
  return best;
}

// From the newest frame back, because the runs look for recent plans in
// every cycle
int frame_index_of_plan(const Env& env, int plan) {
  for (size_t f = env.frames.size(); f-- > 0;) {
    if (env.frames[f].plan == plan) {
      return static_cast<int>(f);
    }
  }
  return -1;
}

const InFrame* frame_of_plan(const Env& env, int plan) {
  const int f = frame_index_of_plan(env, plan);
  return f < 0 ? nullptr : &env.frames[f];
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

std::string case_name(const LateCase& c) {
  std::string text = "W " + std::to_string(c.width) + " P " + std::to_string(c.period) +
                     " EYE_X " + std::to_string(c.eye_x) + ", cut in line " +
                     std::to_string(c.cut_line) + " after " + std::to_string(c.pixels) +
                     " pixels, one-line frames after";
  if (c.run.empty()) {
    text += " none";
  }
  for (int g : c.run) {
    text += " " + std::to_string(g);
  }
  if (c.first_pixels > 0) {
    text += ", next line 0 short at " + std::to_string(c.first_pixels) + " pixels";
  }
  if (c.held < 0) {
    text += ", both eyes ready";
  } else {
    text += ", eye" + std::to_string(c.held) + " held from line " + std::to_string(c.hold_line) +
            " to " + (c.offset >= 0 ? "+" : "") + std::to_string(c.offset) +
            " from the check of the next line 0";
  }
  return text;
}

// The frames of a case: the cut frame, its run and the whole frame
void plan_case(Env& env, const csd::Scene& scene, int* image, LateCase* c) {
  auto next_image = [&]() { return &scene.frames[(*image)++ % scene.frames.size()]; };
  FramePlan cut;
  cut.image = next_image();
  cut.lines_sent = c->cut_line + 1;
  cut.faults[c->cut_line] = {Fault::short_line, c->pixels};
  cut.open_lines.insert(c->cut_line);
  cut.restart_after = c->pixels;
  c->plans.push_back(env.plan_frame(cut));
  for (int g : c->run) {
    FramePlan one;
    one.image = next_image();
    one.lines_sent = 1;
    one.faults[0] = {Fault::short_line, g};
    one.open_lines.insert(0);
    one.restart_after = g;
    one.late_lines_ok = true;
    c->plans.push_back(env.plan_frame(one));
  }
  FramePlan whole;
  whole.image = next_image();
  whole.gap_lines = kGapLines;
  if (c->first_pixels > 0) {
    whole.faults[0] = {Fault::short_line, c->first_pixels};
  }
  c->plans.push_back(env.plan_frame(whole));
}

// Writes EYE_X ahead of the case, then holds and releases its eye once the
// line 0 after the cut frame has entered and gives the exact check
void run_case(Env& env, LateCase* c) {
  const int64_t before = static_cast<int64_t>(env.plans[c->plans[0]].start) - 20 * c->period;
  if (!advance(env, std::max<int64_t>(before, static_cast<int64_t>(env.cycle)), "the EYE_X write")) {
    return;
  }
  if (env.shadow.eye_x != c->eye_x) {
    env.apb_write(REG_EYE_X, static_cast<uint32_t>(c->eye_x) & 0xFFFF);
  }
  const int plan_cut = c->plans[0], plan_next = c->plans[1];
  const bool entered = env.run_until(
      [&]() {
        const InFrame* next = frame_of_plan(env, plan_next);
        return next && !next->line_ts.empty();
      },
      std::max<uint64_t>(env.plans[plan_next].start + 4ull * c->period, env.cycle + 1) - env.cycle,
      "line 0 after the cut frame to enter");
  const InFrame* cut = frame_of_plan(env, plan_cut);
  if (!entered || !cut || static_cast<int>(cut->line_ts.size()) != c->cut_line + 1) {
    env.fail("cut frame of plan %d did not enter with %d lines", plan_cut, c->cut_line + 1);
    c->skipped = true;
    c->why_skipped = "the cut frame did not enter as planned";
    return;
  }
  const std::vector<Entry> entries = entries_of(entered_lines(env));
  const int cut_index = frame_index_of_plan(env, plan_cut);
  size_t first = 0;
  while (first < entries.size() && entries[first].frame != cut_index) {
    ++first;
  }
  const Entry& next0 = entries[first + c->cut_line + 1];
  c->check = next0.check;
  c->check_late = next0.check - next0.early;
  c->entry_after = (next0.release - entries[first + c->cut_line].release);
  c->hold_at = entries[first + c->hold_line].release;
  c->release_at = c->check + c->offset;
  if (c->held < 0) {
    return;
  }
  if (c->release_at <= c->hold_at) {
    c->skipped = true;
    c->why_skipped = "the release comes before the hold would start";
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

TestCfg late_cfg(int width, int period) {
  TestCfg cfg;
  cfg.width = width;
  cfg.height = kHeight;
  cfg.period = period;
  cfg.out_delay = 47 * period;
  cfg.gap_lines = kGapLines;
  return cfg;
}

// Programs the size of a group of cases, plans a whole frame ahead of them,
// and runs them until both eyes have sent or dropped everything
bool run_group(Env& env, std::vector<LateCase>* cases, size_t from, size_t to, bool first) {
  const LateCase& head = (*cases)[from];
  TestCfg cfg = late_cfg(head.width, head.period);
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
  std::printf("group of %zu cases: %s at W %d, H %d, P %d, OUT_DELAY %d (47 P), lead %d, prior "
              "off, from cycle %llu\n",
              to - from, scene_name.c_str(), cfg.width, cfg.height, cfg.period, cfg.out_delay,
              kLead, static_cast<unsigned long long>(env.cycle));
  int image = 0;
  FramePlan whole;
  whole.image = &scene->frames[image++ % scene->frames.size()];
  whole.gap_lines = kGapLines;
  env.plan_frame(whole);
  for (size_t k = from; k < to; ++k) {
    plan_case(env, *scene, &image, &(*cases)[k]);
  }
  for (size_t k = from; k < to && !env.stopped; ++k) {
    run_case(env, &(*cases)[k]);
  }
  const uint64_t last_slot = env.next_line_slot > env.cycle ? env.next_line_slot - env.cycle : 0;
  if (!env.run_until([&]() { return env.cams.idle(); }, last_slot + 4ull * cfg.period,
                     "the cameras to send every planned line")) {
    return false;
  }
  env.run(static_cast<uint64_t>(cfg.out_delay) + 6ull * cfg.period);
  return !env.stopped;
}

// Line 0 checks of a case that come after the deadline of the line 0 after
// them, which an eye needs taken before such a check
std::string late_pairs(const Env& env, const std::vector<Entry>& entries,
                       const std::set<int>& frames) {
  std::string text;
  int previous = -1;
  for (size_t i = 0; i < entries.size(); ++i) {
    const Entry& e = entries[i];
    if (e.line != 0 || !frames.count(e.frame)) {
      continue;
    }
    if (previous >= 0 && entries[previous].check >= 0 && e.deadline < entries[previous].check) {
      text += " " + std::to_string(entries[previous].frame) + "->" + std::to_string(e.frame) + " (" +
              std::to_string(e.deadline - entries[previous].check) + ")";
    }
    previous = static_cast<int>(i);
  }
  (void)env;
  return text.empty() ? " none" : text;
}

// Runs the cases in groups of one size each, then judges both eyes line by
// line and reads the counters once at the end.
//
// The sinks number frames by tuser[0], so an eye that drops a frame whole
// numbers every later frame one too low. The walk places every line by the
// window rule instead, the sinks take the width of the group in flight, and
// the watchdog, which goes by those numbers, is pushed out past the end of
// the run.
int run_cases(Env& env, const char* name, std::vector<LateCase> cases) {
  env.per_frame_width = false;
  env.records_in_order = true;
  env.frames_may_end_early = true;
  env.stall_checked[0] = true;
  env.stall_checked[1] = true;
  env.watchdog_extra_periods = 160 * static_cast<int>(cases.size() + 4);
  env.sinks[0].ready_always = false;
  env.sinks[1].ready_always = false;
  env.sinks[0].ready_percent = 100;
  env.sinks[1].ready_percent = 100;

  for (size_t from = 0; from < cases.size() && !env.stopped;) {
    size_t to = from + 1;
    while (to < cases.size() && cases[to].width == cases[from].width &&
           cases[to].period == cases[from].period) {
      ++to;
    }
    if (!run_group(env, &cases, from, to, from == 0)) {
      break;
    }
    from = to;
  }
  env.run(64);
  env.compare_frames();

  const std::vector<Entry> entries = entries_of(entered_lines(env));
  std::map<int, int> case_of_frame;
  for (size_t k = 0; k < cases.size(); ++k) {
    for (int plan : cases[k].plans) {
      const int f = frame_index_of_plan(env, plan);
      if (f >= 0) {
        case_of_frame[f] = static_cast<int>(k);
      }
    }
  }
  auto case_index = [&](int frame) -> int {
    const auto it = case_of_frame.find(frame);
    return it == case_of_frame.end() ? -1 : it->second;
  };

  EyeResult eyes[2] = {judge_eye(env, 0, entries), judge_eye(env, 1, entries)};
  struct Tally {
    int failures[2] = {0, 0};
    int dropped[2] = {0, 0};
    std::string outside[2];
    std::vector<std::string> texts;
  };
  std::vector<Tally> tally(cases.size() + 1);
  auto tally_of = [&](int frame) -> Tally& {
    const int k = case_index(frame);
    return tally[k < 0 ? cases.size() : static_cast<size_t>(k)];
  };
  for (int eye = 0; eye < 2; ++eye) {
    const EyeResult& r = eyes[eye];
    for (const auto& [frame, text] : r.failures) {
      Tally& t = tally_of(frame);
      ++t.failures[eye];
      if (t.texts.size() < kShown) {
        t.texts.push_back(text);
      }
    }
    for (size_t k = 0; k < r.w.outside.size(); ++k) {
      const Entry& e = entries[r.w.outside[k]];
      tally_of(e.frame).outside[eye] += " " + std::to_string(e.frame) + ":" +
                                        std::to_string(e.line) + " (" + r.w.reason[k] + ")";
    }
    for (const auto& [frame, count] : r.dropped) {
      tally_of(frame).dropped[eye] += count;
    }
    for (int index : r.flipped) {
      const Entry& e = entries[index];
      std::printf("open: eye%d check of frame %d line %d at cycle %lld went the other way, within "
                  "%lld cycles of its beat\n",
                  eye, e.frame, e.line, static_cast<long long>(e.check),
                  static_cast<long long>(kOpenSlack));
    }
  }

  int failed = 0, skipped = 0, ready_failed = 0;
  for (size_t k = 0; k <= cases.size(); ++k) {
    const Tally& t = tally[k];
    if (k == cases.size()) {
      if (t.failures[0] || t.failures[1] || !t.outside[0].empty() || !t.outside[1].empty()) {
        std::printf("frames outside every case: %d failures on eye0, %d on eye1, outside at%s%s\n",
                    t.failures[0], t.failures[1], t.outside[0].c_str(), t.outside[1].c_str());
        for (const std::string& text : t.texts) {
          std::printf("    %s\n", text.c_str());
        }
        env.fail("frames outside every case have failures or checks outside the window");
      }
      continue;
    }
    const LateCase& c = cases[k];
    if (c.skipped) {
      ++skipped;
      std::printf("case %zu (%s): not run, %s\n", k, case_name(c).c_str(), c.why_skipped.c_str());
      continue;
    }
    std::set<int> frames;
    for (int plan : c.plans) {
      frames.insert(frame_index_of_plan(env, plan));
    }
    std::printf("case %zu (%s): frames %d to %d, next line 0 released %lld cycles after the cut "
                "line, its check %lld cycles after the W + 64 rule",
                k, case_name(c).c_str(), *frames.begin(), *frames.rbegin(),
                static_cast<long long>(c.entry_after), static_cast<long long>(c.check_late));
    if (c.held >= 0) {
      std::printf(", hold %lld cycles", static_cast<long long>(c.release_at - c.hold_at));
    }
    std::printf("; line 0 deadlines before the check of the line 0 before:%s\n",
                late_pairs(env, entries, frames).c_str());
    bool bad = false;
    for (int eye = 0; eye < 2; ++eye) {
      const bool ready = eye != c.held;
      std::printf("    eye%d (%s): dropped %d lines, outside at%s, %d failures\n", eye,
                  ready ? "ready" : "held", t.dropped[eye],
                  t.outside[eye].empty() ? " none" : t.outside[eye].c_str(), t.failures[eye]);
      if (ready && (!t.outside[eye].empty() || t.dropped[eye])) {
        std::printf("    the ready eye%d was found outside its window\n", eye);
        bad = true;
        ++ready_failed;
      } else if (ready && t.failures[eye]) {
        ++ready_failed;
      }
      bad = bad || t.failures[eye];
    }
    for (const std::string& text : t.texts) {
      std::printf("    %s\n", text.c_str());
    }
    for (int eye = 0; eye < 2; ++eye) {
      for (const auto& [frame, text] : eyes[eye].notes) {
        if (case_index(frame) == static_cast<int>(k)) {
          std::printf("    %s\n", text.c_str());
        }
      }
    }
    failed += bad ? 1 : 0;
  }
  std::printf("%zu cases: %zu run, %d not run, %d failed, %d of them on the ready eye\n",
              cases.size(), cases.size() - skipped, skipped, failed, ready_failed);
  if (failed) {
    env.fail("%d of %zu cases failed, %d of them on the ready eye", failed,
             cases.size() - skipped, ready_failed);
  }
  if (static_cast<size_t>(skipped) == cases.size()) {
    env.fail("no case was run");
  }

  // Counters: the dropped lines and black tails of both eyes as overruns,
  // per cut two line errors and one more for the missing lines, two for a
  // short line 0, and one late line for each line of a one-line frame that
  // an eye sent
  if (env.stopped) {
    env.fail("counters not checked, because the run stopped early");
    return env.finish(name);
  }
  int overrun_low = 0, overrun_high = 0;
  std::set<int> late_any;
  for (const EyeResult& r : eyes) {
    for (const auto& [frame, count] : r.dropped) {
      overrun_low += count;
    }
    overrun_low += r.lost_sure;
    overrun_high += r.lost_maybe;
    late_any.insert(r.late_sent.begin(), r.late_sent.end());
  }
  overrun_high += overrun_low;
  uint32_t line_err_want = 0;
  int late_all = 0;
  for (const LateCase& c : cases) {
    line_err_want += 3 + 3 * static_cast<uint32_t>(c.run.size()) + (c.first_pixels > 0 ? 2 : 0);
    late_all += static_cast<int>(c.run.size());
  }
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  std::printf("counters: CNT_OVERRUN %u (%d to %d), CNT_LINE_ERR %u (%u), CNT_LATE_LINE %u (%zu to "
              "%d), CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u\n",
              overrun, overrun_low, overrun_high, line_err, line_err_want, late, late_any.size(),
              late_all, late_prior, dram_err);
  if (overrun < static_cast<uint32_t>(overrun_low) || overrun > static_cast<uint32_t>(overrun_high)) {
    env.fail("CNT_OVERRUN reads %u, expected %d to %d", overrun, overrun_low, overrun_high);
  }
  if (line_err != line_err_want) {
    env.fail("CNT_LINE_ERR reads %u, expected %u", line_err, line_err_want);
  }
  if (late < late_any.size() || late > static_cast<uint32_t>(late_all)) {
    env.fail("CNT_LATE_LINE reads %u, expected %zu to %d", late, late_any.size(), late_all);
  }
  if (late_prior || dram_err) {
    env.fail("CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u, expected 0", late_prior, dram_err);
  }
  return env.finish(name);
}

// EYE_X 40 with eye 0 held and -40 with eye 1 held, as in the cut_hold tests
int held_eye_x(int held) { return held == 1 ? -40 : 40; }

// The skids keep 65 pixels, and without blanking between the frames the
// black completion of every cut line and the 6-cycle wait of its
// start-of-frame copy stay in them. A run keeps the missing pixels of its
// cuts and these waits within 60 pixels in all.
constexpr int kSkidBudget = 60;
constexpr int kCopyWait = 6;

bool fits_skids(const LateCase& c) {
  int used = c.width - c.pixels + kCopyWait;
  for (int g : c.run) {
    used += c.width - g + kCopyWait;
  }
  return used <= kSkidBudget;
}

// Cases of one size: cuts in lines 17 to 19, runs of one to three one-line
// frames, hold lines and release offsets around the check of the first
// one-line frame's line 0, the held eye alternating. The missing pixels of
// each cut come from missing[], within the skid budget.
std::vector<LateCase> keep_cases(int width, int period, const std::vector<int>& cut_lines,
                                 const std::vector<std::vector<int>>& missing_runs,
                                 const std::vector<int>& hold_lines,
                                 const std::vector<int>& offsets) {
  std::vector<LateCase> cases;
  for (int cut_line : cut_lines) {
    for (const std::vector<int>& missing : missing_runs) {
      for (int hold_line : hold_lines) {
        for (int offset : offsets) {
          LateCase c;
          c.width = width;
          c.period = period;
          c.cut_line = cut_line;
          c.pixels = width - missing[0];
          for (size_t k = 1; k < missing.size(); ++k) {
            c.run.push_back(width - missing[k]);
          }
          c.hold_line = hold_line;
          c.offset = offset;
          c.held = static_cast<int>(cases.size() & 1);
          c.eye_x = held_eye_x(c.held);
          if (fits_skids(c) && hold_line <= cut_line) {
            cases.push_back(c);
          }
        }
      }
    }
  }
  return cases;
}

// The missing pixels of the cut line and of each one-line frame. With the
// skid budget the cuts come late in their lines, so at W 64 the line 0 after
// the first one-line frame is due after the late check of that frame's line
// 0, and the line 0 checks of the later one-line frames come after the
// deadline of the line 0 after them. At W 128 no line 0 is due before the
// check of the line 0 before it.
const std::vector<std::vector<int>>& keep_missing() {
  static const std::vector<std::vector<int>> runs = {
      {6, 6}, {6, 6, 6}, {2, 2, 2, 2}, {6, 20, 4, 1}};
  return runs;
}

// top-cut_line0_keep: at W 64 and P 206, a cut in line 18 with the four runs
// of keep_missing, one eye held from line 13 or 16 and released 80 cycles
// before to 80 cycles after the check of the first one-line frame's line 0
// in steps of 40, and cuts in lines 17 and 19 with two of the runs, released
// 40 cycles either side. At W 128 and P 412, the least line period of the
// test build, cuts in lines 17 to 19 with the same two runs, held from line
// 16 and released at the check.
// +wide=1 runs the wider sweep of make top-cut_line0_keep_wide: hold lines
// 12 to 18 and releases in steps of 10 at W 64, hold lines 13, 16 and 18 and
// releases in steps of 20 at W 128.
int test_cut_line0_keep(Env& env) {
  const bool wide = plusarg(env, "wide", "0") != "0";
  std::vector<int> offsets;
  for (int offset = -80; offset <= 80; offset += wide ? 10 : 40) {
    offsets.push_back(offset);
  }
  const std::vector<int> hold_lines =
      wide ? std::vector<int>{12, 13, 14, 15, 16, 17, 18} : std::vector<int>{13, 16};
  std::vector<LateCase> cases =
      keep_cases(64, 206, {18}, keep_missing(), hold_lines, offsets);
  const std::vector<LateCase> other = keep_cases(
      64, 206, {17, 19}, {keep_missing()[1], keep_missing()[2]}, hold_lines,
      wide ? offsets : std::vector<int>{-40, 40});
  cases.insert(cases.end(), other.begin(), other.end());
  std::vector<int> wider_offsets = {0};
  if (wide) {
    wider_offsets.clear();
    for (int offset = -80; offset <= 80; offset += 20) {
      wider_offsets.push_back(offset);
    }
  }
  const std::vector<LateCase> wider =
      keep_cases(128, 412, {17, 18, 19}, {keep_missing()[1], keep_missing()[2]},
                 wide ? std::vector<int>{13, 16, 18} : std::vector<int>{16}, wider_offsets);
  cases.insert(cases.end(), wider.begin(), wider.end());
  std::printf("%zu cases%s\n", cases.size(), wide ? ", wide sweep" : "");
  return run_cases(env, wide ? "cut_line0_keep_wide" : "cut_line0_keep", cases);
}

// top-cut_w256_line0: W 256 at P 823, the least line period of the test
// build, a frame cut in line 18 and a whole frame whose line 0 enters 10 to
// 60 cycles after the cut line started. A tuser[0] that early leaves more
// than 64 pixels of the cut line missing, which would overflow the skids
// with the new frame's pixels, so that line 0 is a short line of 16 pixels,
// and the skids hold it while the cut line is completed with black. Eye 1 is
// ready in every cycle, and eye 0 is ready or held from line 14 until 40
// cycles after the check of that line 0.
int test_cut_w256_line0(Env& env) {
  std::vector<LateCase> cases;
  for (int entry = 10; entry <= 60; entry += 10) {
    for (int held : {-1, 0}) {
      LateCase c;
      c.width = 256;
      c.period = 823;
      c.cut_line = 18;
      c.pixels = entry;
      c.first_pixels = 16;
      c.held = held;
      c.hold_line = 14;
      c.offset = 40;
      c.eye_x = 40;
      cases.push_back(c);
    }
  }
  return run_cases(env, "cut_w256_line0", cases);
}

const TestRegistrar reg_cut_line0_keep(
    "cut_line0_keep", test_cut_line0_keep,
    "frames cut in lines 17 to 19 followed by runs of one-line frames, one eye held across the "
    "check of the first one-line frame's line 0, at W 64 and 128");
const TestRegistrar reg_cut_w256_line0(
    "cut_w256_line0", test_cut_w256_line0,
    "W 256, a frame cut in line 18 and a whole frame whose short line 0 enters 10 to 60 cycles "
    "after the cut line, eye 1 ready");

}  // namespace

#endif

}  // namespace tb
