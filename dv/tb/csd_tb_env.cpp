// Harness agents: cameras, eye sinks, APB master, DRAM slave, records and watchdog

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <sys/stat.h>

#include "Vcsd_top.h"
#include "Vcsd_top__Dpi.h"
#include "csd_tb.h"
#include "verilated.h"

namespace tb {

Env* g_env = nullptr;

namespace {

constexpr int kMaxMessages = 40;
constexpr int kQuietCycles = 16;  // resets and synchronizers settle within this
constexpr int kReadyAfterRelease = 16;

// A domain's logic is reset a few cycles after its reset input falls, and a
// port may finish what it was doing until then. By the end of the shortest
// legal reset (8 cycles) every port must be blocked.
constexpr uint64_t kBlockedAfter = 8;

int sign_extend(uint32_t value, int bits) {
  const uint32_t mask = 1u << (bits - 1);
  value &= (1u << bits) - 1;
  return static_cast<int>((value ^ mask) - mask);
}

}  // namespace

// Cameras

void Cameras::queue_frame(Env& env, int plan_index, const FramePlan& plan, uint64_t start) {
  const int width = env.cfg.width;
  const csd::Frame& image = *plan.image;
  int renumber = 0;  // lines that pauses have split so far
  for (int line = 0; line < plan.lines_sent; ++line) {
    const int source = std::min(line, image.lines - 1);
    const auto pause = plan.pauses.find(line);
    for (int cam = 0; cam < 2; ++cam) {
      const auto& faults = cam == 1 && plan.cams_split ? plan.faults_right : plan.faults;
      const auto fault = faults.find(line);
      const int count = fault != faults.end() ? fault->second.second : width;
      const std::vector<uint32_t>& data = cam == 0 ? image.left : image.right;
      CamJob job;
      job.start = start + static_cast<uint64_t>(line) * env.cfg.period;
      if (cam == 1) {
        job.start = static_cast<uint64_t>(static_cast<int64_t>(job.start) + plan.skew);
      }
      job.sof = line == 0;
      job.plan = plan_index;
      job.line = line + renumber;
      job.pix.resize(count);
      job.open = plan.open_lines.count(line) > 0 || (cam == 0 && plan.open_left.count(line) > 0);
      for (int x = 0; x < count; ++x) {
        job.pix[x] = data[static_cast<size_t>(source) * width + std::min(x, width - 1)];
      }

      // A pause on both cameras in mid-line: csd_in takes the rest as a line
      // of its own, so the tail and every later line count one line on
      if (pause != plan.pauses.end() && pause->second.first > 0 && pause->second.first < count) {
        const int pixel = pause->second.first;
        CamJob tail = job;
        tail.sof = false;
        tail.line = job.line + 1;
        tail.start = job.start + static_cast<uint64_t>(pixel + pause->second.second);
        tail.pix.assign(job.pix.begin() + pixel, job.pix.end());
        job.pix.resize(pixel);
        job.open = true;
        jobs_[cam].push_back(std::move(job));
        jobs_[cam].push_back(std::move(tail));
        continue;
      }

      // A stalled right line goes out in two jobs, the second one later
      const auto stall = cam == 1 ? plan.right_stall.find(line) : plan.right_stall.end();
      if (stall != plan.right_stall.end() && stall->second.first > 0 && stall->second.first < count) {
        const int pixel = stall->second.first;
        CamJob tail = job;
        tail.sof = false;
        tail.start = job.start + static_cast<uint64_t>(pixel + stall->second.second);
        tail.pix.assign(job.pix.begin() + pixel, job.pix.end());
        job.pix.resize(pixel);
        job.open = true;
        jobs_[cam].push_back(std::move(job));
        jobs_[cam].push_back(std::move(tail));
        continue;
      }
      jobs_[cam].push_back(std::move(job));
    }
    if (pause != plan.pauses.end()) {
      ++renumber;
    }
  }
}

void Cameras::drive(Env& env) {
  for (int cam = 0; cam < 2; ++cam) {
    auto& jobs = jobs_[cam];
    while (!jobs.empty() && jobs.front().start + jobs.front().pix.size() <= env.cycle) {
      jobs.pop_front();
    }
    active_[cam] = false;
    cur_[cam] = nullptr;
    if (!jobs.empty() && jobs.front().start <= env.cycle) {
      const CamJob& job = jobs.front();
      const int index = static_cast<int>(env.cycle - job.start);
      active_[cam] = true;
      cur_[cam] = &job;
      index_[cam] = index;
      data_[cam] = job.pix[index];
      user_[cam] = job.sof && index == 0;
      last_[cam] = !job.open && index == static_cast<int>(job.pix.size()) - 1;
    }
  }
  Vcsd_top* dut = env.dut;
  dut->caml_tvalid = active_[0];
  dut->caml_tdata = active_[0] ? data_[0] : 0;
  dut->caml_tuser = active_[0] && user_[0];
  dut->caml_tlast = active_[0] && last_[0];
  dut->camr_tvalid = active_[1];
  dut->camr_tdata = active_[1] ? data_[1] : 0;
  dut->camr_tuser = active_[1] && user_[1];
  dut->camr_tlast = active_[1] && last_[1];
}

void Cameras::sample(Env& env) {
  if (env.quiet) {
    return;
  }
  const bool ready[2] = {env.dut->caml_tready != 0, env.dut->camr_tready != 0};
  const bool settled = !env.rst_low[0] && env.cycle > env.rst_edge[0] + kReadyAfterRelease;
  for (int cam = 0; cam < 2; ++cam) {
    if (!active_[cam]) {
      continue;
    }
    if (!ready[cam]) {
      ++lost;
      if (settled) {
        env.fail("camera %d stalled at line %d pixel %d: tready low outside reset", cam,
                 cur_[cam]->line, index_[cam]);
      }
      continue;
    }
    if (cam == 0 && index_[cam] == 0) {
      if (cur_[cam]->sof) {
        env.on_sof(cur_[cam]->plan, env.cycle);
      }
      env.on_line(cur_[cam]->plan, cur_[cam]->line, env.cycle);
    }
  }
  if (env.rst_low[0] && env.cycle >= env.rst_edge[0] + kBlockedAfter && (ready[0] || ready[1])) {
    env.fail("camera tready high while rst_n is asserted");
  }
}

// Eye sinks

void EyeSink::choose_ready() {
  ready_now = ready_always || static_cast<int>(rng() % 100) < ready_percent;
}

void EyeSink::cut() {
  in_line_ = false;
  epoch_ = -2;
}

void EyeSink::beat(Env& env, bool ready, uint32_t data, uint32_t user, bool last) {
  if (env.rst_low[0] && env.cycle >= env.rst_edge[0] + kBlockedAfter) {
    env.fail("eye%d tvalid high while rst_n is asserted", eye);
  }
  if (!in_line_) {
    cur_ = EyeLineRec();
    cur_.present = env.cycle;
    in_line_ = true;
  }
  if (!ready) {
    return;
  }
  ++beats;
  last_beat_cycle = env.cycle;
  ++env.progress;
  const bool sof = (user & 1) != 0;
  const bool err = (user & 2) != 0;
  if (cur_.pix.empty()) {
    cur_.sof = sof;
    cur_.err = err;
    cur_.err_now = err;
    if (sof) {
      if (epoch_ != env.epoch) {
        epoch_ = env.epoch;
        frame_ = -1;
      }
      ++frame_;
      line_ = 0;
    } else if (epoch_ != env.epoch) {
      env.fail("eye%d line without tuser[0] after rst_n", eye);
      frame_ = -1;
    }
    cur_.epoch = epoch_;
    cur_.frame = frame_;
    cur_.line = line_++;
  } else {
    if (err && !cur_.err_now && env.err_rise_ok[eye] && cur_.err_rise < 0) {
      cur_.err_rise = static_cast<int>(cur_.pix.size());
    } else if (err != cur_.err_now) {
      cur_.err_changed = true;
    }
    cur_.err_now = err;
    if (sof) {
      env.fail("eye%d tuser[0] in mid-line (frame %d line %d pixel %zu)", eye, cur_.frame,
               cur_.line, cur_.pix.size());
    }
  }
  cur_.pix.push_back(data & 0xFFFFFFu);
  const int width = env.per_frame_width ? env.frame_width(cur_.epoch, cur_.frame) : env.cfg.width;
  const bool too_long = static_cast<int>(cur_.pix.size()) >= 2 * width;
  if (last || too_long) {
    cur_.done = env.cycle;
    cur_.last_ok = last && static_cast<int>(cur_.pix.size()) == width;
    if (!cur_.last_ok) {
      env.fail("eye%d frame %d line %d has %zu pixels%s (W is %d)", eye, cur_.frame, cur_.line,
               cur_.pix.size(), last ? "" : " and no tlast", width);
    }
    if (cur_.err_changed) {
      env.fail("eye%d frame %d line %d: tuser[1] changes inside the line", eye, cur_.frame,
               cur_.line);
    }
    env.eye_count[eye][{cur_.epoch, cur_.frame}]++;
    lines.push_back(std::move(cur_));
    in_line_ = false;
  }
}

// DRAM slave

const char* write_order_name(WriteOrder order) {
  switch (order) {
    case WriteOrder::data_first: return "AWREADY after WVALID";
    case WriteOrder::data_whole: return "AWREADY after WLAST";
    case WriteOrder::address_first: return "WREADY after the AW handshake";
    default: return "AWREADY and WREADY independent";
  }
}

void Dram::reset() {
  aw_.clear();
  reads_[0].clear();
  reads_[1].clear();
  bresp_.clear();
  w_.clear();
  w_count_ = 0;
  aw_bursts_ = 0;
  w_bursts_ = 0;
  w_seen_ = false;
  write_stall_ = 0;
  rbusy_ = false;
  rbeat_ = 0;
  pair_read_at_ = 0;
  pair_write_at_ = 0;
  pair_write_now_ = false;
  prev_aw_wait_ = prev_w_wait_ = prev_ar_wait_ = false;
}

void Dram::answer_reads_by(uint64_t when) {
  for (auto& queue : reads_) {
    for (Burst& burst : queue) {
      burst.ready_at = std::min(burst.ready_at, when);
    }
  }
}

int Dram::prior_row(uint64_t addr, int* buffer) const {
  for (int b = 0; b < 2; ++b) {
    const uint64_t size = static_cast<uint64_t>(kPriorStride) * (kBuildH / 4);
    if (addr >= base[b] && addr < base[b] + size) {
      *buffer = b;
      return static_cast<int>((addr - base[b]) / kPriorStride);
    }
  }
  *buffer = -1;
  return -1;
}

uint8_t Dram::peek(uint64_t addr) const {
  const auto it = mem.find(addr & ~uint64_t{15});
  return it == mem.end() ? 0xFF : it->second[addr & 15];
}

void Dram::write_beat(const Burst& aw, int beat, const std::vector<uint8_t>& data, uint32_t strb) {
  const uint64_t addr = aw.addr + static_cast<uint64_t>(beat) * 16;
  auto& line = mem[addr];
  if (line.empty()) {
    line.assign(16, 0xFF);
  }
  for (int i = 0; i < 16; ++i) {
    if ((strb >> i) & 1) {
      line[i] = data[i];
    }
  }
}

void Dram::drive(Env& env) {
  Vcsd_top* dut = env.dut;
  const bool in_reset = env.rst_low[1];
  auto pick = [&]() { return ready_percent >= 100 || static_cast<int>(rng() % 100) < ready_percent; };
  aw_ready_ = !in_reset && pick() && !hold_aw;
  w_ready_ = !in_reset && pick() && !hold_w;

  // Write order. The beat on W belongs to W burst w_bursts_ and the address
  // on AW to burst aw_bursts_. WVALID is read as the last clock edge left it,
  // which is its value in this cycle for a master that drives it from a flop.
  if (order == WriteOrder::data_first) {
    const bool w_now = w_seen_ || dut->axi_wvalid;
    aw_ready_ = aw_ready_ && aw_bursts_ < w_bursts_ + (w_now ? 1 : 0);
  } else if (order == WriteOrder::data_whole) {
    aw_ready_ = aw_ready_ && aw_bursts_ < w_bursts_;
  } else if (order == WriteOrder::address_first) {
    w_ready_ = w_ready_ && aw_bursts_ > w_bursts_;
  }
  ar_ready_ = !in_reset && pick();
  dut->axi_awready = aw_ready_;
  dut->axi_wready = w_ready_;
  dut->axi_arready = ar_ready_;

  auto paired_write = [&](const Burst& burst) {
    return burst.resp != 0 && (!pair_write || pair_write(burst.addr));
  };
  const bool b_due = !in_reset && !bresp_.empty() && bresp_.front().ready_at <= env.cycle &&
                     bresp_.front().addr != hold_b_addr;
  const bool b_held = b_due && paired_write(bresp_.front()) &&
                      (pairs_left > 0 || pair_write_at_ != 0);

  if (!rbusy_ && !in_reset) {
    int chosen = -1;
    for (int id = 0; id < 2; ++id) {
      if (!reads_[id].empty() && reads_[id].front().ready_at <= env.cycle &&
          (chosen < 0 || reads_[id].front().ready_at < reads_[chosen].front().ready_at)) {
        chosen = id;
      }
    }

    // A paired read starts four cycles after both are due, at the earliest
    if (chosen >= 0 && reads_[chosen].front().resp != 0 && (pairs_left > 0 || pair_read_at_)) {
      if (!pair_read_at_ && !pair_write_at_ && b_held) {
        pair_read_at_ = env.cycle + 4;
        pair_write_at_ = pair_read_at_ + reads_[chosen].front().len + pair_offset;
        --pairs_left;
      }
      if (!pair_read_at_ || env.cycle < pair_read_at_) {
        chosen = -1;
      } else {
        pair_read_at_ = 0;
      }
    }
    if (chosen >= 0) {
      rcur_ = reads_[chosen].front();
      reads_[chosen].pop_front();
      rbusy_ = true;
      rbeat_ = 0;
    }
  }
  dut->axi_rvalid = rbusy_ && !in_reset;
  dut->axi_rid = rbusy_ ? rcur_.id : 0;
  dut->axi_rresp = rbusy_ ? rcur_.resp : 0;
  dut->axi_rlast = rbusy_ && rbeat_ == rcur_.len;

  const bool bvalid = b_due && (!b_held || (pair_write_at_ && env.cycle >= pair_write_at_));
  pair_write_now_ = bvalid && b_held;
  dut->axi_bvalid = bvalid;
  dut->axi_bid = bvalid ? bresp_.front().id : 0;
  dut->axi_bresp = bvalid ? bresp_.front().resp : 0;
  const uint64_t addr = rcur_.addr + static_cast<uint64_t>(rbeat_) * 16;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) {
      value |= static_cast<uint32_t>(rbusy_ ? peek(addr + word * 4 + byte) : 0) << (8 * byte);
    }
    dut->axi_rdata[word] = value;
  }
}

