// Line by line prediction of a stream held off past its window, for tests
// whose streams drop whole frames

#include <algorithm>
#include <climits>
#include <cstdio>
#include <string>

#include "csd_tb_stall.h"

namespace tb {

namespace {

// A check this close to the event that decides it is not judged, because the
// design registers its decision. Most tests keep every check far from it, and
// those that set judge_close hold the design to the cycle.
constexpr int64_t kCheckSlack = 8;

// Counter events arrive three cycles late, and an APB read samples a few
// cycles after it starts
constexpr uint64_t kCountLag = 8;

constexpr int kShown = 6;

struct Line {
  int frame = 0;  // index into env.frames
  int line = 0;
  uint64_t entered = 0;
  int64_t release = 0;
  int64_t deadline = 0;
  int64_t check = -1;  // window check, first line of an interval only
  int back = 0;        // lines back to the last one that must be finished
  int sent = -1;       // index into the stream's lines
  bool dropped = false;
  int64_t dropped_at = -1;  // check that dropped the line
  int64_t left = -1;        // check that found the stream outside while it sent the line
};

// See window_back in csd_tb_stall.cpp: line 0 looks back over the last
// interval of the frame before, line 2 to that frame's last line, and line
// 4i - 2 to the end of interval i - 2.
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

std::string frame_name(const Env& env, int f) {
  return std::to_string(env.frames[f].epoch) + "." + std::to_string(env.frames[f].ordinal);
}

}  // namespace

// Line ranges as "13-63 (51)"
std::string line_ranges(const std::vector<int>& ys) {
  std::string text;
  for (size_t i = 0; i < ys.size();) {
    size_t j = i;
    while (j + 1 < ys.size() && ys[j + 1] == ys[j] + 1) {
      ++j;
    }
    text += (text.empty() ? "" : ",") + std::to_string(ys[i]);
    if (j > i) {
      text += "-" + std::to_string(ys[j]);
    }
    i = j + 1;
  }
  return text + " (" + std::to_string(ys.size()) + ")";
}

StallLoss check_stall_exact(Env& env, const StallStream& stream, const ExpectedLine& expected) {
  const std::vector<EyeLineRec>& sent = *stream.lines;
  env.stall_checked[stream.stream] = true;
  StallLoss loss;

  // Every line that entered in this epoch, in order
  std::vector<Line> lines;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& frame = env.frames[f];
    if (frame.epoch != env.epoch) {
      continue;
    }
    const bool has_prev = f > 0 && env.frames[f - 1].epoch == frame.epoch;
    const int prev_lines = has_prev ? static_cast<int>(env.frames[f - 1].line_ts.size()) : 0;
    for (int y = 0; y < static_cast<int>(frame.line_ts.size()); ++y) {
      Line line;
      line.frame = static_cast<int>(f);
      line.line = y;
      line.entered = frame.line_ts[y];
      line.release = static_cast<int64_t>(frame.line_ts[y]) + frame.out_delay;
      line.deadline = line.release - stream.lead;
      line.back = lines_back(y, prev_lines);
      if (line.back > 0) {
        line.check = line.deadline - stream.check_ahead;
      }
      lines.push_back(line);
    }
  }

