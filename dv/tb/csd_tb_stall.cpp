// Lines of a stream whose sink held it off: whole, or the frame ended early
// after the stream left its window

#include "csd_tb_stall.h"

#include <algorithm>
#include <cstdio>
#include <string>

namespace tb {

namespace {

// The design registers its window decision, so a deadline this close to the
// end of the line it looks at is not judged either way
constexpr int64_t kWindowSlack = 8;

enum class Window { in, out, unsure };

// One line of an input frame on this stream, sent or dropped
struct Slot {
  int frame = 0;  // index into env.frames
  int line = 0;
  int sent = -1;  // index into the stream's lines, -1 when dropped
  int64_t deadline = 0;
  Window window = Window::in;
};

// Lines from the last one that must be finished back to line y when line y
// is checked, 0 when it is not. Only the first line of a path interval is
// checked (line 0 and lines 4i - 2), against the end of interval i - 2, and
// the intervals of a frame hold lines 4i - 2 to 4i + 1.
int window_back(int y, int prev_lines) {
  auto last_interval = [](int lines) { return std::min(lines, ((lines + 1) & 3) + 1); };
  if (y == 0) {
    return prev_lines > 0 ? 1 + last_interval(prev_lines) : 0;
  }
  if (y == 2) {
    return prev_lines > 0 ? 3 : 0;
  }
  return (y % 4 == 2) ? 5 : 0;
}

}  // namespace

int check_stall(Env& env, const StallStream& stream, const ExpectedLine& expected) {
  const std::vector<EyeLineRec>& lines = *stream.lines;
  env.stall_checked[stream.stream] = true;

  // Lines sent per input frame, in the order the sink numbered them
  std::vector<int> first(env.frames.size(), 0), sent(env.frames.size(), 0);
  size_t k = 0;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    first[f] = static_cast<int>(k);
    while (k < lines.size() && lines[k].epoch == env.frames[f].epoch &&
           lines[k].frame == env.frames[f].ordinal) {
      ++k;
    }
    sent[f] = static_cast<int>(k) - first[f];
    if (sent[f] > static_cast<int>(env.frames[f].line_ts.size())) {
      env.fail("%s sent %d lines of frame %d.%d, which has %zu", stream.name, sent[f],
               env.frames[f].epoch, env.frames[f].ordinal, env.frames[f].line_ts.size());
    }
  }
  if (k != lines.size()) {
    env.fail("%s: %zu lines belong to no input frame in order", stream.name, lines.size() - k);
  }

