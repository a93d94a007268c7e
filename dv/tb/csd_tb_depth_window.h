// Window model, bench and checks of the csd_depth_top tests that hold one
// sink across frames closed early
#pragma once

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "csd_depth.h"
#include "csd_tb.h"
#include "csd_tb_depth.h"
#include "csd_tb_stall.h"

namespace tb {
namespace depth_window {

constexpr int kResetCycles = 16;
constexpr int kHeight = 32;
constexpr int kBlankLines = 47 + 4;
// A check this close to the line end or start that decides it is printed,
// and judged at the cycle as interface.rst gives it
constexpr int64_t kCheckSlack = 8;
constexpr int kShown = 6;
constexpr int kMapPeriods = 3;
constexpr uint64_t kMapBase0 = 0x160000000ull;
constexpr uint64_t kMapBase1 = 0x170000000ull;

// The skids keep 65 pixels, and without blanking in between the black
// completion of every cut line and the wait of its start-of-frame copy stay
// in them, so a case keeps these below 60 pixels in all.
constexpr int kSkidBudget = 60;
constexpr int kCopyWait = 6;

// A frame is whole (lines 0) or cut after that many lines by a tuser[0]
// after that many pixels of its last line
struct Shape {
  int lines = 0;
  int pixels = 0;
};

inline Shape whole() { return {}; }
inline Shape cut(int lines, int pixels) { return {lines, pixels}; }

inline int lead_of(int width) { return width / 2 + 64; }

// Window of a line as lines back to the last one that must be finished
// (design.rst, output backpressure)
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

// One line in input order with its window check. The check comes W + 64
// before the deadline (early), or when the last line that must be finished
// is no longer due. A line is due until the later of its release time plus
// W - 1 and the due time of the line before plus W, on both depth streams.
struct Entry {
  int frame = 0;  // index into env.frames, or into the plans before they entered
  int line = 0;
  int width = 0;
  int64_t release = 0;
  int64_t deadline = 0;
  int64_t due = 0;
  int must = -1;  // entry that must be finished at this line's check
  int64_t early = -1;
  int64_t check = -1;
};

struct FrameLines {
  int index = 0;  // into env.frames, or into the plans before the frames entered
  int width = 0;
  int out_delay = 0;
  std::vector<uint64_t> ts;
};

inline std::vector<Entry> entries_of(const std::vector<FrameLines>& frames) {
  std::vector<Entry> out;
  for (size_t f = 0; f < frames.size(); ++f) {
    const int prev_lines = f ? static_cast<int>(frames[f - 1].ts.size()) : 0;
    for (size_t y = 0; y < frames[f].ts.size(); ++y) {
      Entry e;
      e.frame = frames[f].index;
      e.line = static_cast<int>(y);
      e.width = frames[f].width;
      e.release = static_cast<int64_t>(frames[f].ts[y]) + frames[f].out_delay;
      e.deadline = e.release - lead_of(e.width);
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

inline std::vector<FrameLines> entered_lines(const Env& env) {
  std::vector<FrameLines> frames;
  for (size_t f = 0; f < env.frames.size(); ++f) {
    const InFrame& in = env.frames[f];
    if (in.epoch != env.epoch) {
      continue;
    }
    FrameLines fl;
    fl.index = static_cast<int>(f);
    fl.width = in.regs.width;
    fl.out_delay = in.out_delay;
    fl.ts = in.line_ts;
    frames.push_back(fl);
  }
  return frames;
}

// What one stream did against the window rule
struct Walk {
  std::vector<int> sent;  // record index per entry, -1 when dropped
  std::vector<bool> dropped;
  std::vector<int64_t> left;        // check that found the stream outside while it sent the entry
  std::vector<int64_t> dropped_at;  // check that dropped the entry
  std::vector<bool> missed;         // kept by the walk, but the stream went on to a later frame
  std::vector<int> outside;         // entries whose check found the stream outside
  std::vector<std::string> reason;  // per outside entry
  std::vector<int> close;           // entries whose check lies within kCheckSlack of a decision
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
// A stream that sends lines the walk dropped, or drops lines it sends,
// must not shift every later record onto the wrong frame. A record with
// tuser[0] therefore goes to a line 0 released by its first beat: the next
// line when it starts at its release time or right after the record
// before, else a later line 0 that is kept (the one released in that
// cycle, or the first), else the latest dropped one. The kept lines it
// passes count as missed. A record without tuser[0] follows the line of
// the record before, and one sent for a dropped line is kept as a stray.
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
    const bool close_done = any && last <= must && std::llabs(last_done - e.check) <= kCheckSlack;
    const bool close_start = out && taken < recs.size() &&
                             static_cast<int64_t>(recs[taken].present) - e.check <= kCheckSlack;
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

inline std::string entry_name(const Entry& e) {
  return "frame " + std::to_string(e.frame) + " line " + std::to_string(e.line);
}

struct Model {
  Env& env;
  std::map<int, csd::DepthFrame> frames;
  const csd::DepthLine* line(int f, int y) {
    if (f >= static_cast<int>(env.expected.size())) {
      return nullptr;
    }
    auto it = frames.find(f);
    if (it == frames.end()) {
      csd::Build build;
      build.w_max = kBuildW;
      build.h_max = kBuildH;
      build.d_max = kBuildD;
      build.lanes = kBuildLanes;
      try {
        it = frames.emplace(f, csd::depth_frame(build, env.frames[f].regs, env.expected[f],
                                                env.frames[f].ctl)).first;
      } catch (const std::exception& error) {
        env.fail("depth model refused frame %d: %s", f, error.what());
        return nullptr;
      }
    }
    return y < static_cast<int>(it->second.lines.size()) ? &it->second.lines[y] : nullptr;
  }
};

// Result of one stream, for the counters and the map
struct StreamResult {
  int dropped = 0;        // in frames of a hold
  int ready_dropped = 0;  // in frames where the sink was ready
  int late = 0;           // lines of frames with a block-row sent as late lines
  int lost_low = 0, lost_high = 0;  // lines finished with a zero tail
  std::set<std::pair<int, int>> whole;  // (frame, line) sent equal to the model
  std::set<int> frames_dropping;        // frames with a dropped or cut line
  std::map<int, int64_t> drop_check;    // frame -> check that dropped its first line
};

// Judges one stream's lines against the walk: timing, tuser and beats. A
// ready stream must never be outside its window.
inline StreamResult judge(Env& env, Model& model, const std::vector<Entry>& entries, const Walk& w,
                   const std::vector<EyeLineRec>& recs, int stream,
                   const std::set<int>& held_frames) {
  const char* name = stream == DS_DISP ? "disp" : "cmd";
  StreamResult res;
  const int wait_cycles = stream == DS_CMD ? 2 : 1;
  std::string text;
  for (int i : w.outside) {
    if (!held_frames.count(entries[i].frame)) {
      text += " " + std::to_string(entries[i].frame) + ":" + std::to_string(entries[i].line);
    }
  }
  if (!text.empty()) {
    env.fail("%s, whose sink was ready, was outside its window at the checks of%s", name,
             text.c_str());
  }
  for (size_t k = 0; k < w.outside.size(); ++k) {
    const Entry& e = entries[w.outside[k]];
    if (held_frames.count(e.frame)) {
      std::printf("  %s: outside at the check of %s at %lld: %s\n", name, entry_name(e).c_str(),
                  static_cast<long long>(e.check), w.reason[k].c_str());
    }
  }
  for (int i : w.close) {
    if (held_frames.count(entries[i].frame)) {
      std::printf("  %s: the check of %s lies within %lld cycles of the line end or start that "
                  "decides it, judged at the cycle\n",
                  name, entry_name(entries[i]).c_str(), static_cast<long long>(kCheckSlack));
    }
  }
  if (w.extra) {
    env.fail("%s sent %zu lines more than the window rule gives", name, w.extra);
  }
  std::map<int, int> stray_frames;
  for (const auto& [record, entry] : w.stray) {
    const Entry& e = entries[entry];
    if (stray_frames[e.frame]++ == 0) {
      env.fail("%s sent %s at cycle %llu, which the check at %lld drops", name,
               entry_name(e).c_str(), static_cast<unsigned long long>(recs[record].present),
               static_cast<long long>(w.dropped_at[entry]));
    }
  }
  for (const auto& [frame, lines] : stray_frames) {
    std::printf("  %s frame %d: %d lines sent that the window rule drops\n", name, frame, lines);
  }
  const EyeLineRec* previous = nullptr;
  int bad_time = 0, bad_beats = 0, bad_err = 0, bad_err_lines = 0, missing = 0, waited = 0;
  for (size_t i = 0; i < entries.size(); ++i) {
    const Entry& e = entries[i];
    if (w.dropped[i]) {
      if (held_frames.count(e.frame)) {
        ++res.dropped;
      } else {
        ++res.ready_dropped;
      }
      res.frames_dropping.insert(e.frame);
      if (!res.drop_check.count(e.frame)) {
        res.drop_check[e.frame] = w.dropped_at[i];
      }
      continue;
    }
    if (w.sent[i] < 0) {
      if (missing++ < kShown) {
        env.fail("%s %s was not sent, although the window rule keeps it%s", name,
                 entry_name(e).c_str(),
                 w.missed[i] ? " (the stream went on to a later frame)" : "");
      }
      continue;
    }
    const EyeLineRec& got = recs[w.sent[i]];
    const int64_t present = static_cast<int64_t>(got.present);
    int64_t earliest = e.release, latest = e.release;
    if (previous && static_cast<int64_t>(previous->done) + 1 > e.release) {
      earliest = static_cast<int64_t>(previous->done) + 1;
      latest = earliest + wait_cycles - 1;
    }
    if (earliest > e.release && waited++ < kShown) {
      std::printf("  %s %s waited: released at %lld, line before done at %lld, presented at %lld, "
                  "done at %llu\n",
                  name, entry_name(e).c_str(), static_cast<long long>(e.release),
                  static_cast<long long>(previous->done), static_cast<long long>(present),
                  static_cast<unsigned long long>(got.done));
    }
    if ((present < earliest || present > latest) && bad_time++ < kShown) {
      env.fail("%s %s presented at cycle %lld, expected %lld%s (release %lld)", name,
               entry_name(e).c_str(), static_cast<long long>(present),
               static_cast<long long>(earliest),
               latest > earliest ? (" to " + std::to_string(latest)).c_str() : "",
               static_cast<long long>(e.release));
    }
    previous = &got;
    if (got.sof != (e.line == 0)) {
      env.fail("%s %s: tuser[0] %d on its first beat", name, entry_name(e).c_str(),
               got.sof ? 1 : 0);
    }
    const csd::DepthLine* want = model.line(e.frame, e.line);
    if (!want) {
      env.fail("%s %s has no model line", name, entry_name(e).c_str());
      continue;
    }
    const std::vector<uint32_t>& beats = stream == DS_DISP ? want->disp : want->cmds;
    size_t same = 0;
    while (same < beats.size() && same < got.pix.size() && got.pix[same] == beats[same]) {
      ++same;
    }
    const bool equal = same == beats.size() && got.pix.size() == beats.size();
    const bool zero_tail = got.pix.size() == beats.size() &&
                           std::all_of(got.pix.begin() + static_cast<std::ptrdiff_t>(same),
                                       got.pix.end(), [](uint32_t b) { return b == 0; });
    const bool all_zero =
        std::all_of(got.pix.begin(), got.pix.end(), [](uint32_t b) { return b == 0; });
    const bool late_line = got.err && !equal && all_zero;
    if (equal) {
      res.whole.insert({e.frame, e.line});
    }
    if (w.left[i] >= 0 && zero_tail) {
      res.frames_dropping.insert(e.frame);
      if (held_frames.count(e.frame)) {
        res.lost_high += 1;
        res.lost_low += equal ? 0 : 1;
      }
      std::printf("  %s %s: finished after leaving the window at cycle %lld, beats 0-%zu as the "
                  "model%s\n",
                  name, entry_name(e).c_str(), static_cast<long long>(w.left[i]),
                  same ? same - 1 : 0, equal ? ", whole" : ", the rest zero");
    } else if (late_line) {
      ++res.late;
      if (bad_beats++ < kShown) {
        env.fail("%s %s left as a late line (every beat zero, tuser[1] set)", name,
                 entry_name(e).c_str());
      }
    } else if (!equal && bad_beats++ < kShown) {
      env.fail("%s %s: beat %zu is %x, expected %x", name, entry_name(e).c_str(), same,
               same < got.pix.size() ? got.pix[same] : 0u, same < beats.size() ? beats[same] : 0u);
    }
    if (got.err != want->err && !late_line && bad_err++ < kShown) {
      env.fail("%s %s: tuser[1] %d, expected %d", name, entry_name(e).c_str(), got.err ? 1 : 0,
               want->err ? 1 : 0);
    }
    bad_err_lines += got.err != want->err && !late_line;
  }

  if (res.ready_dropped) {
    env.fail("%s dropped %d lines of frames in which its sink was ready", name, res.ready_dropped);
  }

  // Per frame: lines sent and dropped
  for (size_t i = 0; i < entries.size();) {
    const int f = entries[i].frame;
    std::vector<int> sent, dropped;
    for (; i < entries.size() && entries[i].frame == f; ++i) {
      (w.dropped[i] ? dropped : sent).push_back(entries[i].line);
    }
    std::printf("  %s frame %d: sent %s, dropped %s\n", name, f,
                sent.empty() ? "none" : line_ranges(sent).c_str(),
                dropped.empty() ? "none" : line_ranges(dropped).c_str());
  }
  if (bad_time || bad_beats || bad_err_lines || missing) {
    std::printf("  %s: %d lines off their cycle, %d with other beats (%d of them late lines), %d "
                "with another tuser[1], %d missing\n",
                name, bad_time, bad_beats, res.late, bad_err_lines, missing);
  }
  return res;
}

// The run of one test

// A sink held low from one cycle to another, over the frames of one case
struct Hold {
  int stream = DS_CMD;
  uint64_t from = 0;
  uint64_t until = 0;
  std::set<int> frames;  // frames in which the stream may leave its window
};

struct Bench {
  int width = 64;
  std::vector<Shape> shapes;
  std::vector<int> plans;
  std::vector<FrameLines> planned;  // camera lines of every plan as planned
  std::vector<Hold> holds;
  uint32_t line_errors = 0;
  uint32_t late_lines = 0;
};

inline TestCfg cfg_of(int width, int period) {
  TestCfg cfg;
  cfg.width = width;
  cfg.height = kHeight;
  cfg.period = period;
  cfg.out_delay = 47 * period;
  cfg.gap_lines = kBlankLines;
  return cfg;
}

// Plans frames at the size and timing of env.cfg. A whole frame is
// followed by blank_lines idle line periods.
inline void plan_shapes(Env& env, Depth& depth, Bench& bench, const csd::Scene& scene,
                 const std::vector<Shape>& shapes, int blank_lines = kBlankLines) {
  const size_t images = scene.frames.size();
  for (size_t k = 0; k < shapes.size(); ++k) {
    const Shape& shape = shapes[k];
    const size_t f = bench.shapes.size();
    FramePlan plan;
    plan.image = &scene.frames[f % images];
    plan.truth = f % images < scene.truth.size() ? &scene.truth[f % images] : nullptr;
    if (shape.lines == 0) {
      plan.lines_sent = kHeight;
      plan.gap_lines = k + 1 == shapes.size() ? blank_lines : kBlankLines;
    } else {
      plan.lines_sent = shape.lines;
      plan.faults[shape.lines - 1] = {Fault::short_line, shape.pixels};
      plan.open_lines.insert(shape.lines - 1);
      plan.restart_after = shape.pixels;
      plan.late_lines_ok = shape.lines < 16;
      bench.line_errors += shape.lines < kHeight ? 3 : 2;
      bench.late_lines += shape.lines < 16 ? static_cast<uint32_t>(shape.lines) : 0;
    }
    const int index = env.plan_frame(plan);
    bench.shapes.push_back(shape);
    bench.plans.push_back(index);
    depth.frames_by_test.insert(index);
    FrameLines fl;
    fl.index = static_cast<int>(f);
    fl.width = env.cfg.width;
    fl.out_delay = env.cfg.out_delay;
    for (int y = 0; y < plan.lines_sent; ++y) {
      fl.ts.push_back(env.plans[index].start + static_cast<uint64_t>(y) * env.cfg.period);
    }
    bench.planned.push_back(fl);
    const std::string how = shape.lines ? "cut after " + std::to_string(shape.lines) +
                                              " lines by a tuser[0] after " +
                                              std::to_string(shape.pixels) + " pixels of the last"
                                        : "whole";
    std::printf("frame %zu: %d x %d %s, first line at cycle %llu\n", f, env.cfg.width, kHeight,
                how.c_str(), static_cast<unsigned long long>(env.plans[index].start));
  }
}

// Reset and registers, prior off, map on, both sinks ready until a hold.
// const_plane keeps a valid disparity on most pixels of every line, so a
// line sent late or zero shows in its beats.
inline const csd::Scene* start(Env& env, Depth& depth, int width, int period, const char* scene_name) {
  TestCfg cfg = cfg_of(width, period);
  env.cfg = cfg;
  env.reset_all(kResetCycles);
  const csd::Scene* scene = env.load_scene(scene_name, width, kHeight);
  if (!scene) {
    return nullptr;
  }
  cfg.regs = scene->regs;
  cfg.regs.prior_en = false;
  cfg.prior_en = false;
  env.program(cfg);
  depth.program_map(true, kMapBase0, kMapBase1);
  depth.write(REG_IRQ_ENABLE, kIrqMapDone);
  env.frames_may_end_early = true;
  env.per_frame_width = true;
  env.records_in_order = true;
  env.stall_checked[DS_DISP] = true;
  env.stall_checked[DS_CMD] = true;
  env.watchdog_extra_periods = 8 * (kHeight + kBlankLines);
  env.dram.max_latency = 200;
  env.sinks[DS_DISP].ready_always = false;
  env.sinks[DS_CMD].ready_always = false;
  env.sinks[DS_DISP].ready_percent = 100;
  env.sinks[DS_CMD].ready_percent = 100;
  return scene;
}

// Map lines as the walker handed them, in input order. The walker takes the
// lines of the disparity stream in order and skips the dropped ones, so each
// record goes to the next entry with its parity and line.
inline std::vector<int> map_entries(const Env& env, const Depth& depth,
                             const std::vector<Entry>& entries) {
  std::vector<int> of(depth.map_lines.size(), -1);
  size_t next = 0;
  for (size_t r = 0; r < depth.map_lines.size(); ++r) {
    const MapLineRec& rec = depth.map_lines[r];
    for (size_t i = next; i < entries.size(); ++i) {
      if (env.frames[entries[i].frame].parity == rec.parity && entries[i].line == rec.line) {
        of[r] = static_cast<int>(i);
        next = i + 1;
        break;
      }
    }
  }
  return of;
}

struct MapRead {
  uint64_t cycle = 0;
  bool map_done = false;
  std::vector<std::vector<uint8_t>> lines;
};

// A frame's map buffer and MAP_DONE, then MAP_DONE cleared
inline MapRead read_map(Env& env, int frame) {
  MapRead read;
  read.cycle = env.cycle;
  const InFrame& in = env.frames[frame];
  const uint64_t base = in.parity ? kMapBase1 : kMapBase0;
  for (size_t y = 0; y < in.line_ts.size(); ++y) {
    std::vector<uint8_t> bytes(2 * in.regs.width);
    const uint64_t addr = csd::map_line_addr(base, static_cast<int>(y), kBuildW);
    for (size_t i = 0; i < bytes.size(); ++i) {
      bytes[i] = env.dram.peek(addr + i);
    }
    read.lines.push_back(bytes);
  }
  const uint32_t status = env.apb_read(REG_IRQ_STATUS);
  read.map_done = (status & kIrqMapDone) != 0;
  if (read.map_done) {
    env.apb_write(REG_IRQ_STATUS, kIrqMapDone);
  }
  return read;
}

// Runs the bench under its holds and reads each frame's map kMapPeriods
// line periods after the release time of its last line
struct Action {
  uint64_t at = 0;
  std::function<void()> act;
};

inline void run(Env& env, const Bench& bench, std::map<int, MapRead>* maps,
         std::vector<Action> actions = {}) {
  const std::vector<FrameLines>& planned = bench.planned;
  std::stable_sort(actions.begin(), actions.end(),
                   [](const Action& a, const Action& b) { return a.at < b.at; });
  size_t next_action = 0;
  std::vector<std::pair<uint64_t, int>> reads;
  for (size_t f = 0; f < planned.size(); ++f) {
    const FrameLines& fl = planned[f];
    const uint64_t after = static_cast<uint64_t>(kMapPeriods) * env.cfg.period;
    reads.push_back({fl.ts.back() + fl.out_delay + after, static_cast<int>(f)});
  }
  std::sort(reads.begin(), reads.end());
  size_t r = 0;
  const uint64_t end = reads.back().first + 4ull * env.cfg.period;
  while (env.cycle < end && !env.stopped) {
    bool low[DS_COUNT] = {false, false};
    for (const Hold& hold : bench.holds) {
      low[hold.stream] = low[hold.stream] || (env.cycle >= hold.from && env.cycle < hold.until);
    }
    for (int s = 0; s < DS_COUNT; ++s) {
      env.sinks[s].ready_percent = low[s] ? 0 : 100;
    }
    if (next_action < actions.size() && env.cycle >= actions[next_action].at) {
      actions[next_action++].act();
      continue;
    }
    if (r < reads.size() && env.cycle >= reads[r].first) {
      const int f = reads[r++].second;
      if (f < static_cast<int>(env.frames.size())) {
        (*maps)[f] = read_map(env, f);
      }
      continue;
    }
    env.tick();
  }
}

// MAP_DONE and the map buffer of every frame. A whole frame raises MAP_DONE
// when the walker finished its last line before the disparity stream left
// its window, and a cut frame never does. Every disparity line sent equal
// to the model must be in the map unless a later frame of its parity has
// written that line before the read.
inline void check_maps(Env& env, const Depth& depth, Model& model, const std::vector<Entry>& entries,
                const StreamResult& disp, const std::map<int, MapRead>& maps) {
  const std::vector<int> of = map_entries(env, depth, entries);
  std::map<int, std::set<int>> walked;
  std::map<int, uint64_t> last_word;
  for (size_t r = 0; r < of.size(); ++r) {
    const MapLineRec& rec = depth.map_lines[r];
    if (of[r] < 0) {
      env.fail("map line %d of parity %d at cycle %llu matches no line in order", rec.line,
               rec.parity, static_cast<unsigned long long>(rec.first));
      continue;
    }
    const Entry& e = entries[of[r]];
    if (rec.words == e.width / 8 && rec.last) {
      walked[e.frame].insert(e.line);
      if (e.line == static_cast<int>(env.frames[e.frame].line_ts.size()) - 1) {
        last_word[e.frame] = rec.last;
      }
    }
  }
  for (const auto& [f, read] : maps) {
    const InFrame& in = env.frames[f];
    const bool whole_frame = static_cast<int>(in.line_ts.size()) == in.regs.height && !in.ctl.bad;
    bool want_done = whole_frame;
    if (whole_frame && disp.frames_dropping.count(f)) {
      const auto drop = disp.drop_check.find(f);
      const auto last = last_word.find(f);
      want_done = drop != disp.drop_check.end() && last != last_word.end() &&
                  static_cast<int64_t>(last->second) < drop->second;
    }
    int checked = 0, bad = 0, overwritten = 0;
    for (size_t y = 0; y < read.lines.size(); ++y) {
      if (!disp.whole.count({f, static_cast<int>(y)})) {
        continue;
      }
      bool later = false;
      for (size_t r = 0; r < of.size() && !later; ++r) {
        const MapLineRec& rec = depth.map_lines[r];
        later = of[r] >= 0 && entries[of[r]].frame > f && rec.parity == in.parity &&
                rec.line == static_cast<int>(y) && rec.first < read.cycle;
      }
      if (later) {
        ++overwritten;
        continue;
      }
      ++checked;
      const csd::DepthLine* want = model.line(f, static_cast<int>(y));
      if (want && read.lines[y] != csd::map_line_bytes(*want) && bad++ < kShown) {
        std::printf("  map frame %d line %zu differs from the disparity line sent\n", f, y);
      }
    }
    std::printf("  map frame %d (buffer %d): %zu of %zu lines walked whole, %d sent lines checked, "
                "%d differ, %d rewritten by a later frame before the read, MAP_DONE %d (%d "
                "expected)\n",
                f, in.parity, walked[f].size(), in.line_ts.size(), checked, bad, overwritten,
                read.map_done ? 1 : 0, want_done ? 1 : 0);
    if (bad) {
      env.fail("map frame %d: %d lines differ from the disparity lines sent", f, bad);
    }
    if (read.map_done != want_done) {
      env.fail("frame %d: MAP_DONE %d, expected %d", f, read.map_done ? 1 : 0, want_done ? 1 : 0);
    }
  }
}

// Overruns of the held streams only, the line errors and late lines of the
// cuts, nothing else
inline void check_counters(Env& env, const Bench& bench, const StreamResult results[DS_COUNT]) {
  int low = 0, high = 0;
  for (int s = 0; s < DS_COUNT; ++s) {
    low += results[s].dropped + results[s].lost_low;
    high += results[s].dropped + results[s].lost_high;
  }
  const uint32_t overrun = env.apb_read(REG_CNT_OVERRUN);
  const uint32_t line_err = env.apb_read(REG_CNT_LINE_ERR);
  const uint32_t late = env.apb_read(REG_CNT_LATE_LINE);
  const uint32_t late_prior = env.apb_read(REG_CNT_LATE_PRIOR);
  const uint32_t dram_err = env.apb_read(REG_CNT_DRAM_ERR);
  std::printf("counters: CNT_OVERRUN %u (%d to %d), CNT_LINE_ERR %u (%u), CNT_LATE_LINE %u (%u), "
              "CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u\n",
              overrun, low, high, line_err, bench.line_errors, late, bench.late_lines, late_prior,
              dram_err);
  if (overrun < static_cast<uint32_t>(low) || overrun > static_cast<uint32_t>(high)) {
    env.fail("CNT_OVERRUN reads %u, expected %d to %d", overrun, low, high);
  }
  if (line_err != bench.line_errors) {
    env.fail("CNT_LINE_ERR reads %u, expected %u", line_err, bench.line_errors);
  }
  if (late != bench.late_lines) {
    env.fail("CNT_LATE_LINE reads %u, expected %u", late, bench.late_lines);
  }
  if (late_prior || dram_err) {
    env.fail("CNT_LATE_PRIOR %u, CNT_DRAM_ERR %u, expected 0", late_prior, dram_err);
  }
}

// Both streams, the map and the counters
inline void check_all(Env& env, Depth& depth, const Bench& bench, const std::map<int, MapRead>& maps) {
  env.compare_frames();
  Model model{env, {}};
  const std::vector<Entry> entries = entries_of(entered_lines(env));
  StreamResult results[DS_COUNT];
  for (int s = 0; s < DS_COUNT; ++s) {
    std::set<int> held;
    for (const Hold& hold : bench.holds) {
      if (hold.stream == s) {
        held.insert(hold.frames.begin(), hold.frames.end());
      }
    }
    const std::vector<EyeLineRec>& recs = depth.sinks[s].lines;
    const Walk w = walk(entries, recs);
    std::printf("%s (%s):\n", depth.name(s),
                held.empty() ? "sink ready" : "sink held in some frames");
    results[s] = judge(env, model, entries, w, recs, s, held);
  }
  check_maps(env, depth, model, entries, results[DS_DISP], maps);
  check_counters(env, bench, results);
  depth.compare();
}

}  // namespace depth_window
}  // namespace tb