void Dram::sample(Env& env) {
  Vcsd_top* dut = env.dut;
  if (env.quiet) {
    return;
  }
  if (env.rst_low[1]) {
    if (env.cycle >= env.rst_edge[1] + kBlockedAfter &&
        (dut->axi_awvalid || dut->axi_wvalid || dut->axi_arvalid)) {
      env.fail("AXI valid high while aresetn is asserted");
    }
    return;
  }
  auto check_burst = [&](const char* channel, uint64_t addr, int len, int size, int burst) {
    if (size != 4) {
      env.fail("AXI %s: size %d, expected 4 (16 bytes)", channel, size);
    }
    if (burst != 1) {
      env.fail("AXI %s: burst type %d, expected INCR", channel, burst);
    }
    if (addr & 15) {
      env.fail("AXI %s: address 0x%llx not 16-byte aligned", channel,
               static_cast<unsigned long long>(addr));
    }
    if ((addr & 0xFFF) + static_cast<uint64_t>(len + 1) * 16 > 0x1000) {
      env.fail("AXI %s: burst at 0x%llx with %d beats crosses 4 KB", channel,
               static_cast<unsigned long long>(addr), len + 1);
    }
  };

  // Write address
  const std::vector<uint32_t> aw = {
      dut->axi_awid, static_cast<uint32_t>(dut->axi_awaddr), static_cast<uint32_t>(dut->axi_awaddr >> 32),
      dut->axi_awlen, dut->axi_awsize, dut->axi_awburst, dut->axi_awcache, dut->axi_awprot};
  if (prev_aw_wait_ && (!dut->axi_awvalid || aw != prev_aw_)) {
    env.fail("AXI AW changed or withdrawn before awready");
  }
  const bool aw_fire = dut->axi_awvalid && aw_ready_;
  if (aw_fire) {
    Burst b;
    b.addr = dut->axi_awaddr;
    b.len = dut->axi_awlen;
    b.id = dut->axi_awid;
    b.index = aw_bursts_++;
    check_burst("AW", b.addr, b.len, dut->axi_awsize, dut->axi_awburst);
    aw_.push_back(b);
    ++writes;
    ++env.progress;
  }
  prev_aw_wait_ = dut->axi_awvalid && !aw_ready_;
  prev_aw_ = aw;

  // Write data, which may lead its address. The n-th W burst, ended by
  // WLAST, carries the data of the n-th burst accepted on AW.
  std::vector<uint32_t> w = {dut->axi_wstrb, dut->axi_wlast};
  for (int word = 0; word < 4; ++word) {
    w.push_back(dut->axi_wdata[word]);
  }
  if (prev_w_wait_ && (!dut->axi_wvalid || w != prev_w_)) {
    env.fail("AXI W changed or withdrawn before wready");
  }
  const bool w_fire = dut->axi_wvalid && w_ready_;
  if (w_fire) {
    Beat beat;
    beat.data.resize(16);
    for (int i = 0; i < 16; ++i) {
      beat.data[i] = static_cast<uint8_t>(dut->axi_wdata[i / 4] >> (8 * (i % 4)));
    }
    beat.strb = dut->axi_wstrb;
    beat.last = dut->axi_wlast != 0;
    if (w_bursts_ >= aw_bursts_) {
      ++early_beats;
    }
    w_.push_back(std::move(beat));
    ++write_beats;
    if (dut->axi_wlast) {
      ++w_bursts_;
    }
  }
  if (w_fire && dut->axi_wlast) {
    w_seen_ = false;
  } else if (dut->axi_wvalid) {
    w_seen_ = true;
  }
  prev_w_wait_ = dut->axi_wvalid && !w_ready_;
  prev_w_ = w;
  pair_writes(env);
  if (aw_.empty() && w_.size() > 256) {
    env.fail("AXI W: %zu data beats without a write address", w_.size());
    w_.clear();
  }

  // Neither write channel may stall for good
  if (aw_fire || w_fire || !(dut->axi_awvalid || dut->axi_wvalid)) {
    write_stall_ = 0;
  } else if (++write_stall_ == write_stall_limit) {
    env.fail("AXI write channels stalled: no AW or W handshake for %llu cycles with AWVALID %d "
             "WVALID %d (slave %s; %llu bursts accepted on AW, %llu W bursts ended by WLAST)",
             static_cast<unsigned long long>(write_stall_limit), dut->axi_awvalid ? 1 : 0,
             dut->axi_wvalid ? 1 : 0, write_order_name(order),
             static_cast<unsigned long long>(aw_bursts_), static_cast<unsigned long long>(w_bursts_));
    env.stopped = true;
  }

  // Write response
  if (dut->axi_bvalid && dut->axi_bready) {
    const Burst& answered = bresp_.front();
    for (size_t i = 0; i < answered.beats.size(); ++i) {
      write_beat(answered, answered.beats[i].first, answered.beats[i].second, answered.strbs[i]);
    }
    answer_log.push_back({answered.addr, env.cycle});
    if (bresp_.front().resp != 0) {
      write_error_cycles.push_back(env.cycle);
      if (pair_write_now_) {
        pair_write_at_ = 0;
      }
    }
    bresp_.pop_front();
  }

  // Read address
  const std::vector<uint32_t> ar = {
      dut->axi_arid, static_cast<uint32_t>(dut->axi_araddr), static_cast<uint32_t>(dut->axi_araddr >> 32),
      dut->axi_arlen, dut->axi_arsize, dut->axi_arburst, dut->axi_arcache, dut->axi_arprot};
  if (prev_ar_wait_ && (!dut->axi_arvalid || ar != prev_ar_)) {
    env.fail("AXI AR changed or withdrawn before arready");
  }
  if (dut->axi_arvalid && ar_ready_) {
    Burst b;
    b.addr = dut->axi_araddr;
    b.len = dut->axi_arlen;
    b.id = dut->axi_arid & 1;
    check_burst("AR", b.addr, b.len, dut->axi_arsize, dut->axi_arburst);
    int buffer = -1;
    const int row = prior_row(b.addr, &buffer);
    uint64_t latency = min_latency + rng() % (max_latency - min_latency + 1);
    if (late_active && row >= 0 && late_rows.count(row)) {
      latency = late_delay;
    }
    if (error_active && row >= 0 && error_rows.count(row)) {
      b.resp = decerr_odd_rows && (row & 1) ? 3 : 2;
    }
    b.ready_at = env.cycle + latency;
    last_ar_addr = b.addr;
    last_ar_cycle = env.cycle;
    read_log.push_back({b.addr, env.cycle});
    auto& queue = reads_[b.id];
    if (!queue.empty()) {
      b.ready_at = std::max(b.ready_at, queue.back().ready_at);
    }
    queue.push_back(b);
    ++reads;
    ++env.progress;
  }
  prev_ar_wait_ = dut->axi_arvalid && !ar_ready_;
  prev_ar_ = ar;

  // Read data
  if (rbusy_ && dut->axi_rready) {
    ++read_beats;
    if (rbeat_ == rcur_.len) {
      if (rcur_.resp != 0) {
        read_error_cycles.push_back(env.cycle);
      }
      rbusy_ = false;
    } else {
      ++rbeat_;
    }
  }
}