  // Walk the checks in time order. The lines presented by a check are the
  // next ones in order. At a check outside the window the stream finishes
  // the line it is sending and drops everything from there up to the first
  // line 0 after the checked line.
  size_t next = 0, taken = 0, last_presented = SIZE_MAX;
  auto take_presented = [&](int64_t until) {
    while (next < lines.size() && taken < sent.size() &&
           static_cast<int64_t>(sent[taken].present) <= until) {
      last_presented = next;
      lines[next++].sent = static_cast<int>(taken++);
    }
  };
  std::string outside;
  for (size_t i = 0; i < lines.size(); ++i) {
    if (lines[i].back <= 0 || static_cast<size_t>(lines[i].back) > i) {
      continue;
    }
    const int64_t check = lines[i].check;
    take_presented(check);
    const size_t must = i - static_cast<size_t>(lines[i].back);
    const bool sending = taken > 0 && static_cast<int64_t>(sent[taken - 1].done) > check;
    const bool behind = next <= must;
    const bool out = behind || (sending && last_presented <= must);

    // Too close to call
    const bool close_done = taken > 0 && last_presented <= must &&
                            std::llabs(static_cast<int64_t>(sent[taken - 1].done) - check) <= kCheckSlack;
    const bool close_start = out && taken < sent.size() &&
                             static_cast<int64_t>(sent[taken].present) - check <= kCheckSlack;
    if ((close_done || close_start) && !stream.judge_close) {
      env.fail("%s check of frame %s line %d at cycle %lld: a line %s within %lld cycles of it, "
               "too close to judge",
               stream.name, frame_name(env, lines[i].frame).c_str(), lines[i].line,
               static_cast<long long>(check), close_done ? "ends" : "starts",
               static_cast<long long>(kCheckSlack));
    }
    if (!out) {
      continue;
    }
    if (outside.size() < 240) {
      outside += " " + frame_name(env, lines[i].frame) + ":" + std::to_string(lines[i].line);
    }
    if (sending && lines[last_presented].left < 0) {
      lines[last_presented].left = check;
    }
    size_t end = i + 1;
    while (end < lines.size() && lines[end].line != 0) {
      ++end;
    }
    for (size_t j = next; j < end; ++j) {
      lines[j].dropped = true;
      lines[j].dropped_at = check;
    }
    next = std::max(next, end);
  }
  take_presented(INT64_MAX);
  if (taken < sent.size()) {
    env.fail("%s sent %zu lines more than predicted, the first presented at cycle %llu", stream.name,
             sent.size() - taken, static_cast<unsigned long long>(sent[taken].present));
  }

  // Each sent line: timing, flags and beats. A line leaves at its release
  // time, or just after the line before it has left.
  const EyeLineRec* previous = nullptr;
  int bad_time = 0, waited = 0, missing = 0;
  int64_t longest_wait = 0, widest_gap = 0;
  for (const Line& line : lines) {
    const std::string where = std::string(stream.name) + " frame " + frame_name(env, line.frame) +
                              " line " + std::to_string(line.line);
    if (line.dropped) {
      loss.dropped.push_back({line.entered, std::max(line.deadline, line.dropped_at)});
      continue;
    }
    if (line.sent < 0) {
      if (missing++ < kShown) {
        env.fail("%s was neither sent nor dropped", where.c_str());
      }
      continue;
    }
    const EyeLineRec& got = sent[line.sent];
    loss.sent.push_back({line.frame, line.line});
    const int64_t present = static_cast<int64_t>(got.present);
    int64_t earliest = line.release, latest = line.release;
    if (previous && static_cast<int64_t>(previous->done) + 1 > line.release) {
      earliest = static_cast<int64_t>(previous->done) + 1;
      latest = earliest + stream.wait_cycles - 1;
      ++waited;
      longest_wait = std::max(longest_wait, present - line.release);
      widest_gap = std::max(widest_gap, present - static_cast<int64_t>(previous->done));
    }
    if (present < earliest || present > latest) {
      if (bad_time++ < kShown) {
        env.fail("%s presented at cycle %lld, expected %lld%s (release %lld, line before done at "
                 "%lld)",
                 where.c_str(), static_cast<long long>(present), static_cast<long long>(earliest),
                 latest > earliest ? (" to " + std::to_string(latest)).c_str() : "",
                 static_cast<long long>(line.release),
                 previous ? static_cast<long long>(previous->done) : -1ll);
      }
    }
    previous = &got;
    if (got.sof != (line.line == 0)) {
      env.fail("%s: tuser[0] %d on its first beat", where.c_str(), got.sof ? 1 : 0);
    }

    std::vector<uint32_t> want;
    bool want_err = false;
    if (!expected(line.frame, line.line, &want, &want_err)) {
      env.fail("%s has no model line", where.c_str());
      continue;
    }
    if (got.err != want_err) {
      env.fail("%s: tuser[1] %d, expected %d", where.c_str(), got.err ? 1 : 0, want_err ? 1 : 0);
    }
    size_t true_beats = 0;
    while (true_beats < want.size() && true_beats < got.pix.size() &&
           got.pix[true_beats] == want[true_beats]) {
      ++true_beats;
    }
    const bool whole = got.pix.size() == want.size() && true_beats == want.size();
    const bool lost_tail =
        got.pix.size() == want.size() &&
        std::all_of(got.pix.begin() + static_cast<std::ptrdiff_t>(true_beats), got.pix.end(),
                    [&](uint32_t beat) { return beat == stream.lost_beat; });
    if (line.left >= 0 && lost_tail) {
      // A model tail of the lost value hides whether beats were lost there
      size_t own = want.size();
      while (own > 0 && want[own - 1] == stream.lost_beat) {
        --own;
      }
      if (!whole || own < want.size()) {
        loss.lost.push_back({line.left, got.done, !whole});
      }
      std::printf("%s: finished after leaving the window at cycle %lld, beats 0-%zu as the "
                  "model%s\n",
                  where.c_str(), static_cast<long long>(line.left),
                  true_beats ? true_beats - 1 : 0,
                  whole ? (own < want.size() ? ", tail may be lost" : ", whole")
                        : (", " + std::to_string(want.size() - true_beats) + " lost").c_str());
    } else if (!whole) {
      env.fail("%s: beat %zu is %x, expected %x%s", where.c_str(), true_beats,
               true_beats < got.pix.size() ? got.pix[true_beats] : 0u,
               true_beats < want.size() ? want[true_beats] : 0u,
               line.left >= 0 ? " or lost beats from there on" : "");
    }
  }

