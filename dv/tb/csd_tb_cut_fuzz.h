// Random runs of frames closed early with held sinks, shared by both tops
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "csd_tb.h"

namespace tb {
namespace cut_fuzz {

constexpr int kHeight = 32;
constexpr int kResetCycles = 16;

// The design registers its window decision, so a check whose deciding beat
// lies this close to it is printed as open and judged at the cycle
constexpr int64_t kOpenSlack = 8;

// The skids keep 65 pixels, and the black completion of a cut line and the
// wait of its start-of-frame copy stay in them until a line gap drains them,
// so a cut line and the one-line frames right after it miss fewer than 60
// pixels in all
constexpr int kSkidBudget = 60;
constexpr int kCopyWait = 6;
constexpr int kMaxMissing = 24;
constexpr int kMaxOneLineRun = 4;
constexpr int kWaitBound = 896;

// A frame is whole (lines 0) or keeps that many lines, its last one ended by
// the next frame's tuser[0] after that many pixels
struct Shape {
  int lines = 0;
  int pixels = 0;
};

// A sink held low from one cycle to another
struct Hold {
  int stream = 0;
  int frame = 0;
  int line = 0;
  int offset = 0;
  int length = 0;
  uint64_t from = 0;
  uint64_t until = 0;
  int64_t caught_up = -1;  // release time of the first line it sent on time again
};

struct Plan {
  uint64_t seed = 0;
  int width = 64;
  int period = 206;
  int out_delay = 0;
  int gap_lines = 0;
  std::vector<Shape> shapes;
  std::vector<Hold> holds;  // frame, line, offset and length, times filled later
};

inline int least_period(int width) {
  return std::max(width + 64, (90 * width + 7 * kBuildLanes - 1) / (7 * kBuildLanes));
}

// Size, timing and frames of one seed. The first and last frames are whole.
inline Plan make_plan(uint64_t seed) {
  std::mt19937_64 rng(seed * 0x9E3779B97F4A7C15ull + 0x5DEECE66Dull);
  auto pick = [&](int low, int high) {
    return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1));
  };
  Plan plan;
  plan.seed = seed;
  plan.width = pick(0, 1) ? 128 : 64;
  const int least = least_period(plan.width);
  plan.period = pick(least, least * 3 / 2);
  plan.out_delay = pick(46 * plan.period, 49 * plan.period);
  plan.gap_lines = (plan.out_delay + plan.period - 1) / plan.period + 4;

  const int frames = pick(6, 12);
  plan.shapes.push_back(Shape());
  int budget = 0;  // left for one-line frames after the last cut
  int one_line_run = 0;
  for (int f = 1; f + 1 < frames; ++f) {
    const bool after_cut = plan.shapes.back().lines > 0;
    const int kind = pick(0, 9);
    Shape shape;
    if (kind < 3) {
      plan.shapes.push_back(shape);
      one_line_run = 0;
      continue;
    }
    const bool one_line_fits = !after_cut || (budget >= kCopyWait + 1 && one_line_run < kMaxOneLineRun);
    if (kind < 6 && one_line_fits) {
      shape.lines = 1;
    } else {
      shape.lines = pick(2, kHeight - 1);
    }
    int missing = 0;
    if (shape.lines == 1 && after_cut) {
      missing = pick(1, std::min(kMaxMissing, budget - kCopyWait));
      budget -= missing + kCopyWait;
      ++one_line_run;
    } else {
      missing = pick(1, kMaxMissing);
      budget = kSkidBudget - missing - kCopyWait;
      one_line_run = shape.lines == 1 ? 1 : 0;
    }
    shape.pixels = plan.width - missing;
    plan.shapes.push_back(shape);
  }
  plan.shapes.push_back(Shape());

