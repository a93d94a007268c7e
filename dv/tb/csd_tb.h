// Top-level harness of csd_top: agents, records and checks
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "csd_model.h"
#include "csd_scene.h"

class Vcsd_top;
class VerilatedContext;

namespace tb {

constexpr uint32_t kBlack = (512u << 10) | 64u;
#ifdef CSD_TB_FULL
// Shipped full-size build (tb-full in dv/tb/tb.mk)
constexpr int kBuildW = 1920;
constexpr int kBuildH = 1440;
constexpr int kBuildD = 255;
constexpr int kBuildLanes = 8;
constexpr int kPriorStride = 1024;
#elif defined(CSD_TB_LAYOUT)
// Layout build (tb-layout and tb-depth-layout in dv/tb/tb.mk)
constexpr int kBuildW = 640;
constexpr int kBuildH = 480;
constexpr int kBuildD = 63;
constexpr int kBuildLanes = 2;
constexpr int kPriorStride = 512;
#else
constexpr int kBuildW = 256;
constexpr int kBuildH = 128;
constexpr int kBuildD = 63;
constexpr int kBuildLanes = 4;
constexpr int kPriorStride = 128;
#endif
// FRAME_W and FRAME_H register fields: XW and LINE_W of csd_pkg
constexpr int bits_for(int value) { return value ? 1 + bits_for(value >> 1) : 0; }
constexpr uint32_t kFrameWMask = (1u << bits_for(kBuildW)) - 1;
constexpr uint32_t kFrameHMask = (1u << bits_for(kBuildH)) - 1;

// Register addresses
enum Reg : uint32_t {
  REG_ID = 0x000,
  REG_CTRL = 0x004,
  REG_STATUS = 0x008,
  REG_FRAME_W = 0x010,
  REG_FRAME_H = 0x014,
  REG_OFFSET = 0x018,
  REG_EYE_X = 0x01C,
  REG_EYE_DIST = 0x020,
  REG_DMAX = 0x024,
  REG_ALPHA = 0x028,
  REG_TEX_THRESH = 0x02C,
  REG_MASK_MIN = 0x030,
  REG_MASK_MAX = 0x034,
  REG_OUT_DELAY = 0x038,
  REG_MARGIN = 0x03C,
  REG_PRIOR_BASE0_LO = 0x040,
  REG_PRIOR_BASE0_HI = 0x044,
  REG_PRIOR_BASE1_LO = 0x048,
  REG_PRIOR_BASE1_HI = 0x04C,
  REG_MAP_BASE0_LO = 0x050,
  REG_MAP_BASE1_HI = 0x05C,
  REG_LINE_PERIOD = 0x060,
  REG_OUT_DELAY_MAX = 0x064,
  REG_FRAME_COUNT = 0x068,
  REG_IRQ_STATUS = 0x080,
  REG_IRQ_ENABLE = 0x084,
  REG_CNT_OVERRUN = 0x0A0,
  REG_CNT_LINE_ERR = 0x0A4,
  REG_CNT_LATE_PRIOR = 0x0A8,
  REG_CNT_LATE_LINE = 0x0AC,
  REG_CNT_DRAM_ERR = 0x0B0,
  REG_STAT_G_SEARCH = 0x0C0,
  REG_STAT_TEXTURED = 0x0D8,
};

// Faults a camera can put into one line or frame
enum class Fault { none, short_line, long_line };

struct FramePlan {
  const csd::Frame* image = nullptr;  // lines x width of both cameras
  int lines_sent = 0;                 // below H for missing lines, above for extra
  std::map<int, std::pair<Fault, int>> faults;  // line -> fault and pixel count, both cameras
  std::map<int, std::pair<Fault, int>> faults_right;  // the right camera's, with cams_split
  bool cams_split = false;            // faults then holds the left camera's only
  std::map<int, std::pair<int, int>> right_stall;  // line -> pixel and cycles the right camera stops there
  int lines_kept = -1;                // lines of a frame that csd_in closes itself, -1 for all sent
  std::set<int> open_lines;           // lines whose last pixel has no tlast, on both cameras
  std::set<int> open_left;            // lines whose last left pixel has no tlast
  std::map<int, std::pair<int, int>> pauses;  // line -> pixel and cycles both cameras stop there
  bool dropped = false;               // csd_in drops the frame whole, so it never starts
  int skew = 0;                       // right camera start minus left, in cycles
  int gap_lines = 0;                  // idle line periods after the frame
  int restart_after = -1;             // cycles from the last line's start to the next frame's, -1 for gap_lines
  bool compare = true;                // compare every stage with the model
  int expect_lines = -1;              // eye lines per eye, -1 to take the model's count
  const csd::Truth* truth = nullptr;
  bool late_lines_ok = false;         // eye lines may leave black as late lines
  std::set<int> late_rows;            // prior rows the DRAM answers late or with an error
  bool prior_write_failed = false;

