// Unit testbench for csd_lmatch: behavioural line buffer, global rows, prior
// responder and free mark around the DUT, with an independent model of the
// local matcher written from doc/design.rst ("Local matching", "Prior").

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_lmatch.h"

#ifdef CSD_CFG_TEST
static const int W_MAX = 256, H_MAX = 128, D_MAX = 63, LANES = 4;
#else
static const int W_MAX = 1920, H_MAX = 1440, D_MAX = 255, LANES = 8;
#endif
static const int GCELLS = D_MAX / 2 + 1;
static int bits_for(int n) { int b = 0; while ((1 << b) < n) b++; return b; }
static const int XW = bits_for(W_MAX + 1), LINE_W = bits_for(H_MAX + 1);
static const int BUDGET = 180;  // cycles per block per lane, design.rst "Schedule and budgets"
static const int MARGIN_L_RESET = 45;

static int clampi(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

// ---------------------------------------------------------------------------
// Stimulus description

struct Gres {
  bool kept;
  int k;
  bool amb = false;
};

struct PriorRow {
  bool none = true;
  std::vector<int> lr_v, lr_d, rl_v, rl_d;
};

struct Frame {
  std::string name;
  int w = 256, h = 64, off = 0, alpha = 8, margin = MARGIN_L_RESET;
  int lines = 0;               // complete lines, eof value
  int free_mode = 0;           // 0 open, 1 one row ahead, 2 hold a row back
  int hold_row = 0, hold_cycles = 0;
  int line_gap = 0;            // cycles between line events
  double gnt_prob = 1.0;
  int prior_delay = 20;
  double prior_gap_prob = 0.0;
  bool timing = false;
  int abort_row = -1;          // start of frame of the same parity once this row is out
  bool gres_late = false;      // global row g only after every line and rows 0 .. 4g - 1
  int gres_gap = 0;            // idle cycles between global beats
  bool reset_before = false;   // reset the unit, then start this frame at once
  std::vector<int> shorts;     // frames of so many lines that follow this one at once
  bool next_early = false;     // the next frame starts before this one's last rows are out
  std::map<int, std::pair<int, int>> prior_slow;  // row: cycles to the first beat, cycles a beat
  std::vector<uint8_t> L, R;   // h x w luma
  std::vector<std::vector<Gres>> gres;  // [brow][gblock]
  std::vector<PriorRow> prior;          // [fine row]
};

// ---------------------------------------------------------------------------
// Reference model

struct Beat {
  bool lrk;
  int lrd;
  bool rlk;
  int rld;
};

struct ModelStats {
  int search = 0, keep = 0, reject = 0, ambiguous = 0;
  int split = 0, few_legal = 0, no_cand = 0, meetings = 0, rl_none = 0;
  int range_zero = 0, range_dmax = 0;
  int prior_none_rows = 0, prior_lr_used = 0, prior_rl_used = 0;
  // uniqueness, counted per searched block
  int lr_not_unique = 0, rl_not_unique = 0;
  int flat = 0;          // every legal left-to-right SAD equal
  int far_tie = 0;       // a position two or more away has exactly the winner's SAD
  int adj_tie_kept = 0;  // d_win + 1 costs c1 and the pair is kept
  int at_margin = 0;     // lowest far SAD is s1 + MARGIN_L
  int over_margin = 0;   // lowest far SAD is s1 + MARGIN_L + 1
  int cost_only = 0;     // a direction unique by cost, not by SAD
  int off_min_kept = 0;  // a direction's winner above its lowest SAD, and the pair kept
  int min_far = 0;       // a direction's lowest SAD two or more from its winner
  int far_ambiguous = 0; // ambiguous, with both winners and |d1 - d2| > 1
  int other_window = 0;  // two windows, every far position within the margin in the other window
  int window_gap = 0;    // winner lo + 15, hi - 15 within the margin
  int window_gap_back = 0;  // winner hi - 15, lo + 15 within the margin
  int lr_only = 0;       // pair close, right-to-left unique, left-to-right not
  int rl_only = 0;       // pair close, left-to-right unique, right-to-left not
  // guard positions beside a one-window range
  int guard_lr = 0;      // left to right not unique through a guard position alone
  int guard_rl = 0;      // right to left not unique through a guard position alone
  int guard_below = 0;   // a legal guard position under the winner's SAD
  int guard_cut = 0;     // guard cut short at d = 0 or D_MAX
  int guard_illegal = 0; // a guard position outside the line
  // veto by the ambiguity bit
  int vetoed = 0;        // own global block ambiguous, otherwise searchable
  int above_cand = 0;    // kept global results of the block-row above taken as candidates
  int edge_drop = 0;     // a kept pair dropped against the row above
  int amb_neighbour = 0; // searched, a neighbouring global block ambiguous
};

// One search direction: winner by cost, its SAD and the uniqueness test on
// SADs around it (design.rst "Local matching")
struct Dir {
  int d = -1;
  long c1 = 0, s1 = 0;
  bool unique = true;
  bool cost_unique = true;  // the same test on costs, for the record only
  long far_min = -1;        // lowest SAD two or more from the winner
  bool far_tie = false, flat = false, adj_tie = false, other_window = false;
  bool window_gap = false, window_gap_back = false;
  bool off_min = false, min_far = false;
  bool guard_only = false, guard_below = false;
};

// Positions ds in ascending order with their SADs ss and costs cs. In two
// windows the first one ends at lo + 15. The legal guard positions gds with
// their SADs gss are rivals only.
static Dir judge(const std::vector<int>& ds, const std::vector<long>& ss, const std::vector<long>& cs,
                 bool split, int lo, int hi, long margin, const std::vector<int>& gds,
                 const std::vector<long>& gss) {
  Dir r;
  for (size_t i = 0; i < ds.size(); i++)
    if (r.d < 0 || cs[i] < r.c1) {
      r.d = ds[i];
      r.c1 = cs[i];
      r.s1 = ss[i];
    }
  if (r.d < 0) return r;
  bool all_equal = true, same_close = false, other_close = false;
  for (size_t i = 0; i < ds.size(); i++) {
    if (ss[i] != r.s1) all_equal = false;
    if (ds[i] == r.d + 1 && cs[i] == r.c1) r.adj_tie = true;
    if (ss[i] < r.s1) {
      r.off_min = true;
      if (std::abs(ds[i] - r.d) >= 2) r.min_far = true;
    }
    if (std::abs(ds[i] - r.d) < 2) continue;
    if (cs[i] <= r.c1 + margin) r.cost_unique = false;
    if (r.far_min < 0 || ss[i] < r.far_min) r.far_min = ss[i];
    if (ss[i] == r.s1) r.far_tie = true;
    if (ss[i] <= r.s1 + margin) {
      r.unique = false;
      if (split && ((r.d <= lo + 15) != (ds[i] <= lo + 15))) other_close = true;
      else same_close = true;
      if (split && r.d == lo + 15 && ds[i] == hi - 15) r.window_gap = true;
      if (split && r.d == hi - 15 && ds[i] == lo + 15) r.window_gap_back = true;
    }
  }
  const bool range_unique = r.unique;
  for (size_t i = 0; i < gds.size(); i++) {
    if (gss[i] < r.s1) r.guard_below = true;
    if (std::abs(gds[i] - r.d) < 2) continue;
    if (r.far_min < 0 || gss[i] < r.far_min) r.far_min = gss[i];
    if (gss[i] == r.s1) r.far_tie = true;
    if (gss[i] <= r.s1 + margin) r.unique = false;
  }
  r.guard_only = range_unique && !r.unique;
  r.flat = all_equal && r.far_min >= 0;
  r.other_window = other_close && !same_close;
  return r;
}

struct Model {
  std::vector<std::vector<Beat>> rows;
  ModelStats st;
};

// A frame cut short keeps only its complete block-rows
static int frame_brows(const Frame& f) { return std::min(f.lines, f.h) / 16; }

static Model run_model(const Frame& f) {
  Model m;
  const int W = f.w, J = 4 * frame_brows(f), NB = W / 4, NG = W / 32;
  const int last = f.lines - 1;
  auto lum = [&](const std::vector<uint8_t>& img, int x, int y) {
    return (int)img[clampi(y, 0, last) * W + clampi(x, 0, W - 1)];
  };
  std::vector<Beat> prev(NB, Beat{false, 0, false, 0});
  for (int j = 0; j < J; j++) {
    const int y = 4 * j + 2;
    std::vector<Beat> row(NB, Beat{false, 0, false, 0});
    const PriorRow& pr = f.prior[j];
    if (pr.none) m.st.prior_none_rows++;
    for (int b = 0; b < NB; b++) {
      const int x = 4 * b + 2;
      std::vector<int> cands;
      for (int gb = (b >> 3) - 1; gb <= (b >> 3) + 1; gb++)
        if (gb >= 0 && gb < NG && f.gres[j >> 2][gb].kept) cands.push_back(2 * f.gres[j >> 2][gb].k);
      if (j >= 4)
        for (int gb = (b >> 3) - 1; gb <= (b >> 3) + 1; gb++)
          if (gb >= 0 && gb < NG && f.gres[(j >> 2) - 1][gb].kept) {
            cands.push_back(2 * f.gres[(j >> 2) - 1][gb].k);
            m.st.above_cand++;
          }
      if (j > 0)
        for (int bb = b - 1; bb <= b + 1; bb++)
          if (bb >= 0 && bb < NB && prev[bb].lrk) cands.push_back(prev[bb].lrd);
      bool pl_valid = !pr.none && pr.lr_v[b];
      int pl = pl_valid ? pr.lr_d[b] : 0;
      if (pl_valid) cands.push_back(pl);
      const int gb = b >> 3;
      const bool veto = f.gres[j >> 2][gb].amb;
      const bool amb_nb = (gb > 0 && f.gres[j >> 2][gb - 1].amb) ||
                          (gb + 1 < NG && f.gres[j >> 2][gb + 1].amb);
      if (cands.empty()) {
        m.st.no_cand++;
        continue;
      }
      int mn = *std::min_element(cands.begin(), cands.end());
      int mx = *std::max_element(cands.begin(), cands.end());
      int lo = mn - 2, hi = mx + 2;
      if (lo < 0) { hi += -lo; lo = 0; }
      if (hi > D_MAX) { lo -= hi - D_MAX; hi = D_MAX; if (lo < 0) lo = 0; }
      std::vector<int> pos;
      if (hi - lo + 1 <= 32) {
        for (int d = lo; d <= hi; d++) pos.push_back(d);
      } else {
        for (int d = lo; d <= lo + 15; d++) pos.push_back(d);
        for (int d = hi - 15; d <= hi; d++) pos.push_back(d);
      }
      // guard positions of a one-window range, a window of 32 moved inside [0, D_MAX]
      std::vector<int> guard;
      int wlo = lo;
      if (hi - lo + 1 <= 32) {
        wlo = std::max(0, lo - (32 - (hi - lo + 1)) / 2);
        if (wlo + 31 > D_MAX) wlo = D_MAX - 31;
        for (int d = wlo; d < lo; d++) guard.push_back(d);
        for (int d = hi + 1; d <= wlo + 31; d++) guard.push_back(d);
      }
      std::vector<int> legal;
      for (int d : pos)
        if (x - d - f.off >= 0 && x - d - f.off <= W - 1) legal.push_back(d);
      if ((int)legal.size() < 4) {
        m.st.few_legal++;
        continue;
      }
      if (veto) {
        m.st.vetoed++;
        continue;
      }
      if (amb_nb) m.st.amb_neighbour++;
      m.st.search++;
      if (pl_valid) m.st.prior_lr_used++;
      if (hi - lo + 1 > 32) m.st.split++;
      if (lo == 0 && hi == 4) m.st.range_zero++;
      if (hi == D_MAX) m.st.range_dmax++;
      const bool split = hi - lo + 1 > 32;
      if (!split && lo - wlo != (32 - (hi - lo + 1)) / 2) m.st.guard_cut++;
      // left to right
      auto lr_sad = [&](int d) {
        long sad = 0;
        for (int r = -2; r <= 2; r++)
          for (int i = -4; i <= 4; i++)
            sad += std::abs(lum(f.L, x + i, y + r) - lum(f.R, x + i - d - f.off, y + r));
        return sad;
      };
      std::vector<long> sads, costs, gsads;
      for (int d : legal) {
        const long sad = lr_sad(d);
        sads.push_back(sad);
        costs.push_back(sad + (pl_valid ? (long)f.alpha * std::abs(d - pl) : 0));
      }
      std::vector<int> guard_legal;
      for (int d : guard) {
        if (x - d - f.off < 0 || x - d - f.off > W - 1) continue;
        guard_legal.push_back(d);
        gsads.push_back(lr_sad(d));
      }
      if (guard_legal.size() < guard.size()) m.st.guard_illegal++;
      const Dir lr = judge(legal, sads, costs, split, lo, hi, f.margin, guard_legal, gsads);
      const int d1 = lr.d;
      // right to left over the same positions
      const int xr = x - d1 - f.off;
      bool pr_valid = !pr.none && pr.rl_v[xr >> 2];
      int prd = pr_valid ? pr.rl_d[xr >> 2] : 0;
      if (pr_valid) m.st.prior_rl_used++;
      auto rl_sad = [&](int d) {
        long sad = 0;
        for (int r = -2; r <= 2; r++)
          for (int i = -4; i <= 4; i++)
            sad += std::abs(lum(f.R, xr + i, y + r) - lum(f.L, xr + i + d + f.off, y + r));
        return sad;
      };
      std::vector<int> rl_legal;
      sads.clear();
      costs.clear();
      for (int d : pos) {
        if (xr + d + f.off < 0 || xr + d + f.off > W - 1) continue;
        const long sad = rl_sad(d);
        rl_legal.push_back(d);
        sads.push_back(sad);
        costs.push_back(sad + (pr_valid ? (long)f.alpha * std::abs(d - prd) : 0));
      }
      guard_legal.clear();
      gsads.clear();
      for (int d : guard) {
        if (xr + d + f.off < 0 || xr + d + f.off > W - 1) continue;
        guard_legal.push_back(d);
        gsads.push_back(rl_sad(d));
      }
      if (guard_legal.size() < guard.size()) m.st.guard_illegal++;
      const Dir rl = judge(rl_legal, sads, costs, split, lo, hi, f.margin, guard_legal, gsads);
      const int d2 = rl.d;
      if (d2 < 0) m.st.rl_none++;
      const bool close = d2 >= 0 && std::abs(d1 - d2) <= 1;
      const bool both_unique = d2 >= 0 && lr.unique && rl.unique;
      bool edge = false;
      for (int bb = b - 1; bb <= b + 1; bb++)
        if (j > 0 && bb >= 0 && bb < NB && prev[bb].lrk && std::abs(prev[bb].lrd - d1) > 4) edge = true;
      if (close && both_unique && edge) m.st.edge_drop++;
      const bool kept = close && both_unique && !edge;
      const bool ambiguous = !lr.unique || (d2 >= 0 && !rl.unique);

      // what the uniqueness test saw
      if (!lr.unique) m.st.lr_not_unique++;
      if (d2 >= 0 && !rl.unique) m.st.rl_not_unique++;
      if (lr.flat) m.st.flat++;
      if (lr.far_tie || (d2 >= 0 && rl.far_tie)) m.st.far_tie++;
      if (kept && (lr.adj_tie || rl.adj_tie)) m.st.adj_tie_kept++;
      if (lr.far_min == lr.s1 + f.margin || (d2 >= 0 && rl.far_min == rl.s1 + f.margin))
        m.st.at_margin++;
      if (lr.far_min == lr.s1 + f.margin + 1 || (d2 >= 0 && rl.far_min == rl.s1 + f.margin + 1))
        m.st.over_margin++;
      if ((lr.cost_unique && !lr.unique) || (d2 >= 0 && rl.cost_unique && !rl.unique))
        m.st.cost_only++;
      if (kept && (lr.off_min || rl.off_min)) m.st.off_min_kept++;
      if (lr.min_far || (d2 >= 0 && rl.min_far)) m.st.min_far++;
      if (ambiguous && d2 >= 0 && !close) m.st.far_ambiguous++;
      if (lr.other_window || (d2 >= 0 && rl.other_window)) m.st.other_window++;
      if (lr.window_gap || (d2 >= 0 && rl.window_gap)) m.st.window_gap++;
      if (lr.window_gap_back || (d2 >= 0 && rl.window_gap_back)) m.st.window_gap_back++;
      if (close && !lr.unique && rl.unique) m.st.lr_only++;
      if (close && lr.unique && !rl.unique) m.st.rl_only++;
      if (lr.guard_only) m.st.guard_lr++;
      if (d2 >= 0 && rl.guard_only) m.st.guard_rl++;
      if (lr.guard_below || (d2 >= 0 && rl.guard_below)) m.st.guard_below++;
      if (kept) {
        m.st.keep++;
        row[b].lrk = true;
        row[b].lrd = d1;
        Beat& s = row[xr >> 2];
        if (s.rlk) m.st.meetings++;
        if (!s.rlk || d2 > s.rld) { s.rlk = true; s.rld = d2; }
      } else if (both_unique && !close) {
        m.st.reject++;
      } else if (ambiguous) {
        m.st.ambiguous++;
      }
    }
    m.rows.push_back(row);
    prev = row;
  }
  return m;
}

// ---------------------------------------------------------------------------
// Scene generation

static std::mt19937 rng(12345);
static int urand(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
static double frand() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

// Left texture, right image shifted by a disparity that depends on the column band
static void make_images(Frame& f, const std::vector<int>& band_d, int noise) {
  const int W = f.w, H = f.h;
  f.L.assign(W * H, 0);
  f.R.assign(W * H, 0);
  std::vector<int> raw(W * H);
  for (auto& v : raw) v = urand(0, 255);
  for (int y = 0; y < H; y++)
    for (int x = 0; x < W; x++) {
      int s = 0, n = 0;
      for (int dx = -1; dx <= 1; dx++) {
        s += raw[y * W + clampi(x + dx, 0, W - 1)];
        n++;
      }
      f.L[y * W + x] = (uint8_t)(s / n);
    }
  const int bands = (int)band_d.size();
  for (int y = 0; y < H; y++)
    for (int x = 0; x < W; x++) {
      int d = band_d[std::min(bands - 1, x * bands / W)];
      int v = f.L[y * W + clampi(x + d + f.off, 0, W - 1)] + urand(-noise, noise);
      f.R[y * W + x] = (uint8_t)clampi(v, 0, 255);
    }
}

static void make_gres(Frame& f, const std::vector<int>& band_d, double keep_prob, int jitter) {
  const int G = f.h / 16, NG = f.w / 32, bands = (int)band_d.size();
  f.gres.assign(G, std::vector<Gres>(NG));
  for (int g = 0; g < G; g++)
    for (int b = 0; b < NG; b++) {
      int d = band_d[std::min(bands - 1, (32 * b + 16) * bands / f.w)];
      int k = clampi(d / 2 + urand(-jitter, jitter), 0, GCELLS - 1);
      f.gres[g][b] = Gres{frand() < keep_prob, k};
      if (!f.gres[g][b].kept) f.gres[g][b].amb = frand() < 0.4;
    }
}

// Every global block kept, k taken in turn from the list
static void set_gres(Frame& f, const std::vector<int>& ks) {
  f.gres.assign(f.h / 16, std::vector<Gres>(f.w / 32));
  for (auto& row : f.gres)
    for (int b = 0; b < (int)row.size(); b++) row[b] = Gres{true, ks[b % ks.size()]};
}

// Right image from the left one, shifted by d (the true disparity) plus OFFSET
static void shift_right(Frame& f, int d, int noise) {
  f.R.assign(f.w * f.h, 0);
  for (int y = 0; y < f.h; y++)
    for (int x = 0; x < f.w; x++) {
      int v = f.L[y * f.w + clampi(x + d + f.off, 0, f.w - 1)] + (noise ? urand(-noise, noise) : 0);
      f.R[y * f.w + x] = (uint8_t)clampi(v, 0, 255);
    }
}

// Left image patterns over columns [x0, x1)
static void paint_flat(Frame& f, int x0, int x1, int value) {
  for (int y = 0; y < f.h; y++)
    for (int x = x0; x < x1; x++) f.L[y * f.w + x] = (uint8_t)value;
}

static void paint_periodic(Frame& f, int x0, int x1, int period) {
  std::vector<int> tile(f.h * period);
  for (auto& v : tile) v = urand(0, 255);
  for (int y = 0; y < f.h; y++)
    for (int x = x0; x < x1; x++) f.L[y * f.w + x] = (uint8_t)tile[y * period + x % period];
}

static void paint_texture(Frame& f, int x0, int x1) {
  for (int y = 0; y < f.h; y++)
    for (int x = x0; x < x1; x++) f.L[y * f.w + x] = (uint8_t)urand(0, 255);
}

// One luma level per column, so SAD(d) = 45 |d - d_true| away from the edges.
// The ramp starts again every 256 columns.
static void paint_ramp(Frame& f, int x0, int x1) {
  for (int y = 0; y < f.h; y++)
    for (int x = x0; x < x1; x++) f.L[y * f.w + x] = (uint8_t)(x & 255);
}

// Copy the nine columns around x to x + shift in every line of one image
static void copy_columns(std::vector<uint8_t>& img, int w, int h, int x, int shift) {
  for (int y = 0; y < h; y++)
    for (int i = -4; i <= 4; i++) img[y * w + x + shift + i] = img[y * w + x + i];
}

static void make_prior(Frame& f, double none_prob, double valid_prob, int jitter,
                       const std::vector<int>& band_d) {
  const int J = f.h / 4, NB = f.w / 4, bands = (int)band_d.size();
  f.prior.assign(J, PriorRow());
  for (int j = 0; j < J; j++) {
    PriorRow& p = f.prior[j];
    p.none = frand() < none_prob;
    p.lr_v.assign(NB, 0);
    p.lr_d.assign(NB, 0);
    p.rl_v.assign(NB, 0);
    p.rl_d.assign(NB, 0);
    for (int b = 0; b < NB; b++) {
      int d = band_d[std::min(bands - 1, (4 * b + 2) * bands / f.w)];
      p.lr_v[b] = frand() < valid_prob;
      p.lr_d[b] = clampi(d + urand(-jitter, jitter), 0, D_MAX);
      p.rl_v[b] = frand() < valid_prob;
      p.rl_d[b] = clampi(d + urand(-jitter, jitter), 0, D_MAX);
    }
  }
}

// ---------------------------------------------------------------------------
// Simulation

// Cycle of each row's start, end of its writes, last sparse beat and last prior beat
struct RowTimes {
  std::vector<uint64_t> start, done, sent, prior;
};

struct Tb {
  Vtb_lmatch* top;
  uint64_t cycle = 0;
  int errors = 0;
  uint16_t seq = 0;
  int parity = 0;
  int pset = 0;            // parameter set slot of the frame being run
  bool sof_done = false;   // this frame's start was sent during the frame before
  bool gres0_done = false; // and so was its global block-row 0
  // Slots as csd_in hands them out: the first after the previous frame's that
  // neither the previous frame nor the last two frames with a complete block-row hold
  int slot_last = 0;
  std::vector<int> slot_work;

  int start_slot() {
    int slot = slot_last;
    for (int step = 1; step <= 3; step++) {
      slot = (slot_last + step) % 4;
      if (std::find(slot_work.begin(), slot_work.end(), slot) == slot_work.end()) break;
    }
    slot_last = slot;
    return slot;
  }

  void end_slot(int lines) {
    if (lines < 16) return;
    slot_work.insert(slot_work.begin(), slot_last);
    if (slot_work.size() > 2) slot_work.pop_back();
  }

  explicit Tb(Vtb_lmatch* t) : top(t) {}

  void error(const char* msg) {
    if (errors < 20) std::printf("ERROR @%llu: %s\n", (unsigned long long)cycle, msg);
    errors++;
  }

  void tick() {
    top->clk = 1;
    top->eval();
    cycle++;
    top->clk = 0;
    top->eval();
  }

  void clear_inputs() {
    top->sof_valid = 0;
    top->sof_pset = 0;
    top->eof_valid = 0;
    top->line_valid = 0;
    top->gres_valid = 0;
    top->tile_gnt = 0;
    top->tile_rvalid = 0;
    top->prior_valid = 0;
  }

  // Nothing may leave the unit between reset and the first start of frame
  void reset() {
    clear_inputs();
    top->rst_n = 0;
    top->free_valid = 0;
    for (int i = 0; i < 8; i++) tick();
    top->rst_n = 1;
    for (int i = 0; i < 4; i++) {
      top->eval();
      if (top->tile_req || top->prior_req || top->sp_valid || top->evt_search || top->evt_keep ||
          top->evt_reject || top->evt_other)
        error("output from the unit after reset before any input");
      tick();
    }
    seq = 0;
    parity = 0;
    pset = 0;
    sof_done = false;
    gres0_done = false;
    slot_last = 0;
    slot_work.clear();
  }

  struct TileReq {
    uint64_t due;
    uint16_t seq0;
    int wl, wr;
  };

  // Runs one frame; returns false on a watchdog time-out
  bool run_frame(Frame& f, const Frame* next, Model& m, int& out_of_order,
                 std::vector<uint64_t>& row_start_cycle, uint64_t& hold_release_cycle,
                 uint64_t& held_row_first_beat, RowTimes& times) {
    const int W = f.w, G = frame_brows(f), J = 4 * G, NB = W / 4, NG = W / 32;
    const int p = parity;
    auto set_params = [this](const Frame& fr, int slot) {
      auto set_field = [slot](auto& port, int bits, int value) {
        using port_t = std::remove_reference_t<decltype(port)>;
        uint64_t mask = ((1ull << bits) - 1ull) << (slot * bits);
        port = (port_t)(((uint64_t)port & ~mask) | (((uint64_t)(uint32_t)value << (slot * bits)) & mask));
      };
      set_field(top->prm_width, XW, fr.w);
      set_field(top->prm_height, LINE_W, fr.h);
      set_field(top->prm_offset, 9, fr.off & 0x1FF);
      set_field(top->prm_alpha, 8, fr.alpha);
      set_field(top->prm_margin, 12, fr.margin);
    };
    if (!sof_done) {
      pset = start_slot();
      set_params(f, pset);
      // start of frame, registers visible from the next cycle
      clear_inputs();
      top->sof_valid = 1;
      top->sof_frame = p;
      top->sof_pset = pset;
      tick();
      clear_inputs();
      tick();
    }
    sof_done = false;
    const int ps = pset;
    bool aborting = false;
    uint64_t abort_end = 0;

    const uint16_t seq0 = seq;
    int extra_lines = 0;
    int lines_sent = 0;
    uint64_t next_line_cycle = cycle + 4;
    bool eof_sent = false;
    std::vector<int> gres_sent(G, 0);
    if (gres0_done && G > 0) gres_sent[0] = 1;
    gres0_done = false;
    int next_gres_col = -1;
    int gres_row = -1, gres_col = 0;
    uint64_t gres_wait = 0, gres_next = 0;
    std::deque<TileReq> tiles;
    bool tile_held = false;
    TileReq tile_wait{};
    // prior responder
    bool prior_out = false;
    int prior_expect = 0, prior_row = 0, prior_col = 0;
    uint64_t prior_due = 0;
    // sparse collection
    int rows_done = 0, exp_col = 0;
    int ev_search = 0, ev_keep = 0, ev_reject = 0;
    int last_write_block = -1;
    uint64_t free_update = 0;
    int free_row = (f.free_mode == 1) ? 1 : J;
    // csd_dense shows a mark that is not valid, with row 2, until the frame's first beat
    bool dense_on = false, dense_on_next = false;
    // Short frames and the next frame's start, sent once the last rows are all that is left
    int after_step = 0, after_lines = 0, after_parity = p, after_slot = 0;
    const bool after_wanted = !f.shorts.empty() || (f.next_early && next);
    uint64_t hold_until = cycle + f.hold_cycles;
    bool held = (f.free_mode == 2);
    const uint64_t watchdog = cycle + 400000ull + (uint64_t)J * NB * 400;
    row_start_cycle.assign(J, 0);
    times.start.assign(J, 0);
    times.done.assign(J, 0);
    times.sent.assign(J, 0);
    times.prior.assign(J, 0);
    int done_rows = 0;

    while (rows_done < J && !(aborting && cycle >= abort_end && !prior_out)) {
      if (cycle > watchdog) {
        std::printf("ERROR: watchdog in frame '%s' at row %d col %d\n", f.name.c_str(), rows_done,
                    exp_col);
        errors++;
        return false;
      }
      clear_inputs();

      // start of the next frame in the same slot, as if the unit had fallen so far behind
      // that its slot was taken again
      if (!aborting && f.abort_row >= 0 && rows_done == f.abort_row && gres_row < 0 && next) {
        set_params(*next, ps);
        top->sof_valid = 1;
        top->sof_frame = p;
        top->sof_pset = ps;
        aborting = true;
        abort_end = cycle + 3000;
      }

      // lines
      if (aborting) {
      } else if (lines_sent < f.lines && cycle >= next_line_cycle) {
        top->line_valid = 1;
        top->line_frame = p;
        top->line_pset = ps;
        top->line_line = lines_sent;
        top->line_seq = (uint16_t)(seq0 + lines_sent);
        lines_sent++;
        next_line_cycle = cycle + 1 + f.line_gap;
      } else if (lines_sent == f.lines && !eof_sent) {
        top->eof_valid = 1;
        top->eof_frame = p;
        top->eof_pset = ps;
        top->eof_lines = f.lines;
        eof_sent = true;
        end_slot(f.lines);
      } else if (eof_sent && after_wanted && after_step >= 0 && rows_done >= std::max(J - 3, 0)) {
        // one event a cycle: for each short frame its start, its lines and its end,
        // then the next frame's start
        const int nshort = (int)f.shorts.size();
        const int s_index = after_step / 3, s_phase = after_step % 3;
        if (s_index < nshort) {
          const int lines = f.shorts[s_index];
          if (s_phase == 0) {
            after_parity ^= 1;
            after_slot = start_slot();
            // parameters that the unit must never use for the frame being matched
            Frame junk;
            junk.w = 64;
            junk.h = 16;
            junk.off = 33;
            junk.alpha = 200;
            set_params(junk, after_slot);
            top->sof_valid = 1;
            top->sof_frame = after_parity;
            top->sof_pset = after_slot;
            after_lines = 0;
            after_step++;
          } else if (s_phase == 1) {
            top->line_valid = 1;
            top->line_frame = after_parity;
            top->line_pset = after_slot;
            top->line_line = after_lines;
            top->line_seq = (uint16_t)(seq0 + f.lines + extra_lines);
            extra_lines++;
            if (++after_lines == lines) after_step++;
          } else {
            top->eof_valid = 1;
            top->eof_frame = after_parity;
            top->eof_pset = after_slot;
            top->eof_lines = lines;
            end_slot(lines);
            after_step++;
          }
        } else if (f.next_early && next) {
          after_parity ^= 1;
          pset = start_slot();
          set_params(*next, pset);
          top->sof_valid = 1;
          top->sof_frame = after_parity;
          top->sof_pset = pset;
          sof_done = true;
          after_step = -1;
          // the next frame's block-row 0 follows while our last rows are matched
          if (next->lines >= 16) next_gres_col = 0;
        } else {
          after_step = -1;
        }
      }

      if (next_gres_col >= 0 && gres_row < 0 &&
          std::all_of(gres_sent.begin(), gres_sent.end(), [](int v) { return v != 0; })) {
        const int next_ng = next->w / 32;
        top->gres_valid = 1;
        top->gres_frame = after_parity;
        top->gres_pset = pset;
        top->gres_brow = 0;
        top->gres_block = next_gres_col;
        top->gres_last = next_gres_col == next_ng - 1;
        top->gres_kept = next->gres[0][next_gres_col].kept;
        top->gres_amb = next->gres[0][next_gres_col].amb;
        top->gres_k = next->gres[0][next_gres_col].k;
        if (++next_gres_col == next_ng) {
          next_gres_col = -1;
          gres0_done = true;
        }
      }

      // global rows, one block-row ahead of the rows still being matched, or late
      // ones that come only once their fine rows could start on everything else
      if (gres_row < 0 && !aborting) {
        for (int g = 0; g < G; g++) {
          if (gres_sent[g]) continue;
          bool ready = f.gres_late ? (rows_done >= 4 * g && lines_sent == f.lines)
                                   : (g < 2 || rows_done >= 4 * (g - 2) + 4);
          if (ready && f.gres_late && !gres_wait) gres_wait = cycle + 300;
          if (ready && (!f.gres_late || cycle >= gres_wait)) {
            gres_row = g;
            gres_col = 0;
            gres_wait = 0;
            gres_next = cycle;
          }
          break;
        }
      }
      if (gres_row >= 0 && cycle >= gres_next) {
        gres_next = cycle + 1 + f.gres_gap;
        top->gres_valid = 1;
        top->gres_frame = p;
        top->gres_pset = ps;
        top->gres_brow = gres_row;
        top->gres_block = gres_col;
        top->gres_last = gres_col == NG - 1;
        top->gres_kept = f.gres[gres_row][gres_col].kept;
        top->gres_amb = f.gres[gres_row][gres_col].amb;
        top->gres_k = f.gres[gres_row][gres_col].k;
        if (++gres_col == NG) {
          gres_sent[gres_row] = 1;
          gres_row = -1;
        }
      }

      // prior beats
      // beats may have gaps
      if (prior_out && cycle >= prior_due && frand() >= f.prior_gap_prob) {
        const PriorRow& pr = f.prior[prior_row];
        top->prior_valid = 1;
        top->prior_frame = p;
        top->prior_row = prior_row;
        top->prior_none = pr.none;
        if (pr.none) {
          top->prior_col = 0;
          top->prior_last = 1;
          top->prior_lr_valid = 0;
          top->prior_rl_valid = 0;
          prior_out = false;
        } else {
          top->prior_col = prior_col;
          top->prior_last = prior_col == NB - 1;
          top->prior_lr_valid = pr.lr_v[prior_col];
          top->prior_lr_d = pr.lr_d[prior_col];
          top->prior_rl_valid = pr.rl_v[prior_col];
          top->prior_rl_d = pr.rl_d[prior_col];
          if (++prior_col == NB) prior_out = false;
        }
        if (f.prior_slow.count(prior_row)) prior_due = cycle + f.prior_slow.at(prior_row).second;
        if (!prior_out) times.prior[prior_row] = cycle;
      }

      // free mark
      if (f.free_mode == 2 && held && cycle >= hold_until) {
        held = false;
        hold_release_cycle = cycle;
      }
      if (f.free_mode == 1 && free_update && cycle >= free_update) {
        free_row = std::min(J, rows_done + 1);
        free_update = 0;
      }
      dense_on = dense_on_next;
      int mark = (f.free_mode == 2 && held) ? f.hold_row : free_row;
      if (!dense_on) mark = std::min(mark, 2);
      top->free_valid = dense_on;
      top->free_frame = p;
      top->free_row = mark;

      // tile data
      if (!tiles.empty() && tiles.front().due == cycle) {
        TileReq t = tiles.front();
        tiles.pop_front();
        top->tile_rvalid = 1;
        for (int i = 0; i < (int)(sizeof(top->tile_data) / 4); i++) top->tile_data[i] = 0;
        for (int cam = 0; cam < 2; cam++)
          for (int r = 0; r < 5; r++)
            for (int e = 0; e < 8; e++) {
              int line = (uint16_t)(t.seq0 + r - seq0);
              int word = cam == 0 ? t.wl : t.wr;
              int v;
              if (line < lines_sent && line < f.lines)
                v = (cam == 0 ? f.L : f.R)[line * W + word * 8 + e];
              else
                v = urand(0, 255);
              int bit = ((cam * 5 + r) * 8 + e) * 8;
              top->tile_data[bit / 32] |= (uint32_t)v << (bit % 32);
            }
      }

      top->eval();

      // tile requests. The grant is a registered ready: a request is taken when
      // it meets the grant, and a taken request that the arbiter refuses (at
      // random, gnt_prob) waits and drops the grant until it wins.
      top->tile_gnt = !tile_held;
      top->eval();
      bool arb_req = tile_held;
      TileReq arb = tile_wait;
      if (!tile_held && top->tile_req) {
        if ((int)top->tile_word_l >= W / 8 || (int)top->tile_word_r >= W / 8)
          error("tile word outside the line");
        uint16_t ahead = (uint16_t)(top->tile_seq0 - top->hold_seq);
        if (!top->hold_valid || ahead >= 0x8000) error("tile read before the hold");
        if (f.free_mode == 2 && held && top->tile_seq0 == (uint16_t)(seq0 + 4 * f.hold_row))
          error("held row started before the free mark released it");
        arb_req = true;
        arb = TileReq{0, (uint16_t)top->tile_seq0, (int)top->tile_word_l, (int)top->tile_word_r};
      }
      if (arb_req) {
        bool g = frand() < f.gnt_prob;
        tile_held = !g;
        tile_wait = arb;
        if (g) {
          arb.due = cycle + 2;
          tiles.push_back(arb);
        }
      }

      // prior requests
      if (top->prior_req) {
        if (prior_out) error("second prior request outstanding");
        if ((int)top->prior_req_row != prior_expect || (int)top->prior_req_frame != p)
          error("prior request for an unexpected row");
        prior_row = top->prior_req_row;
        prior_expect++;
        prior_col = 0;
        prior_out = true;
        if (f.prior_slow.count(prior_row))
          prior_due = cycle + 1 + f.prior_slow.at(prior_row).first;
        else
          prior_due = cycle + 1 + urand(0, f.prior_delay);
      }

      // events
      if (top->evt_search || top->evt_keep || top->evt_reject) {
        if ((int)top->evt_frame != p) error("event tagged with the wrong frame");
        ev_search += top->evt_search;
        ev_keep += top->evt_keep;
        ev_reject += top->evt_reject;
      }
      if (top->evt_other) error("unexpected event bit");

      // result writes inside the unit
      if (top->mon_write_valid) {
        int blk = top->mon_write_block;
        if (blk < last_write_block) out_of_order++;
        last_write_block = blk;
      }

      // Row start rule: row r writes the result bank of row r - 2 and reads the
      // prior bank that row r's answer fills
      if (top->mon_row_start && !aborting) {
        const int r = top->mon_row;
        if (r < J) {
          times.start[r] = cycle;
          char buf[160];
          if (r >= 2 && rows_done < r - 1) {
            std::snprintf(buf, sizeof buf, "%s row %d started while sparse row %d was still leaving",
                          f.name.c_str(), r, r - 2);
            error(buf);
          }
          if (!times.prior[r] || (prior_out && prior_row == r)) {
            std::snprintf(buf, sizeof buf, "%s row %d started before its prior row was complete",
                          f.name.c_str(), r);
            error(buf);
          }
        }
      }
      if ((int)top->mon_done_rows != done_rows) {
        done_rows = top->mon_done_rows;
        if (done_rows >= 1 && done_rows <= J) times.done[done_rows - 1] = cycle;
      }

      // sparse beats
      if (top->sp_valid) {
        if (aborting) {
          error("sparse beat after the frame was abandoned");
        } else if (rows_done >= J) {
          error("beat after the last row");
        } else {
          if ((int)top->sp_frame != p || (int)top->sp_pset != ps) error("sparse beat of the wrong frame");
          dense_on_next = true;
          if ((int)top->sp_row != rows_done) error("sparse row out of order");
          if ((int)top->sp_col != exp_col) error("sparse column out of order");
          if ((bool)top->sp_last != (exp_col == NB - 1)) error("sparse last misplaced");
          if ((int)top->sp_row >= mark) error("sparse row sent above the free mark");
          const Beat& e = m.rows[rows_done][exp_col];
          bool ok = (bool)top->sp_lr_kept == e.lrk && (int)top->sp_lr_d == e.lrd &&
                    (bool)top->sp_rl_kept == e.rlk && (int)top->sp_rl_d == e.rld;
          if (!ok) {
            char buf[200];
            std::snprintf(buf, sizeof buf,
                          "%s row %d col %d: got lr {%d,%d} rl {%d,%d}, expected lr {%d,%d} rl {%d,%d}",
                          f.name.c_str(), rows_done, exp_col, top->sp_lr_kept, top->sp_lr_d,
                          top->sp_rl_kept, top->sp_rl_d, e.lrk, e.lrd, e.rlk, e.rld);
            error(buf);
          }
          if (exp_col == 0) {
            row_start_cycle[rows_done] = cycle;
            if (f.free_mode == 2 && rows_done == f.hold_row) held_row_first_beat = cycle;
          }
          if (++exp_col == NB) {
            times.sent[rows_done] = cycle;
            exp_col = 0;
            rows_done++;
            last_write_block = -1;
            if (f.free_mode == 1) free_update = cycle + 1 + urand(0, 40);
          }
        }
      }

      tick();
    }
    // a few idle cycles, nothing more may come out
    for (int i = 0; i < 50; i++) {
      clear_inputs();
      top->eval();
      if (top->sp_valid) error("beat after the frame");
      tick();
    }
    if (aborting) {
      seq = (uint16_t)(seq0 + lines_sent);
      sof_done = true;
      return true;
    }
    if (after_wanted && after_step >= 0) error("rows out before the frames after this one started");
    if (next_gres_col >= 0) error("rows out before the next frame's block-row 0 was sent");
    if (f.next_early && next && next->lines >= 16 && !gres0_done)
      error("next frame's block-row 0 not sent during this frame");
    seq = (uint16_t)(seq0 + f.lines + extra_lines);
    parity = sof_done ? after_parity : after_parity ^ 1;
    if (ev_search != m.st.search || ev_keep != m.st.keep || ev_reject != m.st.reject) {
      char buf[200];
      std::snprintf(buf, sizeof buf, "%s events search/keep/reject %d/%d/%d, expected %d/%d/%d",
                    f.name.c_str(), ev_search, ev_keep, ev_reject, m.st.search, m.st.keep,
                    m.st.reject);
      error(buf);
    }
    return true;
  }
};

static Frame base_frame(const std::string& name, int w, int h, int off) {
  Frame f;
  f.name = name;
  f.w = w;
  f.h = h;
  f.off = off;
  f.lines = h;
  return f;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Vtb_lmatch* top = new Vtb_lmatch;
  Tb tb(top);
  top->clk = 0;
  tb.reset();

  bool full_size = (W_MAX > 256);
  std::vector<Frame> frames;
  const int WT = full_size ? 1920 : 256;

  if (!full_size) {
    {  // depth bands, prior valid and invalid, free mark one row ahead, slow lines
      Frame f = base_frame("random", 256, 64, 0);
      std::vector<int> bands = {4, 12, 20, 9, 30, 16, 40, 6};
      make_images(f, bands, 3);
      make_gres(f, bands, 0.8, 1);
      make_prior(f, 0.25, 0.6, 1, bands);
      f.free_mode = 1;
      f.line_gap = 30;
      f.gnt_prob = 0.8;
      f.prior_gap_prob = 0.3;
      frames.push_back(f);
    }
    {  // depth edge, candidate span over 32: two windows
      Frame f = base_frame("depth_edge", 256, 32, 0);
      std::vector<int> bands = {2, 58, 2, 58, 2, 58, 2, 58};
      make_images(f, bands, 2);
      make_gres(f, bands, 1.0, 0);
      make_prior(f, 1.0, 0.0, 0, bands);
      f.gnt_prob = 0.7;
      frames.push_back(f);
    }
    {  // d = 0 on the left half, d = D_MAX on the right half
      Frame f = base_frame("d0_dmax", 256, 32, 0);
      std::vector<int> bands = {0, 0, D_MAX, D_MAX};
      make_images(f, bands, 2);
      make_gres(f, bands, 1.0, 0);
      for (auto& row : f.gres)
        for (int b = 0; b < (int)row.size(); b++)
          if (b >= (int)row.size() / 2) row[b].kept = false;
      make_prior(f, 0.0, 1.0, 0, bands);
      frames.push_back(f);
    }
    {  // positive offset, searches past the left edge
      Frame f = base_frame("offset_pos", 256, 32, 40);
      std::vector<int> bands = {3, 10, 25, 5};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.3, 0.5, 2, bands);
      f.gnt_prob = 0.9;
      frames.push_back(f);
    }
    {  // negative offset, searches past the right edge
      Frame f = base_frame("offset_neg", 256, 32, -50);
      std::vector<int> bands = {20, 35, 8, 50};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.3, 0.5, 2, bands);
      frames.push_back(f);
    }
    {  // sparse candidates: blocks with none, prior answered with none
      Frame f = base_frame("no_candidate", 256, 32, 0);
      std::vector<int> bands = {10, 20};
      make_images(f, bands, 40);
      make_gres(f, bands, 0.1, 0);
      make_prior(f, 1.0, 0.0, 0, bands);
      frames.push_back(f);
    }
    {  // free mark holds row 3 back
      Frame f = base_frame("free_hold", 128, 32, 6);
      std::vector<int> bands = {6, 14, 3};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.0, 0.7, 1, bands);
      f.free_mode = 2;
      f.hold_row = 3;
      f.hold_cycles = 20000;
      frames.push_back(f);
    }
    {  // two frames behind: the same parity starts again at row 5
      Frame f = base_frame("abandoned", 256, 64, 12);
      std::vector<int> bands = {5, 18, 9, 30};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      f.abort_row = 5;
      f.gnt_prob = 0.8;
      f.prior_gap_prob = 0.2;
      frames.push_back(f);
    }
    {  // the frame that replaced it
      Frame f = base_frame("after_abandon", 192, 32, -7);
      std::vector<int> bands = {11, 3, 22};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      frames.push_back(f);
    }
    {  // truncated frame: two complete block-rows, then the next frame must start
      Frame f = base_frame("truncated", 256, 48, 0);
      std::vector<int> bands = {8, 16, 12};
      make_images(f, bands, 2);
      f.lines = 37;
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.0, 0.5, 1, bands);
      frames.push_back(f);
    }
    {  // abandoned while only global rows 0 and 1 are in, so the next frame has the same parity
      Frame f = base_frame("abandoned_early", 256, 64, 0);
      std::vector<int> bands = {25, 8, 16, 3};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      f.abort_row = 2;
      frames.push_back(f);
    }
    // Late global rows, beat by beat, in two frames of different parities. The
    // first one follows an abandoned frame of its own parity with other content.
    for (int n = 0; n < 2; n++) {
      Frame f = base_frame(n ? "late_gres_b" : "late_gres_a", 256, 64, 3 * n);
      std::vector<int> bands = {14, 6, 27, 10};
      make_images(f, bands, 2);
      f.gres.assign(f.h / 16, std::vector<Gres>(f.w / 32));
      for (auto& row : f.gres)
        for (auto& g : row) {
          g = Gres{frand() < 0.7, urand(0, GCELLS - 1)};
          if (!g.kept) g.amb = frand() < 0.4;
        }
      make_prior(f, 0.3, 0.4, 2, bands);
      f.gres_late = true;
      f.gres_gap = 150;
      frames.push_back(f);
    }
    {  // reset after a finished frame, then traffic at once
      Frame f = base_frame("after_reset", 256, 32, 5);
      std::vector<int> bands = {9, 21, 4};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      f.reset_before = true;
      frames.push_back(f);
    }
    {  // narrowest frame: one global block per row, first and last at once
      Frame f = base_frame("narrow", 32, 48, 0);
      std::vector<int> bands = {3, 7};
      make_images(f, bands, 2);
      make_gres(f, bands, 1.0, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      frames.push_back(f);
    }

    // Frames closed early in a row. The next frame, with other parameters in its
    // own slot, starts while the last rows of a cut frame are still matched, after
    // short frames with parameters of their own, and its global block-row 0 comes
    // then too. With one short frame in between it has the parity of the cut frame.
    {
      Frame f = base_frame("inflight_cut30", 256, 48, 5);
      std::vector<int> bands = {7, 19, 12};
      make_images(f, bands, 2);
      f.lines = 30;
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      f.shorts = {4};
      f.next_early = true;
      frames.push_back(f);
    }
    {
      Frame f = base_frame("inflight_next", 192, 32, -9);
      std::vector<int> bands = {15, 4, 26};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      frames.push_back(f);
    }
    {
      Frame f = base_frame("inflight_cut17", 128, 32, 0);
      std::vector<int> bands = {9, 24};
      make_images(f, bands, 2);
      f.lines = 17;
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      f.shorts = {1, 1, 15};
      f.next_early = true;
      frames.push_back(f);
    }
    {
      Frame f = base_frame("inflight_last", 256, 32, 3);
      std::vector<int> bands = {20, 6, 13};
      make_images(f, bands, 2);
      make_gres(f, bands, 0.9, 1);
      make_prior(f, 0.2, 0.6, 1, bands);
      frames.push_back(f);
    }

    // Uniqueness and veto, directed. The true disparity is 10 unless noted.
    const std::vector<int> d10 = {10};
    {  // untextured: every position costs the same, or only the prior tells them apart
      Frame f = base_frame("flat", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_flat(f, 0, f.w, 128);
      shift_right(f, 10, 0);
      set_gres(f, {5});
      make_prior(f, 0.0, 1.0, 0, d10);
      for (int j = 0; j < f.h / 4; j += 2) f.prior[j].none = true;
      frames.push_back(f);
    }
    {  // period 8 with candidates 10 and 16: positions 10 and 18 tie inside the range
      Frame f = base_frame("periodic", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_periodic(f, 0, f.w, 8);
      shift_right(f, 10, 0);
      set_gres(f, {5, 8});
      make_prior(f, 1.0, 0.0, 0, d10);
      frames.push_back(f);
    }
    {  // ramp and a prior at 11 with ALPHA_L 45: 10 and 11 tie, 9 and 12 cost 90 more
      Frame f = base_frame("adjacent_tie", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_ramp(f, 0, f.w);
      shift_right(f, 10, 0);
      set_gres(f, {5});
      make_prior(f, 0.0, 1.0, 0, std::vector<int>{11});
      f.alpha = 45;
      frames.push_back(f);
    }
    // Ramp and a prior at 11 with ALPHA_L 7: 10 wins with SAD 0, and the far
    // positions 8 and 12 have SAD 90
    for (int n = 0; n < 2; n++) {
      Frame f = base_frame(n ? "margin_over" : "margin_exact", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_ramp(f, 0, f.w);
      shift_right(f, 10, 0);
      set_gres(f, {5});
      make_prior(f, 0.0, 1.0, 0, std::vector<int>{11});
      f.alpha = 7;
      f.margin = n ? 89 : 90;
      frames.push_back(f);
    }
    {  // MARGIN_L 0: flat, periodic and textured columns, candidates 10 and 16
      Frame f = base_frame("margin_zero", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_flat(f, 0, 80, 90);
      paint_periodic(f, 80, 168, 8);
      paint_texture(f, 168, f.w);
      shift_right(f, 10, 0);
      set_gres(f, {5, 8});
      make_prior(f, 0.5, 0.5, 0, d10);
      f.margin = 0;
      frames.push_back(f);
    }
    // Two windows 0 .. 15 and 35 .. 50, period 20 at d = 15: cells 15 and 16
    // tie. In rows with a prior at 35 and ALPHA_L 2, cell 16 wins and cell 15
    // costs 40 more.
    {
      Frame f = base_frame("two_windows", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_periodic(f, 0, f.w, 20);
      shift_right(f, 15, 0);
      set_gres(f, {1, 24});
      make_prior(f, 0.0, 1.0, 0, std::vector<int>{35});
      for (int j = 0; j < f.h / 4; j += 2) f.prior[j].none = true;
      f.alpha = 2;
      f.gnt_prob = 0.8;
      frames.push_back(f);
    }
    {  // one direction ambiguous: a copied right window makes d = 22 tie left to right
       // only, a copied left window makes it tie right to left only
      Frame f = base_frame("one_way", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_texture(f, 0, f.w);
      shift_right(f, 10, 2);
      for (int b : {10, 30, 50}) copy_columns(f.R, f.w, f.h, 4 * b + 2 - 10, -12);
      for (int b : {20, 40}) copy_columns(f.L, f.w, f.h, 4 * b + 2, 12);
      set_gres(f, {5, 11});
      make_prior(f, 1.0, 0.0, 0, d10);
      frames.push_back(f);
    }
    {  // ambiguous global blocks, a different set in every block-row, none in the last
      Frame f = base_frame("veto", 256, 64, 0);
      std::vector<int> bands = {6, 14, 9, 20};
      make_images(f, bands, 2);
      make_gres(f, bands, 1.0, 1);
      const std::vector<std::vector<int>> amb = {{2, 5}, {0, 7}, {3}, {}};
      for (int g = 0; g < 4; g++)
        for (int gb : amb[g]) f.gres[g][gb] = Gres{false, 0, true};
      make_prior(f, 0.3, 0.6, 1, bands);
      frames.push_back(f);
    }
    {  // untextured with a prior at 10 both ways and ALPHA_L 30: unique by cost, never by SAD
      Frame f = base_frame("prior_flat", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_flat(f, 0, f.w, 128);
      shift_right(f, 10, 0);
      set_gres(f, {5});
      make_prior(f, 0.0, 1.0, 0, d10);
      f.alpha = 30;
      frames.push_back(f);
    }
    {  // ramp, a left-to-right prior at 13 with ALPHA_L 100: 13 wins by cost with
       // SAD 135 and 10 has SAD 0, so left to right is ambiguous while right to
       // left takes 10 alone
      Frame f = base_frame("prior_pull", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_ramp(f, 0, f.w);
      shift_right(f, 10, 0);
      set_gres(f, {5});
      make_prior(f, 0.0, 1.0, 0, std::vector<int>{13});
      for (auto& pr : f.prior) std::fill(pr.rl_v.begin(), pr.rl_v.end(), 0);
      f.alpha = 100;
      f.margin = 40;
      frames.push_back(f);
    }
    // Ramp at d = 0, a prior at 1 both ways with ALPHA_L 60: 1 wins by cost with
    // SAD 45 beside the SAD minimum at 0, range 0 .. 5, and the lowest far SAD
    // is 135 at 3, so the test sits at s1 + 90 and not at 0 + 90
    for (int n = 0; n < 2; n++) {
      Frame f = base_frame(n ? "pull_margin_over" : "pull_margin_exact", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_ramp(f, 0, f.w);
      shift_right(f, 0, 0);
      set_gres(f, {0});
      make_prior(f, 0.0, 1.0, 0, std::vector<int>{1});
      f.alpha = 60;
      f.margin = n ? 89 : 90;
      frames.push_back(f);
    }
    // Consistency rejects beside ambiguous blocks. Around blocks 8, 18 and 30
    // the left window gets noise and its old content is copied 12 columns to
    // the right, so left to right keeps 10 and right to left finds 22, both
    // unique. Columns 140 and up are flat.
    {
      Frame f = base_frame("reject_vs_ambiguous", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_texture(f, 0, f.w);
      paint_flat(f, 140, f.w, 70);
      shift_right(f, 10, 2);
      for (int b : {8, 18, 30}) {
        const int x = 4 * b + 2;
        copy_columns(f.L, f.w, f.h, x, 12);
        for (int y = 0; y < f.h; y++)
          for (int i = -4; i <= 4; i++) {
            uint8_t& v = f.L[y * f.w + x + i];
            v = (uint8_t)clampi(v + urand(-20, 20), 0, 255);
          }
      }
      set_gres(f, {5, 11});
      make_prior(f, 1.0, 0.0, 0, d10);
      frames.push_back(f);
    }
    {  // period 8 at d = 10 with a global candidate at 18: the range 16 .. 20 holds
       // only the alias at 18, and its guard 8 .. 28 brings in 10 and 26
      Frame f = base_frame("guard_alias", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_periodic(f, 0, f.w, 8);
      shift_right(f, 10, 0);
      set_gres(f, {9});
      make_prior(f, 1.0, 0.0, 0, d10);
      frames.push_back(f);
    }
    {  // ramp at d = 10 with a global candidate at 14: 12 wins in 12 .. 16 with
       // SAD 90, and the guard position 10 has SAD 0 but cannot win
      Frame f = base_frame("guard_ramp", 256, 32, 0);
      f.L.assign(f.w * f.h, 0);
      paint_ramp(f, 0, f.w);
      shift_right(f, 10, 0);
      set_gres(f, {7});
      make_prior(f, 1.0, 0.0, 0, d10);
      frames.push_back(f);
    }
  } else {
    Frame f = base_frame("random_full", 1920, 16, -20);
    std::vector<int> bands = {4, 60, 20, 200, 90, 30, 150, 8};
    make_images(f, bands, 3);
    make_gres(f, bands, 0.8, 1);
    make_prior(f, 0.25, 0.6, 1, bands);
    f.gnt_prob = 0.9;
    frames.push_back(f);
  }
  {  // worst case: two windows both ways on every block
    Frame f = base_frame("timing_split", WT, 32, 0);
    std::vector<int> bands = {0};
    make_images(f, bands, 2);
    f.gres.assign(f.h / 16, std::vector<Gres>(WT / 32));
    for (auto& row : f.gres)
      for (int b = 0; b < (int)row.size(); b++) row[b] = Gres{true, (b & 1) ? GCELLS - 1 : 0};
    make_prior(f, 0.0, 0.0, 0, bands);
    f.prior_delay = 2;
    f.timing = true;
    frames.push_back(f);
  }
  if (full_size) {  // two windows with the tile port refused one request in ten
    Frame f = base_frame("timing_contended", WT, 32, 0);
    std::vector<int> bands = {0};
    make_images(f, bands, 2);
    f.gres.assign(f.h / 16, std::vector<Gres>(WT / 32));
    for (auto& row : f.gres)
      for (int b = 0; b < (int)row.size(); b++) row[b] = Gres{true, (b & 1) ? GCELLS - 1 : 0};
    make_prior(f, 0.0, 0.0, 0, bands);
    f.prior_delay = 2;
    f.gnt_prob = 0.9;
    f.timing = true;
    frames.push_back(f);
  }
  {  // widest single window: candidates 2 and 29 give 32 positions on every block
    Frame f = base_frame("timing_single", WT, 32, 0);
    std::vector<int> bands = {10};
    make_images(f, bands, 2);
    f.gres.assign(f.h / 16, std::vector<Gres>(WT / 32));
    for (auto& row : f.gres)
      for (auto& g : row) g = Gres{true, 1};
    make_prior(f, 0.0, 1.0, 0, std::vector<int>{29});
    for (auto& pr : f.prior) std::fill(pr.rl_v.begin(), pr.rl_v.end(), 0);
    f.alpha = 0;
    f.prior_delay = 2;
    f.timing = true;
    frames.push_back(f);
  }
  {  // widest guarded window: candidates 10 and 21 give 16 positions and 8 guard
     // positions on each side
    Frame f = base_frame("timing_guard", WT, 32, 0);
    std::vector<int> bands = {10};
    make_images(f, bands, 2);
    f.gres.assign(f.h / 16, std::vector<Gres>(WT / 32));
    for (auto& row : f.gres)
      for (auto& g : row) g = Gres{true, 5};
    make_prior(f, 0.0, 1.0, 0, std::vector<int>{21});
    for (auto& pr : f.prior) std::fill(pr.rl_v.begin(), pr.rl_v.end(), 0);
    f.alpha = 0;
    f.prior_delay = 2;
    f.timing = true;
    frames.push_back(f);
  }
  // Row start rule. Block-row 1 is ambiguous, so rows 4 to 7 have no valid
  // block and finish in about two cycles a block, while the sweep of the row
  // two back gets almost no result RAM cycles. The first beat of the prior of
  // row 5 comes W_MAX/4 + 10 cycles after its request, the longest wait that
  // csd_tstore gives csd_lmatch and the bound csd_lmatch_chk asserts. The
  // prior of row 8 comes at a beat every 64 cycles, slower than the lanes take
  // blocks, so that it is the last thing row 8 waits for. Rows 4 to 7 have a
  // prior at 30 and the others at 10 with ALPHA_L 100. A row 8 that read row
  // 6's samples would then lose its kept blocks, and a row 5 written over row
  // 3 would clear row 3's.
  {
    Frame f = base_frame("row_start", WT, 48, 0);
    f.L.assign(f.w * f.h, 0);
    paint_ramp(f, 0, f.w);
    shift_right(f, 10, 0);
    set_gres(f, {5});
    for (auto& g : f.gres[1]) g = Gres{false, 0, true};
    make_prior(f, 0.0, 1.0, 0, std::vector<int>{10});
    for (int j = 4; j < 8; j++) {
      std::fill(f.prior[j].lr_d.begin(), f.prior[j].lr_d.end(), 30);
      std::fill(f.prior[j].rl_d.begin(), f.prior[j].rl_d.end(), 30);
    }
    f.alpha = 100;
    f.prior_delay = 2;
    f.prior_slow[5] = {W_MAX / 4 + 9, 1};
    f.prior_slow[8] = {W_MAX / 4 + 9, 64};
    frames.push_back(f);
  }
  // +frame=NAME runs that frame alone, without the checks over all frames
  const char* only_arg = Verilated::commandArgsPlusMatch("frame=");
  const std::string only = only_arg[0] ? std::string(only_arg).substr(7) : std::string();
  if (!only.empty()) {
    frames.erase(std::remove_if(frames.begin(), frames.end(),
                                [&](const Frame& f) { return f.name != only; }),
                 frames.end());
    if (frames.empty()) tb.error("no frame of that name");
    std::printf("frame %s alone, coverage over all frames not checked\n", only.c_str());
  }

  ModelStats total;
  int ooo_total = 0;
  bool timing_ok = true;
  for (size_t n = 0; n < frames.size(); n++) {
    Frame& f = frames[n];
    const Frame* next = n + 1 < frames.size() ? &frames[n + 1] : nullptr;
    Model m = run_model(f);
    int ooo = 0;
    std::vector<uint64_t> starts;
    RowTimes times;
    uint64_t release = 0, held_first = 0;
    uint64_t t0 = tb.cycle;
    int err0 = tb.errors;
    if (f.reset_before) tb.reset();
    bool done = tb.run_frame(f, next, m, ooo, starts, release, held_first, times);
    std::printf("frame %-14s W %4d H %3d OFFSET %4d: %5llu cycles, search %d keep %d reject %d "
                "ambiguous %d, split %d, few-legal %d, no-candidate %d, meetings %d, "
                "out-of-order writes %d, %s\n",
                f.name.c_str(), f.w, f.h, f.off, (unsigned long long)(tb.cycle - t0), m.st.search,
                m.st.keep, m.st.reject, m.st.ambiguous, m.st.split, m.st.few_legal, m.st.no_cand,
                m.st.meetings, ooo,
                tb.errors != err0 ? "MISMATCH" : (f.abort_row >= 0 ? "ok, abandoned" : "ok"));
    if (f.abort_row >= 0) std::printf("  abandoned after row %d, counts above are for the whole frame\n",
                                      f.abort_row - 1);
    total.split += m.st.split;
    total.few_legal += m.st.few_legal;
    total.no_cand += m.st.no_cand;
    total.meetings += m.st.meetings;
    total.range_zero += m.st.range_zero;
    total.range_dmax += m.st.range_dmax;
    total.rl_none += m.st.rl_none;
    total.prior_none_rows += m.st.prior_none_rows;
    total.prior_lr_used += m.st.prior_lr_used;
    total.prior_rl_used += m.st.prior_rl_used;
    const ModelStats& u = m.st;
    std::printf("  uniqueness: not unique lr %d rl %d, flat %d, far tie %d, adjacent tie kept %d, "
                "at margin %d, over margin %d, other window %d, window gap %d and %d, lr only %d, "
                "rl only %d, unique by cost only %d, winner off the SAD minimum kept %d, "
                "SAD minimum far %d, ambiguous and far apart %d; vetoed %d, ambiguous neighbour %d\n",
                u.lr_not_unique, u.rl_not_unique, u.flat, u.far_tie, u.adj_tie_kept, u.at_margin,
                u.over_margin, u.other_window, u.window_gap, u.window_gap_back, u.lr_only,
                u.rl_only, u.cost_only, u.off_min_kept, u.min_far, u.far_ambiguous, u.vetoed,
                u.amb_neighbour);
    std::printf("  guard: not unique through a guard position alone lr %d rl %d, guard under the "
                "winner %d, cut at 0 or D_MAX %d, guard outside the line %d\n",
                u.guard_lr, u.guard_rl, u.guard_below, u.guard_cut, u.guard_illegal);
    total.lr_not_unique += u.lr_not_unique;
    total.rl_not_unique += u.rl_not_unique;
    total.vetoed += u.vetoed;
    total.above_cand += u.above_cand;
    total.edge_drop += u.edge_drop;
    total.amb_neighbour += u.amb_neighbour;
    total.cost_only += u.cost_only;
    total.off_min_kept += u.off_min_kept;
    total.min_far += u.min_far;
    total.far_ambiguous += u.far_ambiguous;
    total.guard_lr += u.guard_lr;
    total.guard_rl += u.guard_rl;
    total.guard_below += u.guard_below;
    total.guard_cut += u.guard_cut;
    total.guard_illegal += u.guard_illegal;
    if (u.search != u.keep + u.reject + u.ambiguous + u.edge_drop)
      tb.error("model left a searched block uncounted");
    if (u.above_cand > 0 || u.edge_drop > 0)
      std::printf("  global candidates from the block-row above %d, kept pairs dropped against the row above %d\n",
                  u.above_cand, u.edge_drop);

    // Directed frames: the reference model must see the case each was built for
    auto want = [&](bool cond, const char* what) {
      if (!cond) {
        char buf[200];
        std::snprintf(buf, sizeof buf, "frame %s does not show %s", f.name.c_str(), what);
        tb.error(buf);
      }
    };
    if (f.name == "flat") {
      want(u.search > 0 && u.keep == 0 && u.reject == 0, "every searched block ambiguous");
      want(u.flat > 0, "a flat window");
    } else if (f.name == "periodic") {
      want(u.far_tie > u.search / 2, "a far exact tie in most blocks");
    } else if (f.name == "adjacent_tie") {
      want(u.adj_tie_kept > u.search / 2, "an adjacent tie kept in most blocks");
    } else if (f.name == "margin_exact") {
      want(u.at_margin > u.search / 2, "the runner-up at c1 + MARGIN_L in most blocks");
    } else if (f.name == "margin_over") {
      want(u.over_margin > u.search / 2 && u.keep > u.search / 2,
           "the runner-up at c1 + MARGIN_L + 1 kept in most blocks");
    } else if (f.name == "margin_zero") {
      want(f.margin == 0 && u.flat > 0 && u.far_tie > 0 && u.keep > 0,
           "flat and tied blocks rejected and textured ones kept at MARGIN_L 0");
    } else if (f.name == "two_windows") {
      want(u.split > 0 && u.window_gap > 0 && u.window_gap_back > 0 && u.other_window > 0,
           "a runner-up in the other window, across the gap both ways");
    } else if (f.name == "one_way") {
      want(u.lr_only > 0 && u.rl_only > 0, "one direction alone not unique, both ways");
    } else if (f.name == "veto") {
      want(u.vetoed > 0 && u.amb_neighbour > 0, "a vetoed block and an ambiguous neighbour");
    } else if (f.name == "prior_flat") {
      want(u.flat > u.search / 2 && u.cost_only > u.search / 2 && u.keep == 0 && u.reject == 0,
           "flat blocks unique by cost alone, none kept or counted as rejects");
    } else if (f.name == "prior_pull") {
      want(u.min_far > u.search / 2 && u.cost_only > u.search / 2 &&
               u.far_ambiguous > u.search / 2 && u.keep == 0 && u.reject == 0,
           "the SAD minimum far from the cost winner, ambiguous and not counted as rejects");
    } else if (f.name == "pull_margin_exact") {
      want(u.at_margin > u.search / 2 && u.cost_only > u.search / 2 && u.keep == 0,
           "the lowest far SAD at s1 + MARGIN_L in most blocks, none kept");
    } else if (f.name == "pull_margin_over") {
      want(u.over_margin > u.search / 2 && u.off_min_kept > u.search / 2,
           "the winner beside the SAD minimum kept in most blocks");
    } else if (f.name == "guard_alias") {
      want(u.guard_lr > u.search / 2 && u.guard_rl > 0 && u.keep == 0,
           "the alias kept out by a guard position in most blocks, both ways");
    } else if (f.name == "guard_ramp") {
      want(u.guard_below > u.search / 2 && u.guard_lr > u.search / 2 && u.keep == 0,
           "a guard position under the winner's SAD that never wins");
    } else if (f.name == "reject_vs_ambiguous") {
      want(u.reject >= 8 && u.ambiguous >= 8 && u.keep > 0,
           "at least eight consistency rejects and eight ambiguous blocks");
    }
    if (f.name == "row_start" && done) {
      // Each wait must have been the last one before some row start
      const int NB = f.w / 4;
      int sweep_row = -1, prior_row = -1;
      for (int r = 2; r < (int)times.start.size(); r++) {
        const uint64_t sweep = times.sent[r - 2], prior = times.prior[r], done_prev = times.done[r - 1];
        if (sweep_row < 0 && sweep > done_prev + NB && sweep > prior) sweep_row = r;
        if (prior_row < 0 && prior > std::max(done_prev, sweep) + NB) prior_row = r;
      }
      int lr_kept3 = 0, lr_kept8 = 0, valid4 = 0;
      for (int b = 0; b < NB; b++) {
        lr_kept3 += m.rows[3][b].lrk;
        lr_kept8 += m.rows[8][b].lrk;
        valid4 += m.rows[4][b].lrk || m.rows[4][b].rlk;
      }
      want(valid4 == 0 && lr_kept3 >= NB / 8 && lr_kept8 >= NB / 8,
           "no valid block in row 4 and kept blocks in rows 3 and 8");
      want(sweep_row >= 0, "a row held by the sweep of the row two back");
      want(prior_row >= 0, "a row held by its own prior");
      if (sweep_row >= 0) {
        const int r = sweep_row;
        std::printf("  row %d: row %d done %llu cycles after it started, sweep of row %d out %llu "
                    "cycles later, row %d started %llu cycles after row %d\n",
                    r, r - 1, (unsigned long long)(times.done[r - 1] - times.start[r - 1]), r - 2,
                    (unsigned long long)(times.sent[r - 2] - times.done[r - 1]), r,
                    (unsigned long long)(times.start[r] - times.start[r - 1]), r - 1);
      }
      if (prior_row >= 0) {
        const int r = prior_row;
        std::printf("  row %d: prior complete %llu cycles after row %d was done and the sweep of "
                    "row %d out, row %d started %llu cycles after row %d\n",
                    r, (unsigned long long)(times.prior[r] - std::max(times.done[r - 1], times.sent[r - 2])),
                    r - 1, r - 2, r, (unsigned long long)(times.start[r] - times.start[r - 1]), r - 1);
      }
    }
    ooo_total += ooo;
    if (!done) break;
    if (f.free_mode == 2) {
      if (!release || held_first < release) {
        tb.error("free mark did not hold the row back");
      } else {
        std::printf("  row %d released at cycle %llu, first beat at %llu\n", f.hold_row,
                    (unsigned long long)release, (unsigned long long)held_first);
      }
    }
    if (f.timing) {
      // steady rows: first beat to first beat
      uint64_t worst = 0;
      for (int j = 1; j + 1 < (int)starts.size(); j++) worst = std::max(worst, starts[j + 1] - starts[j]);
      double per_block = (double)worst / ((double)(f.w / 4) / LANES);
      std::printf("  %s: worst row period %llu cycles, %.1f cycles per block per lane (budget %d)\n",
                  f.name.c_str(), (unsigned long long)worst, per_block, BUDGET);
      if (per_block > BUDGET) timing_ok = false;
    }
  }

  // Every listed case must have happened
  if (!full_size && only.empty()) {
    if (total.split == 0) tb.error("no block searched with two windows");
    if (total.few_legal == 0) tb.error("no block with fewer than four legal positions");
    if (total.no_cand == 0) tb.error("no block without a candidate");
    if (total.meetings == 0) tb.error("no right-to-left meeting");
    if (total.range_zero == 0) tb.error("no range at d = 0");
    if (total.range_dmax == 0) tb.error("no range at d = D_MAX");
    if (ooo_total == 0) tb.error("lanes never finished out of order");
    if (total.prior_none_rows == 0) tb.error("no prior row answered with none");
    if (total.prior_lr_used == 0) tb.error("no valid left-to-right prior sample used");
    if (total.prior_rl_used == 0) tb.error("no valid right-to-left prior sample used");
    if (total.lr_not_unique == 0) tb.error("no left-to-right direction failed the uniqueness test");
    if (total.rl_not_unique == 0) tb.error("no right-to-left direction failed the uniqueness test");
    if (total.vetoed == 0) tb.error("no block vetoed by its global block");
    if (total.above_cand == 0) tb.error("no global candidate from the block-row above");
    if (total.edge_drop == 0) tb.error("no kept pair dropped against the row above");
    if (total.amb_neighbour == 0) tb.error("no block searched beside an ambiguous global block");
    if (total.cost_only == 0) tb.error("no direction unique by cost but not by SAD");
    if (total.off_min_kept == 0) tb.error("no pair kept with a winner off its SAD minimum");
    if (total.min_far == 0) tb.error("no SAD minimum two or more from the cost winner");
    if (total.far_ambiguous == 0) tb.error("no ambiguous block with winners far apart");
    if (total.guard_lr == 0 || total.guard_rl == 0)
      tb.error("no direction made ambiguous by a guard position alone, both ways");
    if (total.guard_below == 0) tb.error("no guard position under the winner's SAD");
    if (total.guard_cut == 0) tb.error("no guard cut short at d = 0 or D_MAX");
    if (total.guard_illegal == 0) tb.error("no guard position outside the line");
  }
  if (!timing_ok) tb.error("worst-case row over its budget");

  delete top;
  std::printf("%d errors\n", tb.errors);
  return tb.errors ? 1 : 0;
}