  // Every line that entered, and the window at its check, W + 64 cycles before
  // the deadline of the first line of interval i: every line up to the end of
  // interval i - 2 sent or dropped by then
  std::vector<Slot> slots;
  std::vector<int> back;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& frame = env.frames[f];
    const int lines_in = static_cast<int>(frame.line_ts.size());
    const bool has_prev = f > 0 && env.frames[f - 1].epoch == frame.epoch;
    const int prev_lines = has_prev ? static_cast<int>(env.frames[f - 1].line_ts.size()) : 0;
    for (int y = 0; y < lines_in; ++y) {
      Slot slot;
      slot.frame = static_cast<int>(f);
      slot.line = y;
      slot.sent = y < sent[f] ? first[f] + y : -1;
      slot.deadline = static_cast<int64_t>(frame.line_ts[y]) + frame.out_delay - stream.lead -
                      stream.check_ahead;
      slots.push_back(slot);
      back.push_back(window_back(y, has_prev ? prev_lines : -1));
    }
  }
  int64_t last_done = -1;  // last sent line up to the end of interval i - 2
  int done_epoch = -1;
  size_t upto = 0;  // slots below this one are counted in last_done
  for (size_t i = 0; i < slots.size(); ++i) {
    if (back[i] <= 0 || static_cast<size_t>(back[i]) > i) {
      continue;
    }
    const size_t need = i - static_cast<size_t>(back[i]);
    const int epoch = env.frames[slots[i].frame].epoch;
    if (env.frames[slots[need].frame].epoch != epoch) {
      continue;
    }
    for (; upto <= need; ++upto) {
      const int at = env.frames[slots[upto].frame].epoch;
      if (at != done_epoch) {
        done_epoch = at;
        last_done = -1;
      }
      if (slots[upto].sent >= 0) {
        last_done = static_cast<int64_t>(lines[slots[upto].sent].done);
      }
    }
    if (last_done > slots[i].deadline + kWindowSlack) {
      slots[i].window = Window::out;
    } else if (last_done >= slots[i].deadline - kWindowSlack) {
      slots[i].window = Window::unsure;
    }
  }

  // Sent lines whole, and a frame ended early only after leaving the window
  int overruns = 0, whole = 0, partial = 0, dropped = 0;
  std::string ends;
  for (size_t i = 0; i < slots.size(); ++i) {
    const Slot& slot = slots[i];
    const InFrame& frame = env.frames[slot.frame];
    const bool ended_early = sent[slot.frame] < static_cast<int>(frame.line_ts.size());
    if (!frame.compare) {
      continue;
    }
    if (sent[slot.frame] == 0) {
      if (slot.line == 0) {
        env.fail("%s sent no line of frame %d.%d, and a frame dropped whole is not followed here",
                 stream.name, frame.epoch, frame.ordinal);
      }
      continue;
    }

    // A dropped line, and where the frame ended
    if (slot.sent < 0) {
      ++dropped;
      ++overruns;
      env.lost_lines[stream.stream].insert(std::make_tuple(frame.epoch, frame.ordinal, slot.line));
      if (slot.line == sent[slot.frame]) {
        bool left = false;
        for (size_t j = i; j < slots.size() && j <= i + 8; ++j) {
          left = left || slots[j].window != Window::in;
        }
        if (!left) {
          env.fail("%s frame %d.%d ends after %d lines, but the stream was within its window at "
                   "the checks of the eight lines from there",
                   stream.name, frame.epoch, frame.ordinal, slot.line);
        }
        ends += " " + std::to_string(frame.epoch) + "." + std::to_string(frame.ordinal) +
                " after " + std::to_string(slot.line) + " lines";
      }
      continue;
    }

    const EyeLineRec& got = lines[slot.sent];
    if (slot.window == Window::out) {
      env.fail("%s frame %d.%d line %d was sent, but the stream was outside its window at its "
               "check",
               stream.name, got.epoch, got.frame, got.line);
    }
    std::vector<uint32_t> want;
    bool want_err = false;
    if (!expected(slot.frame, got.line, &want, &want_err)) {
      env.fail("%s frame %d.%d line %d has no model line", stream.name, got.epoch, got.frame,
               got.line);
      continue;
    }
    size_t true_beats = 0;
    while (true_beats < want.size() && true_beats < got.pix.size() &&
           got.pix[true_beats] == want[true_beats]) {
      ++true_beats;
    }
    const bool is_whole = got.pix.size() == want.size() && true_beats == want.size();
    const bool may_lose = ended_early && slot.line + 1 == sent[slot.frame];
    const bool lost_tail =
        got.pix.size() == want.size() &&
        std::all_of(got.pix.begin() + static_cast<std::ptrdiff_t>(true_beats), got.pix.end(),
                    [&](uint32_t beat) { return beat == stream.lost_beat; });
    if (got.err != want_err) {
      env.fail("%s frame %d.%d line %d: tuser[1] %d, expected %d", stream.name, got.epoch,
               got.frame, got.line, got.err ? 1 : 0, want_err ? 1 : 0);
    }
    if (is_whole) {
      ++whole;
    } else if (may_lose && lost_tail) {
      ++partial;
      ++overruns;
      env.lost_lines[stream.stream].insert(std::make_tuple(got.epoch, got.frame, got.line));
    } else {
      env.fail("%s frame %d.%d line %d: beat %zu is %x, expected %x%s", stream.name, got.epoch,
               got.frame, got.line, true_beats,
               true_beats < got.pix.size() ? got.pix[true_beats] : 0u,
               true_beats < want.size() ? want[true_beats] : 0u,
               may_lose ? " or lost beats from there on" : "");
    }
  }

  // Checks outside the window, for the log
  std::string outside;
  for (const Slot& slot : slots) {
    if (slot.window != Window::in && outside.size() < 160) {
      outside += " " + std::to_string(env.frames[slot.frame].epoch) + "." +
                 std::to_string(env.frames[slot.frame].ordinal) + ":" + std::to_string(slot.line) +
                 (slot.window == Window::out ? "" : "?");
    }
  }
  std::printf("%s: %d lines whole, %d with lost beats, %d dropped; frames ended early:%s; "
              "checks outside the window (? within %lld cycles):%s\n",
              stream.name, whole, partial, dropped, ends.empty() ? " none" : ends.c_str(),
              static_cast<long long>(kWindowSlack), outside.empty() ? " none" : outside.c_str());
  return overruns;
}

void check_stall_counters(Env& env, int overruns) {
  struct Counter {
    const char* name;
    uint32_t addr;
    uint32_t want;
  };
  const Counter counters[] = {{"CNT_OVERRUN", REG_CNT_OVERRUN, static_cast<uint32_t>(overruns)},
                              {"CNT_LINE_ERR", REG_CNT_LINE_ERR, 0},
                              {"CNT_LATE_PRIOR", REG_CNT_LATE_PRIOR, 0},
                              {"CNT_LATE_LINE", REG_CNT_LATE_LINE, 0},
                              {"CNT_DRAM_ERR", REG_CNT_DRAM_ERR, 0}};
  std::string text = "counters:";
  for (const Counter& counter : counters) {
    const uint32_t value = env.apb_read(counter.addr);
    text += std::string(" ") + counter.name + " " + std::to_string(value);
    if (value != counter.want) {
      env.fail("%s reads %u, expected %u", counter.name, value, counter.want);
    }
  }
  std::printf("%s\n", text.c_str());
}

}  // namespace tb