  // Filled by plan_frame
  uint64_t start = 0;
  csd::Frame repaired;
  csd::FrameCtl ctl;
};

// One line of one camera
struct CamJob {
  uint64_t start = 0;
  std::vector<uint32_t> pix;
  bool sof = false;
  int plan = -1;  // index of the frame plan
  int line = 0;
  bool open = false;  // the line goes on in the next job, so its last pixel has no tlast
};

// Input frame as the harness saw it accepted
struct InFrame {
  int plan = -1;
  int epoch = 0;
  int ordinal = 0;  // within the epoch
  int parity = 0;
  uint64_t sof_cycle = 0;
  csd::Regs regs;
  int out_delay = 0;
  std::vector<uint64_t> line_ts;  // accept cycle of each line's first left pixel
  int expect_lines = -1;          // eye lines per eye, -1 when not predictable
  bool compare = false;           // bit-exact comparison with the model
  bool late_lines_ok = false;
  csd::FrameCtl ctl;
  csd::Frame repaired;
  const csd::Truth* truth = nullptr;
};

// Stage transaction in one common shape
struct Tx {
  uint64_t cycle = 0;
  int parity = 0;
  int row = 0;
  int col = 0;
  bool last = false;
  std::vector<int64_t> val;
};

enum Stage { ST_PEAK, ST_GRES, ST_SPARSE, ST_DENSE, ST_FUSED, ST_PATH, ST_COUNT };

struct EyeLineRec {
  int epoch = 0;
  int frame = -1;  // eye frame ordinal within the epoch
  int line = 0;
  uint64_t present = 0;  // first cycle tvalid was high for the first pixel
  uint64_t done = 0;
  bool sof = false;
  bool err = false;
  bool err_changed = false;
  bool err_now = false;
  int err_rise = -1;  // pixel at which tuser[1] rose inside the line, when allowed
  bool last_ok = true;
  std::vector<uint32_t> pix;
};

class Env;

// Camera pair, never stalled: a pixel that meets tready low is lost
class Cameras {
 public:
  void queue_frame(Env& env, int plan_index, const FramePlan& plan, uint64_t start);
  // A line outside every frame plan, queued behind the lines already queued
  void queue_line(int cam, const CamJob& job) { jobs_[cam].push_back(job); }
  void drive(Env& env);
  void sample(Env& env);
  bool idle() const { return jobs_[0].empty() && jobs_[1].empty(); }
  uint64_t lost = 0;

 private:
  std::deque<CamJob> jobs_[2];
  bool active_[2] = {false, false};
  uint32_t data_[2] = {0, 0};
  bool user_[2] = {false, false};
  bool last_[2] = {false, false};
  const CamJob* cur_[2] = {nullptr, nullptr};
  int index_[2] = {0, 0};
};

// Eye sink with its own tready policy
class EyeSink {
 public:
  int eye = 0;
  bool ready_always = true;
  int ready_percent = 100;
  std::mt19937_64 rng;
  std::vector<EyeLineRec> lines;
  uint64_t beats = 0;
  uint64_t last_beat_cycle = 0;
  bool ready_now = true;

  void choose_ready();
  void beat(Env& env, bool ready, uint32_t data, uint32_t user, bool last);
  void cut();  // rst_n: drop a partial line

 private:
  bool in_line_ = false;
  bool presented_ = false;
  EyeLineRec cur_;
  int frame_ = -1;
  int line_ = 0;
  int epoch_ = -1;
};

// Order the DRAM slave imposes between a write burst's address and its data.
// AXI4 lets a slave wait for WVALID before AWREADY, or for the AW handshake
// before WREADY, and the master must work with either.
enum class WriteOrder {
  free,           // AWREADY and WREADY each on their own
  data_first,     // AWREADY only once WVALID of that burst has been seen
  data_whole,     // AWREADY only after that burst's WLAST handshake
  address_first,  // WREADY only after that burst's AW handshake
};
const char* write_order_name(WriteOrder order);

// AXI4 DRAM slave with protocol checks on the master
class Dram {
 public:
  int max_latency = 1700;
  int min_latency = 1;
  int ready_percent = 100;
  int write_latency = 0;  // extra cycles before a write response, at most
  int write_delay = 0;    // cycles added to every write response
  bool commit_at_response = false;  // a burst reaches memory with its write response
  bool hold_aw = false;  // awready low, on top of ready_percent
  bool hold_w = false;   // wready low, on top of ready_percent
  WriteOrder order = WriteOrder::free;
  // Cycles with AWVALID or WVALID high and no AW or W handshake before the
  // test stops, longer than any hold a test applies
  uint64_t write_stall_limit = 16384;
  std::mt19937_64 rng;
  std::set<int> late_rows;  // prior rows answered late while late_active
  bool late_active = false;
  int late_delay = 40000;
  std::set<int> error_rows;  // prior rows answered with SLVERR while error_active
  bool error_active = false;
  bool write_error_active = false;
  bool decerr_odd_rows = false;  // DECERR instead of SLVERR for the odd error rows
  // Error write responses placed against error reads. While pairs_left is
  // above 0, a read answered with an error waits until such a response is
  // due, and the two are then given so that the response comes pair_offset
  // cycles after the read's last beat. pair_write picks the responses by burst
  // address, all of them when empty.
  int pairs_left = 0;
  int pair_offset = 0;
  std::function<bool(uint64_t)> pair_write;
  std::vector<uint64_t> read_error_cycles;   // last beat of each read answered with an error
  std::vector<uint64_t> write_error_cycles;  // each write response with an error
  uint64_t base[2] = {0, 0};
  // BVALID stays low while the next response is that of the burst at this address
  uint64_t hold_b_addr = ~uint64_t{0};
  // Address and cycle of every AR handshake and every write response
  std::vector<std::pair<uint64_t, uint64_t>> read_log, answer_log;
  uint64_t last_ar_addr = 0;  // address and cycle of the last AR handshake
  uint64_t last_ar_cycle = 0;
  uint64_t last_b_addr = 0;  // burst address and cycle of the last B handshake
  uint64_t last_b_cycle = 0;

