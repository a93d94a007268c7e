// Helpers of the tests kept in files of their own: scenes of another
// configuration file, plusargs, register checks and the schedule report

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>

#include "csd_tb_extra.h"
#include "verilated.h"

namespace tb {

const csd::Scene* load_scene_config(Env& env, const std::string& config, const std::string& name,
                                    int width, int height) {
  std::system(("mkdir -p " + env.run_dir).c_str());
  const std::string size = std::to_string(width) + "x" + std::to_string(height);
  const std::string path = env.run_dir + "/" + name + "_" + size + ".scn";
  const std::string command = "python3 dv/tests/cases/scenes.py --config " + config + " --out " +
                              env.run_dir + " --size " + size + " " + name + " > /dev/null";
  if (std::system(command.c_str()) != 0) {
    env.fail("scene generator failed: %s", command.c_str());
    return nullptr;
  }
  auto scene = std::make_unique<csd::Scene>();
  std::string error;
  if (!csd::read_scene(path, scene.get(), &error)) {
    env.fail("cannot read scene %s: %s", path.c_str(), error.c_str());
    return nullptr;
  }
  if (scene->width != width || scene->height != height || scene->frames.empty()) {
    env.fail("scene %s is %dx%d, asked for %dx%d", name.c_str(), scene->width, scene->height,
             width, height);
    return nullptr;
  }
  env.scenes.push_back(std::move(scene));
  return env.scenes.back().get();
}

std::string plusarg(Env& env, const char* name, const std::string& fallback) {
  const std::string prefix = std::string("+") + name + "=";
  const std::string match = env.context->commandArgsPlusMatch((std::string(name) + "=").c_str());
  if (match.compare(0, prefix.size(), prefix) == 0) {
    return match.substr(prefix.size());
  }
  return fallback;
}

void check_exact_delay(Env& env) {
  // A waiting line comes in the cycle after the line before has left
  for (int eye = 0; eye < 2; ++eye) {
    int exact = 0, waited = 0, wrong = 0;
    const EyeLineRec* previous = nullptr;
    for (const EyeLineRec& line : env.sinks[eye].lines) {
      const EyeLineRec* before = previous;
      previous = &line;
      int index = -1;
      for (size_t f = 0; f < env.frames.size(); ++f) {
        if (env.frames[f].epoch == line.epoch && env.frames[f].ordinal == line.frame) {
          index = static_cast<int>(f);
        }
      }
      if (index < 0) {
        continue;
      }
      const InFrame& frame = env.frames[index];
      if (line.line >= static_cast<int>(frame.line_ts.size())) {
        continue;  // check_latency reports these
      }
      const int64_t due = static_cast<int64_t>(frame.line_ts[line.line]) + frame.out_delay;
      const int64_t present = static_cast<int64_t>(line.present);
      const int64_t left = before && before->epoch == line.epoch ? static_cast<int64_t>(before->done) : -1;
      if (present == due && left < due) {
        ++exact;
      } else if (left >= due - 1 && present == std::max(due, left + 1)) {
        ++waited;
      } else if (wrong++ < 4) {
        env.fail("eye%d frame %d line %d presented %+lld cycles from its release time, the line before "
                 "left %+lld cycles from it",
                 eye, index, line.line, static_cast<long long>(present - due),
                 static_cast<long long>(left < 0 ? 0 : left - due));
      }
    }
    std::printf("release times eye%d: %d lines exactly OUT_DELAY after their camera line, %d waited for "
                "the line before, %d otherwise\n",
                eye, exact, waited, wrong);
    if (wrong > 4) {
      env.fail("eye%d: %d lines presented off their release time", eye, wrong);
    }
    if (exact == 0) {
      env.fail("eye%d: no line presented at its release time", eye);
    }
  }
}

void expect_reg_value(Env& env, const char* name, uint32_t addr, uint32_t want) {
  bool slverr = false;
  const uint32_t got = env.apb_read(addr, &slverr);
  if (got != want || slverr) {
    env.fail("register %s (0x%03x) reads 0x%08x pslverr %d, expected 0x%08x", name, addr, got,
             slverr ? 1 : 0, want);
  }
}

// Row completion at the observation points against the schedule table of
// design.rst, in line periods after line 0 of the frame entered (its left
// timestamp). Each row's completion is its last beat. A table entry is an
// offset from the row's own line: global block-row g at 16g + 23, sparse rows
// 16g + 2, 6, 10, 14 at 16g + 26.5, 30, 33.5, 37, dense and fused row of
// line r at r + 37 (base path r + 38), line path y at y0 + 43 with y0 the
// first line of its interval. Printed is the largest offset seen per entry.
void report_schedule(Env& env, int period, ScheduleCount* count) {
  struct Entry {
    Stage stage;
    int cls;  // sparse rows: j & 3, otherwise 0
    const char* what;
    double table;
  };
  const Entry entries[] = {
      {ST_GRES, 0, "global block-row g done          16g +", 23},
      {ST_SPARSE, 0, "sparse row 16g + 2 (j = 4g)       16g +", 26.5},
      {ST_SPARSE, 1, "sparse row 16g + 6 (j = 4g + 1)   16g +", 30},
      {ST_SPARSE, 2, "sparse row 16g + 10 (j = 4g + 2)  16g +", 33.5},
      {ST_SPARSE, 3, "sparse row 16g + 14 (j = 4g + 3)  16g +", 37},
      {ST_DENSE, 0, "dense grid row of line r            r +", 37},
      {ST_FUSED, 0, "fused row of line r                 r +", 37},
      {ST_PATH, 0, "line path y, interval from y0      y0 +", 43},
  };
  // The line a row's table offset is counted from
  auto origin = [](Stage stage, int row) -> int {
    switch (stage) {
      case ST_GRES: return 16 * row;
      case ST_SPARSE: return 16 * (row >> 2);
      case ST_DENSE:
      case ST_FUSED: return 4 * row + 2;
      case ST_PATH: return row < 2 ? 2 : 4 * ((row - 2) >> 2) + 2;
      default: return 0;
    }
  };
  std::printf("schedule: row completion in line periods of %d cycles after line 0 entered, worst "
              "row of each frame against design.rst\n",
              period);
  for (const InFrame& frame : env.frames) {
    if (!frame.compare || frame.line_ts.empty()) {
      continue;
    }
    const uint64_t t0 = frame.line_ts[0];
    std::map<int, std::map<int, uint64_t>> done;  // stage -> row -> last beat
    for (int stage = 0; stage < ST_COUNT; ++stage) {
      for (const Tx& tx : env.stage_tx[stage]) {
        if (tx.last && env.frame_for(tx.parity, tx.cycle) == &frame) {
          uint64_t& at = done[stage][tx.row];
          at = std::max(at, tx.cycle);
        }
      }
    }
    for (const Entry& e : entries) {
      double worst = -1e9;
      int worst_row = -1, rows = 0, over = 0;
      for (const auto& row : done[e.stage]) {
        if (e.stage == ST_SPARSE && (row.first & 3) != e.cls) {
          continue;
        }
        const double offset =
            static_cast<double>(row.second - t0) / period - origin(e.stage, row.first);
        ++rows;
        over += offset > e.table ? 1 : 0;
        if (offset > worst) {
          worst = offset;
          worst_row = row.first;
        }
      }
      if (rows == 0) {
        std::printf("  frame %d.%d %s no rows seen\n", frame.epoch, frame.ordinal, e.what);
        continue;
      }
      if (count && e.stage == ST_SPARSE) {
        count->sparse_rows += rows;
        count->sparse_over += over;
        count->sparse_slack = std::min(count->sparse_slack, e.table - worst);
      }
      std::printf("  frame %d.%d %s %6.2f P worst (row %d, %d rows), table %5.1f, slack %+6.2f P%s\n",
                  frame.epoch, frame.ordinal, e.what, worst, worst_row, rows, e.table,
                  e.table - worst,
                  over ? (", OVER THE TABLE in " + std::to_string(over) + " rows").c_str() : "");
    }
  }
}

}  // namespace tb