// Pairs buffered W beats with the bursts accepted on AW, in order. A burst
// must have exactly AWLEN + 1 beats with WLAST on the last one only. Beats past
// the last are not written and the burst ends at the next WLAST.
void Dram::pair_writes(Env& env) {
  while (!aw_.empty() && !w_.empty()) {
    Burst& burst = aw_.front();
    const Beat beat = std::move(w_.front());
    w_.pop_front();
    const int index = w_count_;
    if (index <= burst.len && commit_at_response) {
      burst.beats.push_back({index, beat.data});
      burst.strbs.push_back(beat.strb);
    } else if (index <= burst.len) {
      write_beat(burst, index, beat.data, beat.strb);
    }
    if (beat.last && index < burst.len) {
      env.fail("AXI W: WLAST on beat %d of burst %llu at 0x%llx, which has AWLEN + 1 = %d beats", index,
               static_cast<unsigned long long>(burst.index), static_cast<unsigned long long>(burst.addr),
               burst.len + 1);
    } else if (!beat.last && index == burst.len) {
      env.fail("AXI W: no WLAST on beat %d of burst %llu at 0x%llx, its last (AWLEN + 1 = %d)", index,
               static_cast<unsigned long long>(burst.index), static_cast<unsigned long long>(burst.addr),
               burst.len + 1);
    }
    if (beat.last) {
      burst.resp = write_error_active ? 2 : 0;
      burst.ready_at = env.cycle + 2 + rng() % 16;
      if (write_latency > 0) {
        burst.ready_at += rng() % (write_latency + 1);
      }
      burst.ready_at += write_delay;
      bresp_.push_back(burst);
      aw_.pop_front();
      w_count_ = 0;
    } else {
      ++w_count_;
    }
  }
}