  uint64_t reads = 0, writes = 0, read_beats = 0, write_beats = 0;
  uint64_t early_beats = 0;  // W beats accepted before their burst's AW
  std::map<uint64_t, std::vector<uint8_t>> mem;  // 16-byte lines

  void drive(Env& env);
  void sample(Env& env);
  void reset();  // aresetn: everything outstanding is dropped
  bool idle() const {
    return aw_.empty() && w_.empty() && bresp_.empty() && reads_[0].empty() && reads_[1].empty() && !rbusy_;
  }
  int prior_row(uint64_t addr, int* buffer) const;
  uint8_t peek(uint64_t addr) const;
  bool response_next(uint64_t addr) const { return !bresp_.empty() && bresp_.front().addr == addr; }
  // The next response is that of the burst at addr, and the slave may give it in this cycle
  bool response_due(uint64_t addr, uint64_t cycle) const {
    return response_next(addr) && bresp_.front().ready_at <= cycle;
  }
  // Every queued read answered from this cycle on at the latest, in order
  void answer_reads_by(uint64_t when);

 private:
  struct Burst {
    uint64_t addr = 0;
    int len = 0;
    int id = 0;
    uint64_t ready_at = 0;
    int resp = 0;
    uint64_t index = 0;  // AW handshakes before this one since the reset
    std::vector<std::pair<int, std::vector<uint8_t>>> beats;  // held for commit_at_response
    std::vector<uint32_t> strbs;
  };
  struct Beat {
    std::vector<uint8_t> data;
    uint32_t strb = 0;
    bool last = false;
  };
  std::deque<Burst> aw_;     // accepted on AW, data not complete
  std::deque<Beat> w_;       // accepted on W, not yet paired with an address
  std::deque<Burst> reads_[2];
  std::deque<Burst> bresp_;
  int w_count_ = 0;          // beats paired so far with the head of aw_
  uint64_t aw_bursts_ = 0;   // AW handshakes since the reset
  uint64_t w_bursts_ = 0;    // W bursts ended by WLAST since the reset
  bool w_seen_ = false;      // WVALID seen for W burst w_bursts_
  uint64_t write_stall_ = 0;
  Burst rcur_;
  bool rbusy_ = false;
  int rbeat_ = 0;
  uint64_t pair_read_at_ = 0;   // start of the paired read, 0 when none is placed
  uint64_t pair_write_at_ = 0;  // its write response
  bool pair_write_now_ = false;  // the paired response is on B in this cycle
  bool aw_ready_ = true, w_ready_ = true, ar_ready_ = true;
  bool prev_aw_wait_ = false, prev_w_wait_ = false, prev_ar_wait_ = false;
  std::vector<uint32_t> prev_aw_, prev_w_, prev_ar_;
  void write_beat(const Burst& aw, int beat, const std::vector<uint8_t>& data, uint32_t strb);
  void pair_writes(Env& env);
};

struct TestCfg {
  int width = 128;
  int height = 64;
  int period = 512;
  int out_delay = 48 * 512;
  int gap_lines = 56;
  csd::Regs regs;
  bool prior_en = false;
  bool program = true;  // program the registers over APB at the start
};

class Env {
 public:
  Env(VerilatedContext* context, uint64_t seed, const std::string& run_dir);
  ~Env();

  // Time
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  // Resets, held for the given number of cycles
  void assert_rst(int which, bool low);
  void reset_all(int cycles);

