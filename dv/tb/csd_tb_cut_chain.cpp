// Runs of one-line frames cut by tuser[0], then a frame closed early with one
// eye held across the late window check of the next frame's line 0

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <set>
#include <string>
#include <utility>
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
// OUT_DELAY in line periods, 47 unless +delay_lines=N gives 46 to 49, and
// the least frame blanking for it
int delay_lines = 47;
int gap_lines() { return delay_lines + 4; }
constexpr int kWidth = 64;

// The design registers its window decision, so a check whose deciding beat
// lies this close to it is taken either way and reported as open
constexpr int64_t kOpenSlack = 2;

// Skid of csd_in (design.rst, errors and overruns): 65 entries, a line cut by
// tuser[0] completed with black one pair a cycle, then the frame close and
// three cycles of drain before the next frame's first pair. We plan with one
// close cycle more than the text gives and keep 8 entries spare, so that a
// run the planner accepts never overflows the skid.
constexpr int kSkidEntries = 65;
constexpr int kSkidSpare = 8;
constexpr int kCloseCycles = 5;

// Pixels of every line of the closed frame but its last, ended by tlast. Short
// lines keep the skid nearly empty while csd_in is still completing the run,
// so the wait on the output is not cut short by a skid overflow.
constexpr int kShortPixels = 4;
constexpr int kReleaseAfter = 40;  // held sink released this long after the check
constexpr int kMaxIdle = 31;       // one cycle below the pause that ends a line

// One case: a run of one-line frames, the frame C closed early after
// `lines` lines, and the frame A, whole or with its first `next_short` lines
// ended by tlast after kShortPixels. The held eye is held from the first
// beat of line `hold_line` of C until kReleaseAfter cycles after the check
// of A's line 0.
struct ChainCase {
  int runs = 0;
  int lines = 19;
  int next_short = 0;
  int held = 0;
  int eye_x = 0;

  // Chosen by plan_case
  int idle = 0;         // idle cycles after the pixels of every one-line frame
  int last_pixels = 0;  // pixels of C's last line before A's tuser[0]
  int skid_peak = 0;
  int hold_line = 0;
  std::vector<int> run_plans;
  int cut_plan = -1;
  int next_plan = -1;
  bool skipped = false;

  // Register readings before the case: FRAME_COUNT, CNT_LINE_ERR,
  // CNT_LATE_LINE and CNT_OVERRUN
  uint32_t before[4] = {0, 0, 0, 0};

  int input_dropped = 0;  // frames of the case that the wait bound drops at the input
  bool no_hold = false;   // C or A dropped at the input, so the case holds no eye

  // From the run
  int64_t hold_at = 0;
  int64_t release_at = 0;
  int64_t check = 0;
  int64_t check_late = 0;    // cycles after the W + 64 rule
  int64_t wait_checked = 0;  // wait of the last line that the check needs
  int64_t line3_margin = 0;  // cycles from the check to the deadline of A's line 3
};

// Pixels of the one-line frame k of a run, 1 to 3
int run_pixels(int k) { return 1 + k % 3; }

// The last line of C that the check of A's line 0 needs: the line before
// C's last interval, which starts at line 4 floor((L + 1) / 4) - 2
int checked_line(int lines) { return std::max(0, 4 * ((lines + 1) / 4) - 2) - 1; }

// Lines back from a checked line to the last one that must be finished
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

// Skid model

struct CamLine {
  int64_t start = 0;
  int pixels = 0;
  bool sof = false;
  bool open = false;  // no tlast, so the next tuser[0] cuts it
};

// Peak entries of the skid over the lines, both cameras in step
int skid_peak(const std::vector<CamLine>& lines, int width) {
  struct Entry {
    size_t line;
    int x;
  };
  std::deque<Entry> skid;
  size_t next_line = 0;
  int next_x = 0;
  int stall = 0, done = width, peak = 0;
  bool started = false;
  int64_t t = lines.empty() ? 0 : lines.front().start;
  while (next_line < lines.size() || !skid.empty()) {
    if (stall > 0) {
      --stall;
    } else if (!skid.empty()) {
      const Entry head = skid.front();
      const CamLine& line = lines[head.line];
      if (head.x == 0 && started && done < width) {
        // Black pairs up to W - 1, this cycle's included, then the close
        stall = width - done - 1 + (line.sof ? kCloseCycles : 0);
        done = width;
      } else {
        skid.pop_front();
        started = true;
        done = head.x == 0 ? 1 : done + 1;
        if (!line.open && head.x == line.pixels - 1 && done < width) {
          stall = width - done;
          done = width;
        }
      }
    }
    if (next_line < lines.size() && t >= lines[next_line].start + next_x) {
      skid.push_back({next_line, next_x});
      if (++next_x == lines[next_line].pixels) {
        ++next_line;
        next_x = 0;
      }
    }
    peak = std::max(peak, static_cast<int>(skid.size()));
    ++t;
  }
  return peak;
}