  // Zero to two holds on one stream per frame, of up to four line periods
  for (int f = 0; f < frames; ++f) {
    const int lines = plan.shapes[f].lines ? plan.shapes[f].lines : kHeight;
    const int count = pick(0, 2);
    const int stream = pick(0, 1);
    for (int k = 0; k < count; ++k) {
      Hold hold;
      hold.stream = stream;
      hold.frame = f;
      hold.line = pick(0, lines - 1);
      hold.offset = pick(0, plan.period - 1);
      hold.length = pick(1, 4 * plan.period);
      plan.holds.push_back(hold);
    }
  }
  return plan;
}

// One line of one stream in input order, with its window check
// (interface.rst, Output backpressure)
struct Entry {
  int frame = 0;  // index into env.frames
  int line = 0;
  int width = 0;
  int lines = 0;  // lines of its frame
  int64_t release = 0;
  int64_t deadline = 0;
  int64_t due = 0;
  int must = -1;  // entry that must be finished at this line's check
  int64_t early = -1;
  int64_t check = -1;
};

// Lines back from a checked line to the last one that must be finished.
// Line 0 looks back over the last interval of the frame before, line 2 to
// that frame's last line, and line 4i - 2 to the end of interval i - 2.
inline int lines_back(int y, int prev_lines) {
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

// A line is due until the later of its release time plus W - 1 and the due
// time of the line before plus W. The check comes W + 64 before the deadline
// (early), or when the last line that must be finished is no longer due.
inline std::vector<Entry> entries_of(const Env& env, int lead) {
  std::vector<Entry> out;
  int prev_lines = 0;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& in = env.frames[f];
    if (in.epoch != env.epoch) {
      continue;
    }
    const int lines = static_cast<int>(in.line_ts.size());
    for (int y = 0; y < lines; ++y) {
      Entry e;
      e.frame = static_cast<int>(f);
      e.line = y;
      e.width = in.regs.width;
      e.lines = lines;
      e.release = static_cast<int64_t>(in.line_ts[y]) + in.out_delay;
      e.deadline = e.release - lead;
      e.due = e.release + e.width - 1;
      if (!out.empty()) {
        e.due = std::max(e.due, out.back().due + e.width);
      }
      const int back = lines_back(y, prev_lines);
      if (back > 0 && back <= static_cast<int>(out.size())) {
        e.must = static_cast<int>(out.size()) - back;
        e.early = e.deadline - (e.width + 64);
        e.check = std::max(e.early, out[e.must].due);
      }
      out.push_back(e);
    }
    prev_lines = lines;
  }
  return out;
}

// What one stream did against the window rule
struct Walk {
  std::vector<int> sent;  // record index per entry, -1 when dropped or missing
  std::vector<bool> dropped;
  std::vector<int64_t> left;        // check that found the stream outside while it sent the entry
  std::vector<int64_t> dropped_at;  // check that dropped the entry
  std::vector<bool> missed;         // kept by the walk, but the stream went on to a later frame
  std::vector<int> outside;         // entries whose check found the stream outside
  std::vector<std::string> reason;  // per outside entry
  std::vector<int> close;           // entries whose check lies within kOpenSlack of its beat
  std::vector<std::pair<int, int>> stray;  // record and the dropped entry it was sent for
  size_t extra = 0;                        // records past the prediction
};

