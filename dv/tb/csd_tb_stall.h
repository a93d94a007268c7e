// Check of the output streams under long backpressure against the rules of
// interface.rst (output backpressure), shared by both harnesses
#pragma once

#include <cstdint>
#include <functional>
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
};

// Checks every line the stream sent, and every frame it ended early, against
// the window rule. Records the lines that lost beats or were dropped in
// env.lost_lines and returns how many overruns the stream must have counted.
int check_stall(Env& env, const StallStream& stream, const ExpectedLine& expected);

// Error counters after the stalls: CNT_OVERRUN as counted, the others 0
void check_stall_counters(Env& env, int overruns);

}  // namespace tb