// Camera lines of a case from its first one-line frame at cycle 0, with A's
// first four lines
std::vector<CamLine> case_lines(const ChainCase& c, int period, int idle, int last_pixels) {
  std::vector<CamLine> out;
  int64_t t = 0;
  for (int k = 0; k < c.runs; ++k) {
    out.push_back({t, run_pixels(k), true, true});
    t += run_pixels(k) + idle;
  }
  for (int y = 0; y < c.lines; ++y) {
    const bool last = y + 1 == c.lines;
    out.push_back({t + static_cast<int64_t>(y) * period, last ? last_pixels : kShortPixels, y == 0,
                   last});
  }
  t += static_cast<int64_t>(c.lines - 1) * period + last_pixels;
  for (int y = 0; y < 4; ++y) {
    out.push_back({t + static_cast<int64_t>(y) * period, y < c.next_short ? kShortPixels : kWidth,
                   y == 0, false});
  }
  return out;
}

// Window figures of a case from camera line starts (released OUT_DELAY
// later), the first of them after a long blanking
struct Figures {
  int64_t check = 0;
  int64_t check_late = 0;
  int64_t wait_checked = 0;
  int64_t line3_margin = 0;
};

Figures figures_of(const ChainCase& c, const std::vector<CamLine>& lines, int period) {
  Figures f;
  std::vector<int64_t> release, due;
  for (const CamLine& line : lines) {
    release.push_back(line.start + delay_lines * period);
    due.push_back(std::max(release.back() + kWidth - 1, due.empty() ? 0 : due.back() + kWidth));
  }
  const size_t first_c = static_cast<size_t>(c.runs);
  const size_t a0 = first_c + static_cast<size_t>(c.lines);
  const size_t must = first_c + static_cast<size_t>(checked_line(c.lines));
  const int64_t first_rule = release[a0] - kLead - (kWidth + 64);
  f.check = std::max(first_rule, due[must]);
  f.check_late = f.check - first_rule;
  f.wait_checked = due[must] - (release[must] + kWidth - 1);
  f.line3_margin = release[a0 + 3] - kLead - f.check;
  return f;
}

// The idle cycles after each one-line frame and the pixels of C's last line
// that keep the skid within its spare and leave the least margin to A's
// line 3, the fewest idle cycles among equals
bool choose_shape(ChainCase* c, int period) {
  bool found = false;
  int64_t best_margin = 0;
  for (int idle = 0; idle <= kMaxIdle; ++idle) {
    for (int last_pixels : {2, 16, 53}) {
      const std::vector<CamLine> lines = case_lines(*c, period, idle, last_pixels);
      const int peak = skid_peak(lines, kWidth);
      if (peak > kSkidEntries - kSkidSpare) {
        continue;
      }
      const Figures f = figures_of(*c, lines, period);
      if (!found || f.line3_margin < best_margin) {
        found = true;
        best_margin = f.line3_margin;
        c->idle = idle;
        c->last_pixels = last_pixels;
        c->skid_peak = peak;
      }
    }
  }
  return found;
}

// The window model of csd_tb_cut_hold.cpp, with the late lines of frames
// without a block-row, and the record walk of csd_tb_depth_cut_hold.cpp, which
// keeps a frame sent or dropped against the rule from shifting every later
// record onto the wrong line

// One line in input order with its window check. The check comes W + 64
// before the deadline (early), or when the last line that must be finished
// is no longer due. A line is due until the later of its release time plus
// W - 1 and the due time of the line before plus W.
struct Entry {
  int frame = 0;  // index into env.frames
  int line = 0;
  int width = 0;
  bool late = false;  // frame without a complete block-row
  int64_t release = 0;
  int64_t deadline = 0;
  int64_t due = 0;
  int must = -1;  // entry that must be finished at this line's check
  int64_t early = -1;
  int64_t check = -1;
};

std::vector<Entry> plan_entries(const Env& env, int epoch) {
  std::vector<Entry> out;
  int prev_lines = 0;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& frame = env.frames[f];
    if (frame.epoch != epoch) {
      continue;
    }
    const int count = static_cast<int>(frame.line_ts.size());
    for (int y = 0; y < count; ++y) {
      Entry e;
      e.frame = static_cast<int>(f);
      e.line = y;
      e.width = frame.regs.width;
      e.late = count < 16;
      e.release = static_cast<int64_t>(frame.line_ts[y]) + frame.out_delay;
      e.deadline = e.release - kLead;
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
    prev_lines = count;
  }
  return out;
}

// What one eye did against the window rule
struct Walk {
  std::vector<int> sent;  // record index per entry, -1 when dropped
  std::vector<bool> dropped;
  std::vector<int64_t> left;        // check that found the eye outside while it sent the entry
  std::vector<int64_t> dropped_at;  // check that dropped the entry
  std::vector<bool> missed;         // kept by the walk, but the eye went on to a later frame
  std::vector<int> outside;         // entries whose check found the eye outside
  std::vector<std::string> reason;  // per outside entry
  std::vector<int> close;           // entries whose check lies within kOpenSlack of a decision
  std::vector<std::pair<int, int>> stray;  // record and the dropped entry it was sent for
  size_t extra = 0;                        // records past the prediction
};