// Environment

Env::Env(VerilatedContext* context_in, uint64_t seed, const std::string& run_dir_in)
    : context(context_in), rng(seed), run_dir(run_dir_in) {
  g_env = this;
  dut = new Vcsd_top(context);
  sinks[0].eye = 0;
  sinks[1].eye = 1;
  sinks[0].rng.seed(seed * 3 + 1);
  sinks[1].rng.seed(seed * 3 + 2);
  dram.rng.seed(seed * 3 + 3);
  epoch_start.push_back(0);

  // +axi_write_order=NAME runs any test under that slave's write order
  const std::string order_arg = context->commandArgsPlusMatch("axi_write_order=");
  if (!order_arg.empty()) {
    const std::string order = order_arg.substr(order_arg.find('=') + 1);
    if (order == "data_first") {
      dram.order = WriteOrder::data_first;
    } else if (order == "data_whole") {
      dram.order = WriteOrder::data_whole;
    } else if (order == "address_first") {
      dram.order = WriteOrder::address_first;
    } else if (order != "free") {
      fail("+axi_write_order=%s: expected free, data_first, data_whole or address_first", order.c_str());
      stopped = true;
    }
    std::printf("DRAM slave write order: %s\n", write_order_name(dram.order));
  }
  reset_shadow();
  for (bool& low : rst_low) {
    low = true;
  }
  dut->clk = 0;
  dut->rst_n = 0;
  dut->aresetn = 0;
  dut->presetn = 0;
  dut->eval();
}

