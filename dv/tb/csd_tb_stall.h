// Check of the output streams under long backpressure against the rules of
// interface.rst (output backpressure), shared by both harnesses
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "csd_tb.h"

namespace tb {

// Model beats and tuser[1] of line y of input frame f; false when there are none
using ExpectedLine = std::function<bool(int f, int y, std::vector<uint32_t>* beats, bool* err)>;

struct StallStream {
  int stream = 0;  // index into Env::lost_lines and Env::stall_checked
  const char* name = "";
  const std::vector<EyeLineRec>* lines = nullptr;
  int lead = 0;            // cycles from a line's deadline to its release time
  int check_ahead = 0;     // cycles from the window check to the deadline, W + 64
  uint32_t lost_beat = 0;  // black on an eye, zero on a depth stream
  // A line that waited for the line before it starts up to this many cycles
  // after that line's last beat, 2 on the command stream (interface.rst)
  int wait_cycles = 1;
  // Judge a check even when a line ends or starts within a few cycles of it,
  // for tests that place an event at the check on purpose
  bool judge_close = false;
};

// Checks every line the stream sent, and every frame it ended early, against
// the window rule. Records the lines that lost beats or were dropped in
// env.lost_lines and returns how many overruns the stream must have counted.
int check_stall(Env& env, const StallStream& stream, const ExpectedLine& expected);

// Error counters after the stalls: CNT_OVERRUN as counted, the others 0
void check_stall_counters(Env& env, int overruns);

}  // namespace tb

namespace tb {

// What check_stall_exact found on one stream, for the counter checks
struct StallLoss {
  struct Dropped {
    uint64_t entered = 0;  // timestamp of the camera line
    int64_t counted_by = 0;  // its deadline, or the later check that dropped it
  };
  struct Lost {
    int64_t left = 0;    // check at which the stream left its window
    uint64_t done = 0;   // last beat of the line
    bool sure = false;   // false when the black or zero tail may be the line's own
  };
  std::vector<Dropped> dropped;
  std::vector<Lost> lost;
  std::vector<std::pair<int, int>> sent;  // (input frame index, line) in order
};

// Predicts from the window rule which lines of every input frame the stream
// sends, which it drops, and when each sent line must be presented, taking
// only the sink's acceptance of each line's last beat from the run. Checks
// every sent line against that and against the model.
StallLoss check_stall_exact(Env& env, const StallStream& stream, const ExpectedLine& expected);

// Sorted line numbers as ranges with the count, "13-63 (51)"
std::string line_ranges(const std::vector<int>& ys);

// CNT_OVERRUN read at a cycle of the run, judged once the losses are known
struct OverrunReading {
  const char* when = "";
  uint64_t cycle = 0;
  uint32_t value = 0;
};
OverrunReading read_overruns(Env& env, const char* when);
void check_overrun_readings(Env& env, const std::vector<OverrunReading>& readings,
                            const std::vector<StallLoss>& losses);

// Error counters at the end: CNT_OVERRUN from the losses, CNT_LINE_ERR and
// CNT_LATE_LINE as given, the others 0
void check_stall_counters(Env& env, const std::vector<StallLoss>& losses, uint32_t line_errors,
                          uint32_t late_lines = 0);

// IRQ_STATUS.FRAME_DONE and, with map_done 0 or 1, MAP_DONE, then both cleared
void expect_irq(Env& env, const char* when, bool frame_done, int map_done);

// Release time of line y of a planned frame, whose camera lines are never stalled
inline uint64_t release_of(const Env& env, int plan, int y) {
  return env.plans[plan].start + static_cast<uint64_t>(y) * env.cfg.period + env.cfg.out_delay;
}

// Actions at given cycles, taken in time order
struct StallStep {
  uint64_t at = 0;
  std::function<void()> act;
};
bool run_steps(Env& env, std::vector<StallStep> steps);

}  // namespace tb