// Records go to the lines in order, skipping the dropped ones. At the check
// of a line only the records of lines up to the one that must be finished
// are taken. A check outside the window lets the eye finish the line it is
// sending and drops every later line up to the first line 0 after the
// checked line. The line finished after a drop counts as unfinished at the
// check of a line 0 when its last beat came after that line's early time.
// A record with tuser[0] goes to a line 0 released by its first beat: the
// next line when it starts at its release time or right after the record
// before, else a later line 0 that is kept (the one released in that
// cycle, or the first), else the latest dropped one. The kept lines it
// passes count as missed. A record without tuser[0] follows the line of
// the record before, and one sent for a dropped line is kept as a stray.
Walk walk(const std::vector<Entry>& entries, const std::vector<EyeLineRec>& recs) {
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
    const std::string sent_line = "frame " + std::to_string(held.frame) + " line " +
                                  std::to_string(held.line);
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

std::string entry_name(int eye, const Entry& e) {
  return "eye" + std::to_string(eye) + " frame " + std::to_string(e.frame) + " line " +
         std::to_string(e.line);
}

struct Judged {
  std::vector<std::pair<int, std::string>> failures;  // frame index and text
  std::vector<std::pair<int, std::string>> notes;
  std::vector<std::pair<int, std::string>> outside;
  StallLoss loss;
  std::vector<int> late_sent;  // entries sent as late lines
};

// Walks the eye's records, then checks every sent line: presented at its
// release time or in the cycle after the line before it has left, black
// with tuser[1] in a frame without a block-row, else with the model's beats
// and tuser[1]. A line the eye was sending when it left its window may end
// in black beats.
Judged judge(const Env& env, int eye) {
  const std::vector<EyeLineRec>& recs = env.sinks[eye].lines;
  const std::vector<Entry> entries = plan_entries(env, env.epoch);
  const Walk w = walk(entries, recs);
  Judged out;
  auto fail = [&](int frame, const std::string& text) { out.failures.push_back({frame, text}); };
  for (size_t k = 0; k < w.outside.size(); ++k) {
    const Entry& e = entries[w.outside[k]];
    out.outside.push_back({e.frame, "frame " + std::to_string(e.frame) + " line " +
                                        std::to_string(e.line)});
    out.notes.push_back({e.frame, entry_name(eye, e) + ": outside at its check at cycle " +
                                      std::to_string(e.check) + ", " + w.reason[k]});
  }
  for (int i : w.close) {
    out.notes.push_back({entries[i].frame, entry_name(eye, entries[i]) +
                                               ": the check lies within " +
                                               std::to_string(kOpenSlack) +
                                               " cycles of the line end or start deciding it"});
  }
  for (const auto& [record, entry] : w.stray) {
    fail(entries[entry].frame,
         entry_name(eye, entries[entry]) + " sent at cycle " +
             std::to_string(recs[record].present) + ", although the check at " +
             std::to_string(w.dropped_at[entry]) + " drops it");
  }
  if (w.extra) {
    fail(-1, "eye" + std::to_string(eye) + " sent " + std::to_string(w.extra) +
                 " lines more than the window rule gives");
  }

  const EyeLineRec* previous = nullptr;
  for (size_t i = 0; i < entries.size(); ++i) {
    const Entry& e = entries[i];
    if (w.dropped[i]) {
      out.loss.dropped.push_back(
          {env.frames[e.frame].line_ts[e.line], std::max(e.deadline, w.dropped_at[i])});
      continue;
    }
    if (w.sent[i] < 0) {
      fail(e.frame, entry_name(eye, e) + " was not sent, although the window rule keeps it" +
                        (w.missed[i] ? " (the eye went on to a later frame)" : ""));
      continue;
    }
    const EyeLineRec& got = recs[w.sent[i]];
    out.loss.sent.push_back({e.frame, e.line});
    const int64_t present = static_cast<int64_t>(got.present);
    int64_t want_present = e.release;
    if (previous && static_cast<int64_t>(previous->done) + 1 > e.release) {
      want_present = static_cast<int64_t>(previous->done) + 1;
    }
    if (present != want_present) {
      fail(e.frame, entry_name(eye, e) + " presented at cycle " + std::to_string(present) +
                        ", " + std::to_string(present - e.release) +
                        " cycles from its release time, expected " +
                        std::to_string(want_present - e.release));
    }
    previous = &got;
    if (got.sof != (e.line == 0)) {
      fail(e.frame, entry_name(eye, e) + ": tuser[0] " + std::to_string(got.sof ? 1 : 0));
    }
    const bool black = got.pix.size() == static_cast<size_t>(e.width) &&
                       std::all_of(got.pix.begin(), got.pix.end(),
                                   [](uint32_t beat) { return beat == kBlack; });
    if (e.late) {
      out.late_sent.push_back(static_cast<int>(i));
      if (!black || !got.err) {
        fail(e.frame, entry_name(eye, e) + " of a frame without a block-row is not a late line (" +
                          (black ? "black" : "not black") + ", tuser[1] " +
                          std::to_string(got.err ? 1 : 0) + ")");
      }
      continue;
    }
    if (e.frame >= static_cast<int>(env.expected.size()) ||
        e.line >= static_cast<int>(env.expected[e.frame].eye[eye].size())) {
      fail(e.frame, entry_name(eye, e) + " has no model line");
      continue;
    }
    const auto& want = env.expected[e.frame].eye[eye][e.line];
    if (got.err != want.err) {
      fail(e.frame, entry_name(eye, e) + ": tuser[1] " + std::to_string(got.err ? 1 : 0) +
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
    if (w.left[i] >= 0 && black_tail) {
      size_t own = want.pix.size();
      while (own > 0 && want.pix[own - 1] == kBlack) {
        --own;
      }
      if (!whole || own < want.pix.size()) {
        out.loss.lost.push_back({w.left[i], got.done, !whole});
      }
    } else if (!whole) {
      fail(e.frame, entry_name(eye, e) + (black ? " is black" : " differs from the model") +
                        " from beat " + std::to_string(true_beats) +
                        (w.left[i] >= 0 ? " and is not a black tail" : ""));
    }
  }
  return out;
}

// Input bounds

// Marks the planned frames that csd_in drops whole. The wait bound drops a
// frame whose line 0 would wait more than `bound` cycles for the output end
// E of the lines before it, where each line moves E to max(E, t) + W for
// its timestamp t. With `ring`, the ring bound drops a frame whose line 0
// has timestamp T when R + min(OUT_DELAY, 50 P - W - 64) > T + 50 P, where
// each line moves R to max(R + P, E) and P is the spacing of the last two
// lines of one frame. A dropped frame moves neither, and a bound of 0 drops
// nothing. Returns the frames that the ring bound alone drops.
int mark_input_drops(Env& env, int first_plan, int bound, bool ring) {
  int64_t end = 0, ring_end = 0, period = 0;
  int by_ring_only = 0;
  for (size_t p = static_cast<size_t>(first_plan); p < env.plans.size(); ++p) {
    FramePlan& plan = env.plans[p];
    const int64_t start = static_cast<int64_t>(plan.start);
    const int64_t delay =
        std::min<int64_t>(env.cfg.out_delay, 50 * period - env.cfg.width - 64);
    const bool by_wait = bound > 0 && end - start > bound;
    const bool by_ring = ring && period > 0 && ring_end + delay > start + 50 * period;
    if (by_wait || by_ring) {
      plan.dropped = true;
      by_ring_only += by_wait ? 0 : 1;
      continue;
    }
    for (int y = 0; y < plan.lines_sent; ++y) {
      end = std::max(start + static_cast<int64_t>(y) * env.cfg.period, end) + env.cfg.width;
      if (y > 0) {
        period = env.cfg.period;
      }
      ring_end = std::max(ring_end + period, end);
    }
  }
  return by_ring_only;
}

// Running

const InFrame* frame_of_plan(const Env& env, int plan) {
  for (const InFrame& frame : env.frames) {
    if (frame.plan == plan) {
      return &frame;
    }
  }
  return nullptr;
}

int frame_index_of_plan(const Env& env, int plan) {
  for (size_t f = 0; f < env.frames.size(); ++f) {
    if (env.frames[f].plan == plan) {
      return static_cast<int>(f);
    }
  }
  return -1;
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

std::string case_name(const ChainCase& c) {
  char text[200];
  std::snprintf(text, sizeof text, "%d one-line frames, C of %d lines, A %s, eye%d held from line %d",
                c.runs, c.lines,
                c.next_short ? ("with lines 0 to " + std::to_string(c.next_short - 1) + " short").c_str()
                             : "whole",
                c.held, c.hold_line);
  return text;
}

// Plans the run, C and A of a case at the shape choose_shape gave
void plan_case(Env& env, const csd::Scene& scene, int* image, ChainCase* c) {
  const size_t images = scene.frames.size();
  for (int k = 0; k < c->runs; ++k) {
    FramePlan one;
    one.image = &scene.frames[(*image)++ % images];
    one.lines_sent = 1;
    one.faults[0] = {Fault::short_line, run_pixels(k)};
    one.open_lines.insert(0);
    one.restart_after = run_pixels(k) + c->idle;
    one.late_lines_ok = true;
    c->run_plans.push_back(env.plan_frame(one));
  }
  FramePlan cut;
  cut.image = &scene.frames[(*image)++ % images];
  cut.lines_sent = c->lines;
  for (int y = 0; y + 1 < c->lines; ++y) {
    cut.faults[y] = {Fault::short_line, kShortPixels};
  }
  cut.faults[c->lines - 1] = {Fault::short_line, c->last_pixels};
  cut.open_lines.insert(c->lines - 1);
  cut.restart_after = c->last_pixels;
  c->cut_plan = env.plan_frame(cut);

  FramePlan next;
  next.image = &scene.frames[(*image)++ % images];
  next.gap_lines = gap_lines();
  for (int y = 0; y < c->next_short; ++y) {
    next.faults[y] = {Fault::short_line, kShortPixels};
  }
  c->next_plan = env.plan_frame(next);
  std::printf("case %s: one-line frames of 1 to 3 pixels from cycle %llu, each followed by %d "
              "idle cycles, C's lines of %d pixels and tlast, its last line cut after %d pixels, "
              "skid peak %d entries in the plan\n",
              case_name(*c).c_str(), static_cast<unsigned long long>(env.plans[c->run_plans[0]].start),
              c->idle, kShortPixels, c->last_pixels, c->skid_peak);
}

constexpr uint32_t kCaseRegs[4] = {REG_FRAME_COUNT, REG_CNT_LINE_ERR, REG_CNT_LATE_LINE,
                                   REG_CNT_OVERRUN};

// Writes EYE_X in the blanking before the case and holds the eye once the
// frames have entered far enough to give the exact times
void run_case(Env& env, ChainCase* c) {
  const int64_t before = static_cast<int64_t>(env.plans[c->run_plans[0]].start) - 20 * env.cfg.period;
  if (!advance(env, std::max<int64_t>(before, static_cast<int64_t>(env.cycle)), "the EYE_X write")) {
    return;
  }
  for (int r = 0; r < 4; ++r) {
    c->before[r] = env.apb_read(kCaseRegs[r]);
  }
  if (env.shadow.eye_x != c->eye_x) {
    env.apb_write(REG_EYE_X, static_cast<uint32_t>(c->eye_x) & 0xFFFF);
  }
  if (c->no_hold) {
    return;
  }
  const bool entered = env.run_until(
      [&]() {
        const InFrame* next = frame_of_plan(env, c->next_plan);
        return next && !next->line_ts.empty();
      },
      std::max<uint64_t>(env.plans[c->next_plan].start + 4ull * env.cfg.period, env.cycle + 1) -
          env.cycle,
      "line 0 of the whole frame after C to enter");
  const int cut_index = frame_index_of_plan(env, c->cut_plan);
  const int next_index = frame_index_of_plan(env, c->next_plan);
  if (!entered || cut_index < 0 || next_index < 0 ||
      static_cast<int>(env.frames[cut_index].line_ts.size()) != c->lines) {
    env.fail("case %s: C did not enter with %d lines", case_name(*c).c_str(), c->lines);
    c->skipped = true;
    return;
  }
  for (int plan : c->run_plans) {
    const InFrame* one = frame_of_plan(env, plan);
    if (env.plans[plan].dropped) {
      if (one) {
        env.fail("case %s: a one-line frame of plan %d entered, although the wait bound drops it",
                 case_name(*c).c_str(), plan);
      }
    } else if (!one || one->line_ts.size() != 1) {
      env.fail("case %s: a one-line frame of plan %d did not enter with its line",
               case_name(*c).c_str(), plan);
    }
  }

  const std::vector<Entry> slots = plan_entries(env, env.epoch);
  const Entry* hold_slot = nullptr;
  const Entry* before_hold = nullptr;
  const Entry* line0 = nullptr;
  const Entry* must = nullptr;
  for (const Entry& slot : slots) {
    if (slot.frame == cut_index && slot.line == c->hold_line) {
      hold_slot = &slot;
    }
    if (slot.frame == cut_index && slot.line == c->hold_line - 1) {
      before_hold = &slot;
    }
    if (slot.frame == cut_index && slot.line == checked_line(c->lines)) {
      must = &slot;
    }
    if (slot.frame == next_index && slot.line == 0) {
      line0 = &slot;
    }
  }
  if (!hold_slot || !before_hold || !line0 || !must || line0->check < 0) {
    env.fail("case %s: no window check of A's line 0", case_name(*c).c_str());
    c->skipped = true;
    return;
  }
  c->check = line0->check;
  c->check_late = line0->check - line0->early;
  c->wait_checked = must->due - (must->release + must->width - 1);
  c->line3_margin = line0->release + 3 * env.cfg.period - kLead - line0->check;
  c->hold_at = std::max(hold_slot->release, before_hold->due + 1);
  c->release_at = c->check + kReleaseAfter;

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

// Runs the cases after one whole frame and ends with another, then judges
// both eyes line by line and reads the counters once at the end
int run_chain(Env& env, const char* name, int period, std::vector<ChainCase> cases) {
  TestCfg cfg;
  cfg.width = kWidth;
  cfg.height = kHeight;
  cfg.period = period;
  delay_lines = std::clamp(std::atoi(plusarg(env, "delay_lines", "47").c_str()), 46, 49);
  cfg.out_delay = delay_lines * period;
  cfg.gap_lines = gap_lines();
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const std::string scene_name = plusarg(env, "scene", "slanted_planes");
  const csd::Scene* scene = env.load_scene(scene_name, cfg.width, cfg.height);
  if (!scene) {
    return env.finish(name);
  }
  cfg.regs = scene->regs;
  env.program(cfg);
  env.per_frame_width = false;
  env.frames_may_end_early = true;
  env.stall_checked[0] = true;
  env.stall_checked[1] = true;
  env.sinks[0].ready_always = false;
  env.sinks[1].ready_always = false;
  env.sinks[0].ready_percent = 100;
  env.sinks[1].ready_percent = 100;
  std::printf("W %d, H %d, P %d, OUT_DELAY %d (%d P), lead %d, prior off, scene %s\n", cfg.width,
              cfg.height, cfg.period, cfg.out_delay, delay_lines, kLead, scene_name.c_str());

  int image = 0;
  FramePlan whole;
  whole.image = &scene->frames[image++ % scene->frames.size()];
  whole.gap_lines = gap_lines();
  env.plan_frame(whole);
  int run_frames = 0;
  for (ChainCase& c : cases) {
    c.hold_line = std::max(1, checked_line(c.lines) - 3);
    if (!choose_shape(&c, period)) {
      std::printf("case %s: no spacing of 0 to %d idle cycles keeps the skid within %d entries\n",
                  case_name(c).c_str(), kMaxIdle, kSkidEntries - kSkidSpare);
      c.skipped = true;
      continue;
    }
    plan_case(env, *scene, &image, &c);
    run_frames += c.runs + 2;
  }
  whole.image = &scene->frames[image++ % scene->frames.size()];
  env.plan_frame(whole);
  env.watchdog_extra_periods = 128 * (run_frames + 8);

  // csd_in drops every frame whose line 0 would wait more than 896 cycles
  // of output (interface.rst, frames closed early in a row); +in_wait_max=N
  // moves the bound, and 0 turns it off. The ring bound of the same section
  // drops frames too, and +ring_bound=0 leaves it out of the plan.
  const int wait_max = std::atoi(plusarg(env, "in_wait_max", "896").c_str());
  const bool ring_bound = std::atoi(plusarg(env, "ring_bound", "1").c_str()) != 0;
  const int ring_dropped = mark_input_drops(env, 0, wait_max, ring_bound);
  if (ring_bound) {
    std::printf("ring bound of csd_in in the plan: %d frames dropped by it alone\n", ring_dropped);
  }
  int input_dropped = 0;
  for (ChainCase& c : cases) {
    if (c.skipped) {
      continue;
    }
    for (int plan : c.run_plans) {
      c.input_dropped += env.plans[plan].dropped ? 1 : 0;
    }
    c.input_dropped += env.plans[c.cut_plan].dropped ? 1 : 0;
    c.input_dropped += env.plans[c.next_plan].dropped ? 1 : 0;
    c.no_hold = env.plans[c.cut_plan].dropped || env.plans[c.next_plan].dropped;
    input_dropped += c.input_dropped;
    if (wait_max > 0) {
      std::printf("case %s: %d frames dropped at the input by the wait bound of %d cycles%s%s\n",
                  case_name(c).c_str(), c.input_dropped, wait_max,
                  ring_bound ? " or the ring bound" : "",
                  c.no_hold ? ", C or A among them, so no eye is held" : "");
    }
  }

  for (ChainCase& c : cases) {
    if (!c.skipped && !env.stopped) {
      run_case(env, &c);
    }
  }
  const uint64_t last_slot = env.next_line_slot > env.cycle ? env.next_line_slot - env.cycle : 0;
  if (env.run_until([&]() { return env.cams.idle(); }, last_slot + 4ull * cfg.period,
                    "the cameras to send every planned line")) {
    env.run(static_cast<uint64_t>(cfg.out_delay) + 6ull * cfg.period);
  }
  env.run(64);
  uint32_t after[4] = {0, 0, 0, 0};
  for (int r = 0; r < 4 && !env.stopped; ++r) {
    after[r] = env.apb_read(kCaseRegs[r]);
  }
  env.compare_frames();

  // Which case a frame belongs to, -1 for the whole frames around them
  auto case_of = [&](int frame) {
    for (size_t k = 0; k < cases.size(); ++k) {
      const ChainCase& c = cases[k];
      const int plan = frame >= 0 && frame < static_cast<int>(env.frames.size())
                           ? env.frames[frame].plan
                           : -1;
      if (plan == c.cut_plan || plan == c.next_plan ||
          std::find(c.run_plans.begin(), c.run_plans.end(), plan) != c.run_plans.end()) {
        return static_cast<int>(k);
      }
    }
    return -1;
  };

  // +dump_case=K lists the lines and eye0's records of case K
  const std::string dump = plusarg(env, "dump_case", "");
  if (!dump.empty() && std::atoi(dump.c_str()) < static_cast<int>(cases.size())) {
    const int k = std::atoi(dump.c_str());
    int64_t low = INT64_MAX, high = 0;
    for (const Entry& e : plan_entries(env, env.epoch)) {
      if (case_of(e.frame) == k) {
        low = std::min(low, e.release);
        high = std::max(high, e.release);
        std::printf("  line frame %d line %d ts %llu release %lld due %lld check %lld\n", e.frame,
                    e.line, static_cast<unsigned long long>(env.frames[e.frame].line_ts[e.line]),
                    static_cast<long long>(e.release), static_cast<long long>(e.due),
                    static_cast<long long>(e.check));
      }
    }
    for (const EyeLineRec& rec : env.sinks[0].lines) {
      if (static_cast<int64_t>(rec.present) >= low - 200 &&
          static_cast<int64_t>(rec.present) <= high + 4000) {
        const bool black = std::all_of(rec.pix.begin(), rec.pix.end(),
                                       [](uint32_t beat) { return beat == kBlack; });
        std::printf("  eye0 record present %llu done %llu sof %d err %d %s\n",
                    static_cast<unsigned long long>(rec.present),
                    static_cast<unsigned long long>(rec.done), rec.sof ? 1 : 0, rec.err ? 1 : 0,
                    black ? "black" : "");
      }
    }
  }

  Judged judged[2] = {judge(env, 0), judge(env, 1)};
  std::vector<std::vector<std::string>> texts(cases.size() + 1);
  std::vector<int> failures[2];
  std::vector<std::string> outside[2];
  for (int eye = 0; eye < 2; ++eye) {
    failures[eye].assign(cases.size() + 1, 0);
    outside[eye].assign(cases.size() + 1, "");
    for (const auto& [frame, text] : judged[eye].failures) {
      const int k = case_of(frame);
      const size_t slot = k < 0 ? cases.size() : static_cast<size_t>(k);
      ++failures[eye][slot];
      if (texts[slot].size() < 12) {
        texts[slot].push_back(text);
      }
    }
    for (const auto& [frame, text] : judged[eye].outside) {
      const int k = case_of(frame);
      outside[eye][k < 0 ? cases.size() : static_cast<size_t>(k)] += " " + text;
    }
    for (const auto& [frame, text] : judged[eye].notes) {
      const int k = case_of(frame);
      std::printf("  %s: %s\n", k < 0 ? "whole frames" : ("case " + std::to_string(k)).c_str(),
                  text.c_str());
    }
  }

  // A line counts one late line when either eye sends it as one. A line
  // that both eyes drop is no late line (interface.rst, output backpressure).
  std::set<int> late_entries(judged[0].late_sent.begin(), judged[0].late_sent.end());
  late_entries.insert(judged[1].late_sent.begin(), judged[1].late_sent.end());
  const std::vector<Entry> late_slots = plan_entries(env, env.epoch);
  std::vector<uint32_t> case_late(cases.size() + 1, 0);
  for (int i : late_entries) {
    const int k = case_of(late_slots[i].frame);
    ++case_late[k < 0 ? cases.size() : static_cast<size_t>(k)];
  }

  int failed = 0, ready_failed = 0, skipped = 0;
  uint32_t line_errors = 0, late_lines = 0;
  for (size_t k = 0; k <= cases.size(); ++k) {
    if (k == cases.size()) {
      if (failures[0][k] || failures[1][k] || !outside[0][k].empty() || !outside[1][k].empty()) {
        std::printf("whole frames outside every case: %d failures on eye0, %d on eye1, outside "
                    "at%s%s\n",
                    failures[0][k], failures[1][k], outside[0][k].c_str(), outside[1][k].c_str());
        for (const std::string& text : texts[k]) {
          std::printf("    %s\n", text.c_str());
        }
        env.fail("the whole frames around the cases have failures or checks outside the window");
      }
      continue;
    }
    const ChainCase& c = cases[k];
    if (c.skipped) {
      ++skipped;
      continue;
    }
    // A frame dropped at the input counts no line error and sends no line
    int kept_runs = 0;
    for (int plan : c.run_plans) {
      kept_runs += env.plans[plan].dropped ? 0 : 1;
    }
    const bool cut_kept = !env.plans[c.cut_plan].dropped;
    const bool next_kept = !env.plans[c.next_plan].dropped;
    const uint32_t case_errors = static_cast<uint32_t>(
        3 * kept_runs + (cut_kept ? 2 * (c.lines - 1) + 3 : 0) + (next_kept ? 2 * c.next_short : 0));
    line_errors += case_errors;
    late_lines += case_late[k];

    // Counts up to the next case, whose reading comes in the blanking after A
    const uint32_t* until = after;
    for (size_t j = k + 1; j < cases.size(); ++j) {
      if (!cases[j].skipped) {
        until = cases[j].before;
        break;
      }
    }
    const uint32_t frames_want =
        static_cast<uint32_t>(c.runs + 2 - c.input_dropped + (until == after ? 1 : 0));
    std::printf("case %zu: FRAME_COUNT +%u (%u frames started), CNT_LINE_ERR +%u (%u), "
                "CNT_LATE_LINE +%u (%u of the %d one-line frames kept at the input sent), "
                "CNT_OVERRUN +%u\n",
                k, until[0] - c.before[0], frames_want, until[1] - c.before[1], case_errors,
                until[2] - c.before[2], case_late[k], kept_runs, until[3] - c.before[3]);
    if (until[0] - c.before[0] != frames_want || until[1] - c.before[1] != case_errors) {
      texts[k].push_back("csd_in started " + std::to_string(until[0] - c.before[0]) +
                         " frames and counted " + std::to_string(until[1] - c.before[1]) +
                         " line errors, expected " + std::to_string(frames_want) + " and " +
                         std::to_string(case_errors));
      ++failures[c.held][k];
    }
    const int ready = 1 - c.held;
    if (c.no_hold) {
      std::printf("case %zu (%s): C or A dropped at the input, no eye held\n", k,
                  case_name(c).c_str());
    }
    std::printf("case %zu (%s): skid peak %d in the plan, C's line %d waits %lld cycles, the check "
                "of A's line 0 comes %lld cycles after the W + 64 rule and %lld cycles before the "
                "deadline of A's line 3 (a build takes about %d), hold %lld cycles; held eye "
                "outside at%s; ready eye outside at%s; failures %d on the held eye, %d on the "
                "ready eye\n",
                k, case_name(c).c_str(), c.skid_peak, checked_line(c.lines),
                static_cast<long long>(c.wait_checked), static_cast<long long>(c.check_late),
                static_cast<long long>(c.line3_margin), kWidth / 2 + 15,
                static_cast<long long>(c.release_at - c.hold_at),
                outside[c.held][k].empty() ? " none" : outside[c.held][k].c_str(),
                outside[ready][k].empty() ? " none" : outside[ready][k].c_str(),
                failures[c.held][k], failures[ready][k]);
    for (const std::string& text : texts[k]) {
      std::printf("    %s\n", text.c_str());
    }
    const bool ready_bad = failures[ready][k] || !outside[ready][k].empty();
    failed += ready_bad || failures[c.held][k] ? 1 : 0;
    ready_failed += ready_bad ? 1 : 0;
  }
  std::printf("%zu cases: %zu run, %d not run, %d failed, %d of them on the ready eye\n",
              cases.size(), cases.size() - skipped, skipped, failed, ready_failed);
  if (failed) {
    env.fail("%d of %zu cases failed, %d of them on the ready eye", failed,
             cases.size() - skipped, ready_failed);
  }
  if (skipped) {
    env.fail("%d cases could not be planned within the skid", skipped);
  }

  // Counters: per one-line frame two line errors for the cut line and one
  // for the missing lines, per C two for each short line and for its cut
  // line and one for the missing lines, two for each short line of A, one
  // late line per line sent as one, and the overruns of the frames dropped
  // at the input and of both eyes' drops and black tails
  if (env.stopped) {
    env.fail("counters not checked, because the run stopped early");
  } else {
    if (judged[0].late_sent != judged[1].late_sent) {
      env.fail("eye0 sent %zu late lines and eye1 %zu, or other ones", judged[0].late_sent.size(),
               judged[1].late_sent.size());
    }
    StallLoss input;
    input.dropped.resize(static_cast<size_t>(input_dropped));
    check_stall_counters(env, {judged[0].loss, judged[1].loss, input}, line_errors, late_lines);
  }
  return env.finish(name);
}

ChainCase chain_case(int runs, int lines, int held, int next_short = 0) {
  ChainCase c;
  c.runs = runs;
  c.lines = lines;
  c.held = held;
  c.next_short = next_short;
  c.eye_x = held == 0 ? 40 : -40;
  return c;
}

#ifndef CSD_TB_FULL

// Test build, W 64 at its least line period of 206 cycles. A wait that takes
// the margin of design.rst (path storage) to A's line 3, 4P - lead - W + 1 =
// 570 cycles less a build of about W/2 + 15, would need about 48 one-line
// frames of one to three pixels back to back, so the runs are 24 and 48
// long. The skid lets such a run through only with idle cycles between the
// frames, which take the wait away again.
int test_cut_chain(Env& env) {
  return run_chain(env, "cut_chain", 206,
                   {chain_case(24, 19, 0), chain_case(48, 19, 1), chain_case(48, 16, 0),
                    chain_case(48, 19, 1, 3)});
}

const TestRegistrar reg_cut_chain(
    "cut_chain", test_cut_chain,
    "W 64 at P 206, runs of 24 and 48 one-line frames cut by tuser[0], then a frame closed early "
    "with one eye held across the check of the next frame's line 0");

#else

// Full size, W 64 at P 128, runs of 10, 14, 18 and 24 one-line frames with A
// whole, then runs of 20 and 24 with A's lines 0 to 2 short. With A whole
// the skid drains the run before A's line 0 and the wait is gone by C's
// line 17. Short lines keep the skid low, and with them the check of A's
// line 0 comes 25 and 52 cycles before the deadline of A's line 3 in the plan.
int test_full_cut_chain(Env& env) {
  return run_chain(env, "full_cut_chain", 128,
                   {chain_case(10, 16, 0), chain_case(14, 19, 1), chain_case(18, 20, 0),
                    chain_case(24, 19, 1), chain_case(20, 19, 0, 3), chain_case(24, 19, 1, 3)});
}

const TestRegistrar reg_full_cut_chain(
    "full_cut_chain", test_full_cut_chain,
    "full size, W 64 at P 128, runs of 10 to 24 one-line frames cut by tuser[0], then a frame "
    "closed early with one eye held across the check of the next frame's line 0, the next frame "
    "whole or with three short lines first");

#endif

}  // namespace

#endif

}  // namespace tb