Env::~Env() {
  dut->final();
  delete dut;
  g_env = nullptr;
}

void Env::drive_inputs() {
  dut->rst_n = !rst_low[0];
  dut->aresetn = !rst_low[1];
  dut->presetn = !rst_low[2];
  cams.drive(*this);
  for (EyeSink& sink : sinks) {
    sink.choose_ready();
  }
#ifdef CSD_TB_DEPTH
  dut->disp_tready = sinks[0].ready_now;
  dut->cmd_tready = sinks[1].ready_now;
#else
  dut->eye0_tready = sinks[0].ready_now;
  dut->eye1_tready = sinks[1].ready_now;
#endif
  dut->psel = apb_psel;
  dut->penable = apb_penable;
  dut->pwrite = apb_pwrite;
  dut->paddr = apb_paddr;
  dut->pwdata = apb_pwdata;
  dut->pstrb = apb_pwrite ? apb_pstrb : 0;
  dut->pprot = apb_pprot;
  dram.drive(*this);
}

void Env::sample_outputs() {
  cams.sample(*this);
  apb_done = false;
  if (apb_psel && apb_penable) {
    if (dut->pready) {
      apb_done = true;
      apb_prdata = dut->prdata;
      apb_slverr = dut->pslverr;
    } else {
      ++apb_waits;
    }
  }
  dram.sample(*this);
}

void Env::tick() {
  drive_inputs();
  dut->clk = 0;
  dut->eval();
  context->timeInc(1);
  sample_outputs();
  dut->clk = 1;
  dut->eval();
  context->timeInc(1);
  ++cycle;
  if ((cycle & 63) == 0) {
    watchdog();
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !stopped; ++i) {
    tick();
  }
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t end = cycle + limit;
  while (!done()) {
    if (stopped) {
      return false;
    }
    if (cycle >= end) {
      fail("time limit of %llu cycles reached while waiting for %s",
           static_cast<unsigned long long>(limit), what.c_str());
      stopped = true;
      return false;
    }
    tick();
  }
  return true;
}

void Env::assert_rst(int which, bool low) {
  if (rst_low[which] == low) {
    return;
  }
  rst_low[which] = low;
  rst_edge[which] = cycle;
  if (which == 0 && low) {
    ++epoch;
    epoch_frames = 0;
    sinks[0].cut();
    sinks[1].cut();
  }
  if (which == 0 && !low) {
    epoch_start.push_back(cycle);
    records_from = cycle;
  }
  if (which == 1 && low) {
    dram.reset();
  }
  if (which == 2 && low) {
    reset_shadow();
    written.clear();
  }
}

// Register reset values
void Env::reset_shadow() {
  shadow = csd::Regs();
  shadow.width = kBuildW;
  shadow.height = kBuildH;
  shadow.dmax = kBuildD;
  shadow.mask_min = 1;
  shadow_out_delay = 151104;
}

void Env::reset_all(int cycles) {
  for (int which = 0; which < 3; ++which) {
    assert_rst(which, true);
  }
  run(cycles);
  for (int which = 0; which < 3; ++which) {
    assert_rst(which, false);
  }
  epoch = 0;
  epoch_start.assign(1, cycle);
  records_from = cycle;
  sinks[0].cut();
  sinks[1].cut();
  if (quiet) {
    // At power-up the reset inputs never had a falling edge, so the design
    // comes out of its random state only while they are held low.
    assertion_baseline = context->errorCount();
    quiet = false;
  }
  run(kQuietCycles);
}

// APB

void Env::apb_start(uint32_t addr, bool write, uint32_t data) {
  apb_psel = true;
  apb_penable = false;
  apb_pwrite = write;
  apb_paddr = addr;
  apb_pwdata = data;
}