// Records go to the lines in order, skipping the dropped ones. At the check
// of a line only the records of lines up to the one that must be finished
// are taken, so that a record which starts before a late check stays free
// for the line it belongs to when that check drops a frame whole. A check
// outside the window lets the stream finish the line it is sending and
// drops every later line up to the first line 0 after the checked line.
// The line finished after a drop (its tail) counts as unfinished at the
// check of a line 0 when its last beat came after that line's early time,
// even if the check itself comes later.
//
// A record with tuser[0] goes to a line 0 released by its first beat: the
// next line when it starts at its release time or right after the record
// before, else a later line 0 that is kept, else the latest dropped one. A
// record without tuser[0] follows the line of the record before, and one
// sent for a dropped line is kept as a stray.
inline Walk walk(const std::vector<Entry>& entries, const std::vector<EyeLineRec>& recs) {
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
      const int64_t waited_until = taken ? static_cast<int64_t>(recs[taken - 1].done) + 2 : -1;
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
    const bool tail =
        e.line == 0 && any && last <= must && w.left[last] >= 0 && last_done > e.early;
    const bool out = behind || sending || tail;
    const bool close_done = any && last <= must && std::llabs(last_done - e.check) <= kOpenSlack;
    const bool close_start = out && taken < recs.size() &&
                             static_cast<int64_t>(recs[taken].present) - e.check <= kOpenSlack;
    if (close_done || close_start) {
      w.close.push_back(static_cast<int>(i));
    }
    if (!out) {
      continue;
    }
    w.outside.push_back(static_cast<int>(i));
    const Entry& held = entries[any ? last : 0];
    const std::string sent_line =
        "frame " + std::to_string(held.frame) + " line " + std::to_string(held.line);
    w.reason.push_back(behind    ? "line " + std::to_string(entries[next].line) + " of frame " +
                                       std::to_string(entries[next].frame) + " not started"
                       : sending ? sent_line + " still being sent"
                                 : sent_line + ", finished after a drop, ended at " +
                                       std::to_string(last_done) + ", after the early time " +
                                       std::to_string(e.early));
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

inline std::string entry_name(const Entry& e) {
  return "frame " + std::to_string(e.frame) + " line " + std::to_string(e.line);
}

// The line a stream should carry, from the model
struct WantLine {
  const std::vector<uint32_t>* beats = nullptr;
  bool err = false;
};

// How one stream is judged
struct StreamRule {
  std::string name;
  int stream = 0;
  uint32_t fill = 0;     // beat of a late line and of a tail after a drop
  int wait_cycles = 1;   // cycles after the line before in which a waiting line may start
  bool ring_loss = false;  // a held eye may lose camera words (interface.rst)
  std::function<WantLine(int frame, int line)> want;
};

struct StreamResult {
  int failures = 0;
  int held_failures = 0;       // failures in lines or checks under a hold of this stream
  int ready_outside = 0;
  int dropped = 0;
  int lost_low = 0, lost_high = 0;  // lines finished with a fill tail
  int ring_lines = 0;               // lines of a held eye with lost camera words
};

// The holds of one stream last from the sink going low until the first line
// released after the sink is ready again that the stream presents at its
// release time
inline void find_catch_up(std::vector<Hold>* holds, int stream, const std::vector<Entry>& entries,
                          const Walk& w, const std::vector<EyeLineRec>& recs) {
  for (Hold& hold : *holds) {
    if (hold.stream != stream) {
      continue;
    }
    hold.caught_up = INT64_MAX;
    for (size_t i = 0; i < entries.size(); ++i) {
      if (entries[i].release >= static_cast<int64_t>(hold.until) && w.sent[i] >= 0 &&
          static_cast<int64_t>(recs[w.sent[i]].present) == entries[i].release) {
        hold.caught_up = entries[i].release;
        break;
      }
    }
  }
}

inline bool under_hold(const std::vector<Hold>& holds, int stream, int64_t when) {
  for (const Hold& hold : holds) {
    if (hold.stream == stream && when >= static_cast<int64_t>(hold.from) &&
        when <= hold.caught_up) {
      return true;
    }
  }
  return false;
}

// A hold whose sink goes low while a line is being sent holds that line off
// too, although the line was presented before it
inline bool hold_starts_in(const std::vector<Hold>& holds, int stream, int64_t first,
                           int64_t last) {
  for (const Hold& hold : holds) {
    if (hold.stream == stream && static_cast<int64_t>(hold.from) >= first &&
        static_cast<int64_t>(hold.from) <= last) {
      return true;
    }
  }
  return false;
}

// Judges every line of one stream: presented at its release time or right
// after the line before, with the model's beats and tuser[1]. A check that
// finds the stream outside its window is allowed only under a hold of this
// stream's own sink, and a line that the stream was sending then may end in
// fill beats.
inline StreamResult judge(Env& env, const StreamRule& rule, const std::vector<Entry>& entries,
                          const Walk& w, const std::vector<EyeLineRec>& recs,
                          const std::vector<Hold>& holds) {
  StreamResult res;
  const char* name = rule.name.c_str();
  int shown = 0;
  auto fail = [&](bool held, const std::string& text) {
    ++res.failures;
    res.held_failures += held ? 1 : 0;
    if (shown++ < 12) {
      env.fail("%s %s%s", name, text.c_str(), held ? " (under a hold of its own sink)" : "");
    }
  };

  for (size_t k = 0; k < w.outside.size(); ++k) {
    const Entry& e = entries[w.outside[k]];
    const bool held = under_hold(holds, rule.stream, e.check);
    std::printf("  %s: outside at the check of %s at %lld: %s%s\n", name, entry_name(e).c_str(),
                static_cast<long long>(e.check), w.reason[k].c_str(),
                held ? "" : ", with its sink ready");
    if (!held) {
      ++res.ready_outside;
      fail(false, "was found outside its window at the check of " + entry_name(e) +
                      " with its sink ready");
    }
  }
  for (int i : w.close) {
    if (!under_hold(holds, rule.stream, entries[i].check)) {
      continue;
    }
    std::printf("  open: %s check of %s at %lld lies within %lld cycles of the beat that decides "
                "it, judged at the cycle\n",
                name, entry_name(entries[i]).c_str(), static_cast<long long>(entries[i].check),
                static_cast<long long>(kOpenSlack));
  }
  if (w.extra) {
    fail(false, "sent " + std::to_string(w.extra) + " lines more than the window rule gives");
  }
  for (const auto& [record, entry] : w.stray) {
    const Entry& e = entries[entry];
    fail(under_hold(holds, rule.stream, static_cast<int64_t>(recs[record].present)),
         "sent " + entry_name(e) + " at cycle " + std::to_string(recs[record].present) +
             ", which the check at " + std::to_string(w.dropped_at[entry]) + " drops");
  }

  const EyeLineRec* previous = nullptr;
  int ring_frame = -1;  // frame in which the eye lost camera words
  for (size_t i = 0; i < entries.size(); ++i) {
    const Entry& e = entries[i];
    if (w.dropped[i]) {
      ++res.dropped;
      continue;
    }
    if (w.sent[i] < 0) {
      fail(under_hold(holds, rule.stream, e.release),
           entry_name(e) + " was not sent, although the window rule keeps it" +
               (w.missed[i] ? " (the stream went on to a later frame)" : ""));
      continue;
    }
    const EyeLineRec& got = recs[w.sent[i]];
    const int64_t present = static_cast<int64_t>(got.present);
    const bool held = under_hold(holds, rule.stream, present) ||
                      hold_starts_in(holds, rule.stream, present,
                                     static_cast<int64_t>(got.done));
    int64_t earliest = e.release, latest = e.release;
    if (previous && static_cast<int64_t>(previous->done) + 1 > e.release) {
      earliest = static_cast<int64_t>(previous->done) + 1;
      latest = earliest + rule.wait_cycles - 1;
    }
    if (present < earliest || present > latest) {
      fail(held, entry_name(e) + " presented at cycle " + std::to_string(present) + ", " +
                     std::to_string(present - e.release) + " from its release time, expected " +
                     std::to_string(earliest - e.release) +
                     (latest > earliest ? " to " + std::to_string(latest - e.release) : ""));
    }
    previous = &got;
    if (got.sof != (e.line == 0)) {
      fail(held, entry_name(e) + ": tuser[0] " + std::to_string(got.sof ? 1 : 0));
    }
    const WantLine want = rule.want(e.frame, e.line);
    if (!want.beats) {
      fail(held, entry_name(e) + " has no model line");
      continue;
    }
    const std::vector<uint32_t>& beats = *want.beats;
    size_t same = 0;
    while (same < beats.size() && same < got.pix.size() && got.pix[same] == beats[same]) {
      ++same;
    }
    const bool equal = same == beats.size() && got.pix.size() == beats.size();
    const bool fill_tail = got.pix.size() == beats.size() &&
                           std::all_of(got.pix.begin() + static_cast<std::ptrdiff_t>(same),
                                       got.pix.end(), [&](uint32_t b) { return b == rule.fill; });
    const bool all_fill = std::all_of(got.pix.begin(), got.pix.end(),
                                      [&](uint32_t b) { return b == rule.fill; });
    const bool err_rose = got.err_rise >= 0;

    // Lost camera words of a held eye: every beat that differs is black, and
    // tuser[1] is set from the first of them to the end of the frame
    bool ring = false;
    if (rule.ring_loss && held && !equal && got.pix.size() == beats.size()) {
      bool only_black = true;
      for (size_t x = 0; x < beats.size(); ++x) {
        only_black = only_black && (got.pix[x] == beats[x] || got.pix[x] == rule.fill);
      }
      ring = only_black && (got.err || err_rose) && w.left[i] < 0;
    }
    if (ring || (rule.ring_loss && ring_frame == e.frame && (got.err || err_rose))) {
      if (ring_frame != e.frame) {
        std::printf("  %s %s: camera words lost under a hold, black from beat %zu, tuser[1] %s\n",
                    name, entry_name(e).c_str(), same,
                    err_rose ? ("rises at beat " + std::to_string(got.err_rise)).c_str() : "set");
      }
      ring_frame = e.frame;
      ++res.ring_lines;
      if (!got.err && !err_rose) {
        fail(held, entry_name(e) + ": tuser[1] clear after lost camera words");
      }
      bool only_black = got.pix.size() == beats.size();
      for (size_t x = 0; only_black && x < beats.size(); ++x) {
        only_black = got.pix[x] == beats[x] || got.pix[x] == rule.fill;
      }
      if (!only_black) {
        fail(held, entry_name(e) + " differs from the model in beats that are not black");
      }
      continue;
    }

    if (w.left[i] >= 0 && fill_tail) {
      res.lost_high += 1;
      res.lost_low += equal ? 0 : 1;
      std::printf("  %s %s: finished after leaving the window at cycle %lld, beats 0-%zu as the "
                  "model%s\n",
                  name, entry_name(e).c_str(), static_cast<long long>(w.left[i]),
                  same ? same - 1 : 0, equal ? ", whole" : ", the rest fill");
      continue;
    }
    if (!equal) {
      const bool late = got.err && all_fill;
      fail(held, entry_name(e) + (late ? " left as a late line (every beat fill, tuser[1] set) in "
                                         "a frame of " + std::to_string(e.lines) + " lines"
                                       : " differs from the model from beat " +
                                             std::to_string(same)));
    }
    if (got.err != want.err || err_rose) {
      fail(held, entry_name(e) + ": tuser[1] " + std::to_string(got.err ? 1 : 0) +
                     (err_rose ? " rising inside the line" : "") + ", the model has " +
                     std::to_string(want.err ? 1 : 0));
    }
  }
  return res;
}

// Per frame of one stream: lines sent and dropped
inline void print_frames(const char* name, const std::vector<Entry>& entries, const Walk& w) {
  for (size_t i = 0; i < entries.size();) {
    const int f = entries[i].frame;
    int sent = 0, dropped = 0, first_drop = -1;
    for (; i < entries.size() && entries[i].frame == f; ++i) {
      if (w.dropped[i]) {
        first_drop = first_drop < 0 ? entries[i].line : first_drop;
        ++dropped;
      } else {
        ++sent;
      }
    }
    if (dropped) {
      std::printf("  %s frame %d: %d lines sent, %d dropped from line %d\n", name, f, sent,
                  dropped, first_drop);
    }
  }
}

// Line starts of every frame of the plan, as the cameras send them
inline std::vector<int64_t> line_starts(const Env& env, int plan) {
  std::vector<int64_t> out;
  const FramePlan& p = env.plans[plan];
  for (int y = 0; y < p.lines_sent; ++y) {
    out.push_back(static_cast<int64_t>(p.start) + static_cast<int64_t>(y) * env.cfg.period);
  }
  return out;
}

// What csd_in decides at the start of one frame
struct InputDecision {
  int64_t wait = 0;       // E - T
  int64_t ring_over = 0;  // cycles past the ring bound, meaningful when P is known
  bool period_known = false;
  bool dropped = false;
};

// The frames that csd_in drops whole (interface.rst, Frames closed early in
// a row), from the line starts of every frame in order. E is the output end
// of the lines sent: each sent line of timestamp t moves it to max(E, t) + W.
// R is the ring bound: each sent line moves it to max(R + P, E), with P the
// spacing of the last two lines of one frame sent, unknown until there are
// two. A frame with line 0 at T is dropped when E - T exceeds 896 cycles
// (wait bound) or, with P known, when R + min(OUT_DELAY, 50 P - W - 64)
// exceeds T + 50 P (ring bound). A dropped frame moves neither. ring_bound
// false leaves the ring bound out, for a run against a csd_in without it.
inline std::vector<InputDecision> input_decisions(const std::vector<std::vector<int64_t>>& frames,
                                                  int64_t width, int64_t out_delay,
                                                  bool ring_bound) {
  std::vector<InputDecision> out;
  int64_t end = 0, ring = 0, period = 0;
  for (const std::vector<int64_t>& starts : frames) {
    InputDecision d;
    const int64_t t0 = starts.front();
    const int64_t delay = std::min<int64_t>(out_delay, 50 * period - width - 64);
    d.wait = end - t0;
    d.ring_over = ring + delay - (t0 + 50 * period);
    d.period_known = period > 0;
    d.dropped = d.wait > kWaitBound || (ring_bound && d.period_known && d.ring_over > 0);
    out.push_back(d);
    if (d.dropped) {
      continue;
    }
    for (size_t y = 0; y < starts.size(); ++y) {
      if (y > 0) {
        period = starts[y] - starts[y - 1];
      }
      end = std::max(end, starts[y]) + width;
      ring = std::max(ring + period, end);
    }
  }
  return out;
}

// Marks the planned frames that csd_in drops and returns how many
inline int mark_input_drops(Env& env, const std::vector<int>& plans, bool ring_bound) {
  std::vector<std::vector<int64_t>> frames;
  for (int plan : plans) {
    frames.push_back(line_starts(env, plan));
  }
  const std::vector<InputDecision> decisions =
      input_decisions(frames, env.cfg.width, env.cfg.out_delay, ring_bound);
  int dropped = 0;
  for (size_t k = 0; k < plans.size(); ++k) {
    const InputDecision& d = decisions[k];
    if (d.period_known) {
      std::printf("plan %d: line 0 waits %lld cycles, ring bound %+lld cycles from dropping it%s\n",
                  plans[k], static_cast<long long>(d.wait), static_cast<long long>(d.ring_over),
                  ring_bound ? "" : " (left out)");
    }
    if (d.dropped) {
      env.plans[plans[k]].dropped = true;
      ++dropped;
      std::printf("plan %d: dropped by the %s bound\n", plans[k],
                  d.wait > kWaitBound ? "wait" : "ring");
    }
  }
  return dropped;
}

// Seeds of a run: +fuzz_seeds=A,B,... or the given fixed list
inline std::vector<uint64_t> seeds_of(const std::string& text, std::vector<uint64_t> fixed) {
  if (text.empty()) {
    return fixed;
  }
  std::vector<uint64_t> seeds;
  size_t at = 0;
  while (at < text.size()) {
    size_t comma = text.find(',', at);
    if (comma == std::string::npos) {
      comma = text.size();
    }
    seeds.push_back(std::strtoull(text.substr(at, comma - at).c_str(), nullptr, 0));
    at = comma + 1;
  }
  return seeds;
}

inline std::string shape_text(const Plan& plan) {
  std::string text;
  for (const Shape& shape : plan.shapes) {
    text += shape.lines ? " " + std::to_string(shape.lines) + "/" + std::to_string(shape.pixels)
                        : " whole";
  }
  return text;
}

}  // namespace cut_fuzz
}  // namespace tb