  // Per frame: lines sent and dropped
  std::printf("%s: checks outside the window:%s\n", stream.name,
              outside.empty() ? " none" : outside.c_str());
  for (size_t i = 0; i < lines.size();) {
    const int f = lines[i].frame;
    std::vector<int> got, dropped;
    for (; i < lines.size() && lines[i].frame == f; ++i) {
      (lines[i].dropped ? dropped : got).push_back(lines[i].line);
    }
    std::printf("  %s frame %s: sent %s, dropped %s\n", stream.name, frame_name(env, f).c_str(),
                got.empty() ? "none" : line_ranges(got).c_str(),
                dropped.empty() ? "none" : line_ranges(dropped).c_str());
  }
  std::printf("  %s: %d lines waited for the line before (longest %lld cycles past release, "
              "started up to %lld cycles after its last beat), %d presented off their predicted "
              "cycle\n",
              stream.name, waited, static_cast<long long>(longest_wait),
              static_cast<long long>(widest_gap), bad_time);
  return loss;
}

OverrunReading read_overruns(Env& env, const char* when) {
  OverrunReading reading;
  reading.when = when;
  reading.value = env.apb_read(REG_CNT_OVERRUN);
  reading.cycle = env.cycle;
  return reading;
}

void check_overrun_readings(Env& env, const std::vector<OverrunReading>& readings,
                            const std::vector<StallLoss>& losses) {
  for (const OverrunReading& reading : readings) {
    // Dropped lines count by their deadline, or by the check that dropped
    // them when that came later, and not before they entered. A
    // line that lost beats once the stream has left its window and before
    // its last beat
    uint64_t low = 0, high = 0;
    const int64_t at = static_cast<int64_t>(reading.cycle);
    for (const StallLoss& loss : losses) {
      for (const StallLoss::Dropped& line : loss.dropped) {
        low += line.counted_by + static_cast<int64_t>(kCountLag) <= at;
        high += line.entered <= reading.cycle;
      }
      for (const StallLoss::Lost& line : loss.lost) {
        low += line.sure && line.done + kCountLag <= reading.cycle;
        high += line.left <= at;
      }
    }
    std::printf("CNT_OVERRUN %s (cycle %llu): %u, expected %llu to %llu\n", reading.when,
                static_cast<unsigned long long>(reading.cycle), reading.value,
                static_cast<unsigned long long>(low), static_cast<unsigned long long>(high));
    if (reading.value < low || reading.value > high) {
      env.fail("CNT_OVERRUN %s reads %u, expected %llu to %llu", reading.when, reading.value,
               static_cast<unsigned long long>(low), static_cast<unsigned long long>(high));
    }
  }
}