static bool apb_finish(Env& env, uint32_t addr) {
  env.tick();
  env.apb_penable = true;
  env.apb_waits = 0;
  const bool early = env.cycle < env.rst_edge[2] + kQuietCycles;
  for (int i = 0; i < 64; ++i) {
    env.tick();
    if (env.apb_done) {
      env.apb_psel = false;
      env.apb_penable = false;
      if (env.apb_waits > 0 && !early) {
        env.fail("APB access to 0x%03x took %d wait states (pready is high in the access phase)",
                 addr, env.apb_waits);
      }
      return true;
    }
  }
  env.apb_psel = false;
  env.apb_penable = false;
  env.fail("APB access to 0x%03x got no pready within 64 cycles", addr);
  return false;
}

uint32_t Env::apb_read(uint32_t addr, bool* slverr) {
  apb_start(addr, false, 0);
  if (!apb_finish(*this, addr)) {
    return 0xDEADBEEF;
  }
  if (slverr) {
    *slverr = apb_slverr;
  }
  return apb_prdata;
}

bool Env::apb_write(uint32_t addr, uint32_t data) {
  apb_start(addr, true, data);
  // The shadow follows the intent even when the access failed, which has been
  // reported already, so that the model keeps the test's frame size.
  const bool ok = apb_finish(*this, addr);
  write_reg_shadow(addr, data);
  return ok && !apb_slverr;
}

void Env::write_reg_shadow(uint32_t addr, uint32_t data) {
  written[addr] = data;
  switch (addr) {
    case REG_CTRL: shadow.prior_en = data & 1; break;
    case REG_FRAME_W: shadow.width = data & kFrameWMask; break;
    case REG_FRAME_H: shadow.height = data & kFrameHMask; break;
    case REG_OFFSET: shadow.offset = sign_extend(data, 9); break;
    case REG_EYE_X: shadow.eye_x = sign_extend(data, 16); break;
    case REG_EYE_DIST: shadow.eye_dist = data & 0xFFFF; break;
    case REG_DMAX: shadow.dmax = data & 0xFF; break;
    case REG_ALPHA:
      shadow.alpha_g = data & 0xFF;
      shadow.alpha_l = (data >> 8) & 0xFF;
      break;
    case REG_TEX_THRESH: shadow.tex_thresh = data & 0x3FF; break;
    case REG_MASK_MIN: shadow.mask_min = data & 0xFFFF; break;
    case REG_MASK_MAX: shadow.mask_max = data & 0xFFFF; break;
    case REG_OUT_DELAY: shadow_out_delay = data & 0xFFFFFF; break;
    case REG_MARGIN:
      shadow.margin_g = data & 0xFFF;
      shadow.margin_l = (data >> 16) & 0xFFF;
      break;
    case REG_PRIOR_BASE0_LO:
      dram.base[0] = (dram.base[0] & ~uint64_t{0xFFFFFFFF}) | (data & ~0xFFFu);
      break;
    case REG_PRIOR_BASE0_HI:
      dram.base[0] = (dram.base[0] & 0xFFFFFFFF) | (static_cast<uint64_t>(data & 0xFF) << 32);
      break;
    case REG_PRIOR_BASE1_LO:
      dram.base[1] = (dram.base[1] & ~uint64_t{0xFFFFFFFF}) | (data & ~0xFFFu);
      break;
    case REG_PRIOR_BASE1_HI:
      dram.base[1] = (dram.base[1] & 0xFFFFFFFF) | (static_cast<uint64_t>(data & 0xFF) << 32);
      break;
    default: break;
  }
}

void Env::program(const TestCfg& test_cfg) {
  cfg = test_cfg;
  const csd::Regs& r = cfg.regs;
  apb_write(REG_FRAME_W, cfg.width);
  apb_write(REG_FRAME_H, cfg.height);
  apb_write(REG_OFFSET, static_cast<uint32_t>(r.offset) & 0x1FF);
  apb_write(REG_EYE_X, static_cast<uint32_t>(r.eye_x) & 0xFFFF);
  apb_write(REG_EYE_DIST, r.eye_dist);
  apb_write(REG_DMAX, r.dmax);
  apb_write(REG_ALPHA, (r.alpha_l << 8) | r.alpha_g);
  apb_write(REG_TEX_THRESH, r.tex_thresh);
  apb_write(REG_MASK_MIN, r.mask_min);
  apb_write(REG_MASK_MAX, r.mask_max);
  apb_write(REG_OUT_DELAY, cfg.out_delay);
  if (r.margin_g != csd::Regs().margin_g || r.margin_l != csd::Regs().margin_l) {
    apb_write(REG_MARGIN, (static_cast<uint32_t>(r.margin_l) << 16) | static_cast<uint32_t>(r.margin_g));
  }
  apb_write(REG_PRIOR_BASE0_LO, 0x10000000);
  apb_write(REG_PRIOR_BASE0_HI, 0x01);
  apb_write(REG_PRIOR_BASE1_LO, 0x20000000);
  apb_write(REG_PRIOR_BASE1_HI, 0x01);
  apb_write(REG_CTRL, cfg.prior_en ? 1 : 0);
}

// Scenes and frames

const csd::Scene* Env::load_scene(const std::string& name, int width, int height) {
  std::system(("mkdir -p " + run_dir).c_str());
  const std::string size = std::to_string(width) + "x" + std::to_string(height);
  const std::string path = run_dir + "/" + name + "_" + size + ".scn";
  const std::string command =
      "python3 dv/tests/cases/scenes.py --out " + run_dir + " --size " + size + " " + name;
  if (std::system(command.c_str()) != 0) {
    fail("scene generator failed: %s", command.c_str());
    return nullptr;
  }
  auto scene = std::make_unique<csd::Scene>();
  std::string error;
  if (!csd::read_scene(path, scene.get(), &error)) {
    fail("cannot read scene %s: %s", path.c_str(), error.c_str());
    return nullptr;
  }
  if (scene->width != width || scene->height != height || scene->frames.empty()) {
    fail("scene %s is %dx%d with %zu frames, asked for %dx%d", name.c_str(), scene->width,
         scene->height, scene->frames.size(), width, height);
    return nullptr;
  }
  scenes.push_back(std::move(scene));
  return scenes.back().get();
}