  // APB
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data);
  void apb_start(uint32_t addr, bool write, uint32_t data);
  void program(const TestCfg& cfg);
  void write_reg_shadow(uint32_t addr, uint32_t data);
  void reset_shadow();

  // Scenes and frames
  const csd::Scene* load_scene(const std::string& name, int width, int height);
  int plan_frame(const FramePlan& plan);
  bool stream(uint64_t extra_limit);

  // Results
  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  int finish(const char* name);

  // Measurements
  void check_latency(const TestCfg& cfg, bool ready_always);
  void check_counters(bool expect_clean);
  void check_accuracy(bool enforce);
  bool compare_frames();
  void check_prior_memory();

  Vcsd_top* dut = nullptr;
  VerilatedContext* context = nullptr;
  uint64_t cycle = 0;
  std::mt19937_64 rng;
  std::string run_dir;
  int errors = 0;
  int progress = 0;

  Cameras cams;
  EyeSink sinks[2];  // in the depth build, the tready policies of disp and cmd
  int eyes = 2;      // eye streams compared with the model, 0 in the depth build
  const char* out_name[2] = {"eye0", "eye1"};  // the streams eye_count counts
  Dram dram;
  TestCfg cfg;

  // Plans and what came in
  std::vector<FramePlan> plans;
  std::vector<InFrame> frames;
  std::deque<std::unique_ptr<csd::Scene>> scenes;
  uint64_t next_line_slot = 0;
  int epoch = 0;
  int epoch_frames = 0;
  bool rst_low[3] = {false, false, false};  // rst_n, aresetn, presetn
  uint64_t rst_edge[3] = {0, 0, 0};
  uint64_t records_from = 0;  // stage records before this cycle are ignored

  // Register shadows: software values and the value each frame copies
  csd::Regs shadow;
  int shadow_out_delay = 0;
  std::map<uint32_t, uint32_t> written;

  std::vector<Tx> stage_tx[ST_COUNT];
  int unmapped_tx = 0;

  // APB drive state
  bool apb_psel = false, apb_penable = false, apb_pwrite = false;
  uint32_t apb_paddr = 0, apb_pwdata = 0;
  uint32_t apb_pstrb = 0xF;  // on writes, reads drive 0
  uint32_t apb_pprot = 0;
  bool apb_done = false, apb_slverr = false;
  uint32_t apb_prdata = 0;
  int apb_waits = 0;

  std::vector<uint64_t> epoch_start;  // release cycle of each rst_n epoch
  std::map<std::pair<int, int>, int> eye_count[2];  // (epoch, frame) -> lines
  std::vector<csd::FrameResult> expected;  // model result per input frame
  // Streams that check_stall judged line by line, which the comparisons leave
  // to it, and the lines it found lost as (epoch, frame, line)
  bool stall_checked[2] = {false, false};
  // tuser[1] may rise inside a line of this eye, where a lost camera word marks it
  bool err_rise_ok[2] = {false, false};
  std::set<std::tuple<int, int, int>> lost_lines[2];
  // A stream may end a frame early after leaving its window, which shows only
  // when its next frame's first line leaves, so the watchdog waits longer
  bool frames_may_end_early = false;
  int watchdog_extra_periods = 0;
  bool frame_out(int stream, const InFrame& frame) const;
  // Eye lines take the width of their own frame's parameter set, for tests
  // that change FRAME_W between frames
  bool per_frame_width = false;
  int frame_width(int epoch, int ordinal) const;
  // Stage records go to frames in input order, one parity at a time, for
  // tests with more frames in flight than the two parities tell apart
  bool records_in_order = false;
  bool stopped = false;
  bool quiet = true;           // power-up: outputs are not checked before the first release
  int assertion_baseline = 0;  // checker failures during power-up
  uint64_t last_accept = 0;

  InFrame* frame_for(int parity, uint64_t when);
  void on_sof(int plan, uint64_t when);
  void on_line(int plan, int line, uint64_t when);

 private:
  void drive_inputs();
  void sample_outputs();
  void watchdog();
  uint64_t watchdog_limit() const;
  int lines_wanted(const InFrame& frame) const;
};

extern Env* g_env;

// Model transactions of one stage in the shape of the stage records
std::vector<Tx> model_stage_tx(const csd::FrameResult& res, int stage);
bool same_tx(const Tx& a, const Tx& b);

// Named tests
using TestFn = int (*)(Env&);
struct TestEntry {
  const char* name;
  TestFn fn;
  const char* what;
};
const std::vector<TestEntry>& tests();

// Tests kept in files of their own, added by a static TestRegistrar there
std::vector<TestEntry>& extra_tests();
struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn, const char* what) {
    extra_tests().push_back({name, fn, what});
  }
};
const std::vector<TestEntry>& all_tests();

}  // namespace tb