void check_stall_counters(Env& env, const std::vector<StallLoss>& losses, uint32_t line_errors,
                          uint32_t late_lines) {
  uint32_t low = 0, high = 0;
  for (const StallLoss& loss : losses) {
    low += static_cast<uint32_t>(loss.dropped.size());
    high += static_cast<uint32_t>(loss.dropped.size() + loss.lost.size());
    for (const StallLoss::Lost& line : loss.lost) {
      low += line.sure;
    }
  }
  struct Counter {
    const char* name;
    uint32_t addr;
    uint32_t low, high;
  };
  const Counter counters[] = {{"CNT_OVERRUN", REG_CNT_OVERRUN, low, high},
                              {"CNT_LINE_ERR", REG_CNT_LINE_ERR, line_errors, line_errors},
                              {"CNT_LATE_PRIOR", REG_CNT_LATE_PRIOR, 0, 0},
                              {"CNT_LATE_LINE", REG_CNT_LATE_LINE, late_lines, late_lines},
                              {"CNT_DRAM_ERR", REG_CNT_DRAM_ERR, 0, 0}};
  std::string text = "counters:";
  for (const Counter& counter : counters) {
    const uint32_t value = env.apb_read(counter.addr);
    text += std::string(" ") + counter.name + " " + std::to_string(value);
    if (counter.low != counter.high) {
      text += " (" + std::to_string(counter.low) + " to " + std::to_string(counter.high) + ")";
    }
    if (value < counter.low || value > counter.high) {
      if (counter.low == counter.high) {
        env.fail("%s reads %u, expected %u", counter.name, value, counter.low);
      } else {
        env.fail("%s reads %u, expected %u to %u", counter.name, value, counter.low, counter.high);
      }
    }
  }
  std::printf("%s\n", text.c_str());
}

void expect_irq(Env& env, const char* when, bool frame_done, int map_done) {
  constexpr uint32_t kFrameDone = 1u << 0;
  constexpr uint32_t kMapDone = 1u << 2;
  const uint32_t status = env.apb_read(REG_IRQ_STATUS);
  const bool got_frame = (status & kFrameDone) != 0;
  const bool got_map = (status & kMapDone) != 0;
  std::printf("IRQ_STATUS %s (cycle %llu): 0x%x\n", when, static_cast<unsigned long long>(env.cycle),
              status);
  if (got_frame != frame_done) {
    env.fail("IRQ_STATUS.FRAME_DONE %s is %d, expected %d", when, got_frame ? 1 : 0,
             frame_done ? 1 : 0);
  }
  if (map_done >= 0 && got_map != (map_done != 0)) {
    env.fail("IRQ_STATUS.MAP_DONE %s is %d, expected %d", when, got_map ? 1 : 0, map_done);
  }
  env.apb_write(REG_IRQ_STATUS, kFrameDone | kMapDone);
}

}  // namespace tb

namespace tb {

bool run_steps(Env& env, std::vector<StallStep> steps) {
  std::stable_sort(steps.begin(), steps.end(),
                   [](const StallStep& a, const StallStep& b) { return a.at < b.at; });
  for (const StallStep& step : steps) {
    if (step.at > env.cycle) {
      env.run(step.at - env.cycle);
    }
    if (env.stopped) {
      return false;
    }
    step.act();
  }
  return !env.stopped;
}

}  // namespace tb