int Env::plan_frame(const FramePlan& plan_in) {
  FramePlan plan = plan_in;
  const int width = cfg.width;
  const int height = cfg.height;
  if (plan.lines_sent == 0) {
    plan.lines_sent = height;
  }
  if (next_line_slot < cycle + cfg.period) {
    next_line_slot = cycle + cfg.period;
  }
  plan.start = next_line_slot;
  if (plan.restart_after >= 0) {
    next_line_slot += static_cast<uint64_t>(plan.lines_sent - 1) * cfg.period + plan.restart_after;
  } else {
    next_line_slot += static_cast<uint64_t>(plan.lines_sent + plan.gap_lines) * cfg.period;
  }

  // What csd_in makes of the frame
  plan.repaired = *plan.image;
  plan.repaired.width = width;
  int kept = plan.lines_kept >= 0 ? std::min(plan.lines_kept, plan.lines_sent) : plan.lines_sent;
  int bad_line = -1;

  // A right camera stall of more than 64 cycles with more than 64 left pixels
  // still to come in the line overflows the left skid in mid-line. The line
  // keeps the pairs before the stall, is finished with black and is the
  // frame's last.
  for (const auto& [line, stall] : plan.right_stall) {
    if (line >= std::min(kept, height) || stall.second <= 64 || width - stall.first <= 64) {
      continue;
    }
    for (int x = stall.first; x < width; ++x) {
      plan.repaired.left[static_cast<size_t>(line) * width + x] = kBlack;
      plan.repaired.right[static_cast<size_t>(line) * width + x] = kBlack;
    }
    kept = line + 1;
    bad_line = line;
  }
  plan.repaired.lines = std::min(kept, height);
  for (const auto& fault : plan.faults) {
    const int line = fault.first;
    if (line >= height) {
      continue;
    }
    bad_line = bad_line < 0 ? line : std::min(bad_line, line);
    if (fault.second.first == Fault::short_line) {
      for (int x = fault.second.second; x < width; ++x) {
        plan.repaired.left[static_cast<size_t>(line) * width + x] = kBlack;
        if (!plan.cams_split) {
          plan.repaired.right[static_cast<size_t>(line) * width + x] = kBlack;
        }
      }
    }
  }
  for (const auto& fault : plan.faults_right) {  // the right camera's own
    const int line = fault.first;
    if (!plan.cams_split || line >= height) {
      continue;
    }
    bad_line = bad_line < 0 ? line : std::min(bad_line, line);
    if (fault.second.first == Fault::short_line) {
      for (int x = fault.second.second; x < width; ++x) {
        plan.repaired.right[static_cast<size_t>(line) * width + x] = kBlack;
      }
    }
  }
  if (kept != height) {
    const int line = std::min(kept, height);
    bad_line = bad_line < 0 ? line : std::min(bad_line, line);
  }
  plan.repaired.left.resize(static_cast<size_t>(plan.repaired.lines) * width);
  plan.repaired.right.resize(static_cast<size_t>(plan.repaired.lines) * width);
  plan.ctl.bad = bad_line >= 0;
  plan.ctl.bad_line = std::max(bad_line, 0);
  plan.ctl.late_prior_rows = plan.late_rows;
  plan.ctl.prior_write_failed = plan.prior_write_failed;
  if (plan.expect_lines < 0 && !plan.compare) {
    plan.expect_lines = -1;
  }
  plans.push_back(plan);
  const int index = static_cast<int>(plans.size()) - 1;
  cams.queue_frame(*this, index, plans.back(), plans.back().start);
  return index;
}

void Env::on_sof(int plan, uint64_t when) {
  // A skew past the skid overflows it before both cameras have started the
  // frame, and csd_in then drops that frame whole: no start of frame, no
  // lines, and the frame parity does not advance.
  if (std::abs(plans[plan].skew) > 64 || plans[plan].dropped) {
    ++progress;
    return;
  }
  InFrame frame;
  frame.plan = plan;
  frame.epoch = epoch;
  frame.ordinal = epoch_frames++;
  frame.parity = frame.ordinal & 1;
  frame.sof_cycle = when;
  frame.regs = shadow;
  frame.out_delay = shadow_out_delay;
  // A start of frame under presetn repeats the set of the frame before
  if (rst_low[2] && !frames.empty()) {
    frame.regs = frames.back().regs;
    frame.out_delay = frames.back().out_delay;
  }
  const FramePlan& p = plans[plan];
  frame.compare = p.compare;
  frame.late_lines_ok = p.late_lines_ok;
  frame.expect_lines = p.expect_lines;
  frame.ctl = p.ctl;
  frame.repaired = p.repaired;
  frame.truth = p.truth;
  frames.push_back(std::move(frame));
  ++progress;
}

void Env::on_line(int plan, int line, uint64_t when) {
  last_accept = when;
  ++progress;
  for (auto it = frames.rbegin(); it != frames.rend(); ++it) {
    if (it->plan == plan) {
      if (line == static_cast<int>(it->line_ts.size())) {
        it->line_ts.push_back(when);
      }
      return;
    }
  }
}

InFrame* Env::frame_for(int parity, uint64_t when) {
  int record_epoch = 0;
  for (size_t e = 0; e < epoch_start.size(); ++e) {
    if (epoch_start[e] <= when) {
      record_epoch = static_cast<int>(e);
    }
  }
  for (auto it = frames.rbegin(); it != frames.rend(); ++it) {
    if (it->epoch == record_epoch && it->parity == parity && it->sof_cycle <= when) {
      return &*it;
    }
  }
  return nullptr;
}

// Eye lines a frame must produce on each eye: the test's figure, or every
// complete line of a compared frame
int Env::lines_wanted(const InFrame& frame) const {
  if (frame.expect_lines >= 0) {
    return frame.expect_lines;
  }
  return frame.compare ? frame.repaired.lines : 0;
}

uint64_t Env::watchdog_limit() const {
  return static_cast<uint64_t>(80 + watchdog_extra_periods) * cfg.period +
         4 * static_cast<uint64_t>(cfg.width);
}

int Env::frame_width(int frame_epoch, int ordinal) const {
  for (const InFrame& frame : frames) {
    if (frame.epoch == frame_epoch && frame.ordinal == ordinal) {
      return frame.regs.width;
    }
  }
  return cfg.width;
}

// Every wanted line of the frame has left on the stream, or the stream has
// ended the frame early and gone on to a later one
bool Env::frame_out(int stream, const InFrame& frame) const {
  const auto it = eye_count[stream].find({frame.epoch, frame.ordinal});
  const int got = it == eye_count[stream].end() ? 0 : it->second;
  if (got >= lines_wanted(frame)) {
    return true;
  }
  if (!frames_may_end_early) {
    return false;
  }
  for (const auto& [key, lines] : eye_count[stream]) {
    if (key.first == frame.epoch && key.second > frame.ordinal && lines > 0) {
      return true;
    }
  }
  return false;
}

// A line that has not left 80 line periods after its camera line means the
// pipeline has stopped making progress.
void Env::watchdog() {
  if (stopped) {
    return;
  }
  for (int eye = 0; eye < 2; ++eye) {
    for (const InFrame& frame : frames) {
      if (frame.epoch != epoch) {
        continue;
      }
      const int want = lines_wanted(frame);
      const auto it = eye_count[eye].find({frame.epoch, frame.ordinal});
      const int got = it == eye_count[eye].end() ? 0 : it->second;
      if (frame_out(eye, frame) || got >= static_cast<int>(frame.line_ts.size())) {
        continue;
      }
      if (cycle > frame.line_ts[got] + watchdog_limit()) {
        fail("watchdog: %s line %d of frame %d not out %llu cycles after its camera line "
             "(%d of %d lines out)",
             out_name[eye], got, frame.ordinal, static_cast<unsigned long long>(cycle - frame.line_ts[got]),
             got, want);
        stopped = true;
        return;
      }
      break;
    }
  }
}

bool Env::stream(uint64_t extra_limit) {
  const uint64_t limit = next_line_slot > cycle ? next_line_slot - cycle + extra_limit : extra_limit;
  return run_until(
      [&]() {
        if (!cams.idle()) {
          return false;
        }
        if (cycle < last_accept + static_cast<uint64_t>(shadow_out_delay) + 2ull * cfg.period) {
          return false;
        }
        for (int eye = 0; eye < 2; ++eye) {
          for (const InFrame& frame : frames) {
            if (frame.epoch != epoch) {
              continue;
            }
            if (!frame_out(eye, frame)) {
              return false;
            }
          }
        }
        return true;
      },
      limit, "the frames to stream through");
}

void Env::fail(const char* fmt, ...) {
  ++errors;
  if (errors > kMaxMessages) {
    return;
  }
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text);
  if (errors == kMaxMessages) {
    std::printf("ERROR further errors are counted but not printed\n");
  }
}

void Env::note(const char* fmt, ...) {
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("%s\n", text);
}

}  // namespace tb

// DPI from csd_tb_mon

namespace {

void record(tb::Stage stage, int frame, int row, int col, int last, std::vector<int64_t> val) {
  tb::Env* env = tb::g_env;
  if (!env || env->quiet || env->cycle < env->records_from || env->rst_low[0]) {
    return;
  }
  tb::Tx tx;
  tx.cycle = env->cycle;
  tx.parity = frame & 1;
  tx.row = row;
  tx.col = col;
  tx.last = last != 0;
  tx.val = std::move(val);
  env->stage_tx[stage].push_back(std::move(tx));
  ++env->progress;
}

}  // namespace

void csd_tb_peak(int frame, int brow, int block, int last, int mask_on, int textured, int search,
                 int row, int col) {
  record(tb::ST_PEAK, frame, brow, block, last, {mask_on, textured, search, row, col});
}

void csd_tb_gres(int frame, int brow, int block, int last, int lr_kept, int lr_k, int rl_kept,
                 int rl_k, int amb) {
  record(tb::ST_GRES, frame, brow, block, last, {lr_kept, lr_k, rl_kept, rl_k, amb});
}

void csd_tb_sparse(int frame, int row, int col, int last, int lr_kept, int lr_d, int rl_kept,
                   int rl_d) {
  record(tb::ST_SPARSE, frame, row, col, last, {lr_kept, lr_d, rl_kept, rl_d});
}

void csd_tb_dense(int frame, int row, int col, int last, int none, int lr_valid, int lr_d,
                  int rl_valid, int rl_d) {
  record(tb::ST_DENSE, frame, row, col, last, {none, lr_valid, lr_d, rl_valid, rl_d});
}

void csd_tb_fused(int frame, int row, int x, int last, int r, int flag) {
  record(tb::ST_FUSED, frame, row, x, last, {r, flag});
}

void csd_tb_path(int frame, int line, int index, int last, int cmds) {
  record(tb::ST_PATH, frame, line, index, last, {static_cast<int64_t>(static_cast<uint32_t>(cmds))});
}

void csd_tb_error(const char* message) {
  if (tb::g_env && !tb::g_env->quiet) {
    tb::g_env->fail("assertion: %s", message);
  }
}

void csd_tb_eye(int eye, int ready, int data, int user, int last) {
  tb::Env* env = tb::g_env;
  if (!env || env->quiet || eye < 0 || eye > 1) {
    return;
  }
  env->sinks[eye].beat(*env, ready != 0, static_cast<uint32_t>(data), static_cast<uint32_t>(user),
                       last != 0);
}
