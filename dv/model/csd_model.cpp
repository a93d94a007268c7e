// Frame-level sequencing of the reference model

#include "csd_model.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

namespace csd {

namespace {

constexpr int kNoPrior = 255;
constexpr int kPriorMax = 254;
constexpr uint32_t kBlackPixel = (512u << 10) | 64u;

// OFFSET >>> 1
int floor_half(int v) { return v >= 0 ? v / 2 : -((-v + 1) / 2); }

}  // namespace

Model::Model(const Build& build) : build_(build) { reset(); }

void Model::reset() {
  prior_lr_.clear();
  prior_rl_.clear();
  prior_w_ = -1;
  prior_h_ = -1;
  prior_offset_ = 0;
  prior_ok_ = false;
  prev_textured_ = -1;
  parity_ = 0;
}

FrameResult Model::run_frame(const Regs& regs, const Frame& frame, const FrameCtl& ctl) {
  const int width = regs.width;
  const int height = regs.height;
  const int offset = regs.offset;
  const int d_max = build_.d_max;
  if (width <= 0 || width % 32 != 0 || width > build_.w_max || height <= 0 || height % 16 != 0 ||
      height > build_.h_max) {
    throw std::invalid_argument("frame size outside the build");
  }
  if (frame.width != width || frame.lines < 1 ||
      frame.left.size() < static_cast<size_t>(frame.lines) * width ||
      frame.right.size() < static_cast<size_t>(frame.lines) * width) {
    throw std::invalid_argument("frame data does not match FRAME_W");
  }
  const int lines = std::min(frame.lines, height);
  const int parity = parity_;
  parity_ ^= 1;

  // A frame cut short is estimated over its complete block-rows only
  const bool truncated = lines < height;
  const int brows = truncated ? lines / 16 : height / 16;
  const int fine_rows = 4 * brows;
  const int path_lines = truncated ? lines : height;
  const int gblocks = width / 32;
  const int fblocks = width / 4;

  FrameResult res;
  Stats& st = res.stats;

  const stage::Plane lum_l = stage::luma(frame.left, width, lines);
  const stage::Plane lum_r = stage::luma(frame.right, width, lines);
  const stage::Plane dec_l = stage::decimate(lum_l);
  const stage::Plane dec_r = stage::decimate(lum_r);

  // Prior of this frame
  const bool have_prior = regs.prior_en && prior_ok_ && prior_w_ == width && prior_h_ == height &&
                          prior_offset_ == offset;
  std::vector<uint8_t> row_prior(fine_rows, have_prior ? 1 : 0);
  if (have_prior) {
    for (int j : ctl.late_prior_rows) {
      if (j >= 0 && j < fine_rows) {
        row_prior[j] = 0;
        ++st.late_prior;
      }
    }
    for (int j : ctl.prior_error_rows) {
      if (j >= 0 && j < fine_rows && !ctl.late_prior_rows.count(j)) {
        row_prior[j] = 0;
        ++st.dram_err;
      }
    }
  }
  res.detail.prior_used = have_prior;
  auto prior_at = [&](const std::vector<uint8_t>& field, int j, int col, int* v) {
    if (!row_prior[j]) return false;
    const int s = field[static_cast<size_t>(j) * fblocks + col];
    if (s == kNoPrior) return false;
    *v = s;
    return true;
  };

  // Interest, cleanup and mask
  const bool mask_on = prev_textured_ >= 0 && regs.mask_min <= prev_textured_ &&
                       prev_textured_ <= regs.mask_max;
  res.detail.mask_on = mask_on;
  std::vector<stage::Peak> peaks(static_cast<size_t>(brows) * gblocks);
  std::vector<uint8_t> raw(peaks.size());
  for (int g = 0; g < brows; ++g) {
    for (int b = 0; b < gblocks; ++b) {
      const size_t i = static_cast<size_t>(g) * gblocks + b;
      peaks[i] = stage::block_peak(dec_l, g, b);
      raw[i] = peaks[i].value >= regs.tex_thresh ? 1 : 0;
    }
  }
  const std::vector<uint8_t> cls = stage::clean_classes(raw, gblocks, brows);
  for (int g = 0; g < brows; ++g) {
    for (int b = 0; b < gblocks; ++b) {
      const size_t i = static_cast<size_t>(g) * gblocks + b;
      PeakTx t{};
      t.frame = parity;
      t.brow = g;
      t.block = b;
      t.last = b == gblocks - 1;
      t.mask_on = mask_on;
      t.textured = cls[i] != 0;
      t.search = t.textured || !mask_on;
      t.row = peaks[i].row;
      t.col = peaks[i].col;
      st.textured += t.textured ? 1 : 0;
      res.peaks.push_back(t);
    }
  }

  // Global matching
  const int offd = floor_half(offset);
  std::vector<uint8_t> g_lr_kept(peaks.size(), 0), g_rl_kept(peaks.size(), 0), g_amb(peaks.size(), 0);
  std::vector<int> g_lr_k(peaks.size(), 0), g_rl_k(peaks.size(), 0);
  for (int g = 0; g < brows; ++g) {
    const int prow = 4 * g + 2;
    for (int b = 0; b < gblocks; ++b) {
      const size_t i = static_cast<size_t>(g) * gblocks + b;
      if (!res.peaks[i].search) continue;
      ++st.g_search;
      const int xp = 16 * b + peaks[i].col;
      const int yp = 16 * g + peaks[i].row;
      int pl = 0;
      const bool plv = prior_at(prior_lr_, prow, xp >> 1, &pl);
      const stage::Winner w1 = stage::global_search(dec_l, dec_r, xp, yp, 1, offd, build_.gcells(),
                                                    regs.alpha_g, plv, pl, regs.margin_g);
      if (!w1.found) continue;
      const int xr = xp - w1.pos - offd;
      int pr = 0;
      const bool prv = prior_at(prior_rl_, prow, xr >> 1, &pr);
      const stage::Winner w2 = stage::global_search(dec_r, dec_l, xr, yp, -1, offd, build_.gcells(),
                                                    regs.alpha_g, prv, pr, regs.margin_g);
      const stage::Verdict v = stage::judge_pair(w1, w2);
      g_amb[i] = v.ambiguous;
      res.detail.g_ambiguous += v.ambiguous;
      st.g_reject += v.reject;
      if (v.kept) {
        ++st.g_keep;
        g_lr_kept[i] = 1;
        g_lr_k[i] = w1.pos;
        const size_t ri = static_cast<size_t>(g) * gblocks + (xr >> 4);
        if (!g_rl_kept[ri] || w2.pos > g_rl_k[ri]) g_rl_k[ri] = w2.pos;
        g_rl_kept[ri] = 1;
      }
    }
  }
  for (int g = 0; g < brows; ++g) {
    for (int b = 0; b < gblocks; ++b) {
      const size_t i = static_cast<size_t>(g) * gblocks + b;
      GresTx t{};
      t.frame = parity;
      t.brow = g;
      t.block = b;
      t.last = b == gblocks - 1;
      t.lr_kept = g_lr_kept[i] != 0;
      t.lr_k = g_lr_k[i];
      t.rl_kept = g_rl_kept[i] != 0;
      t.rl_k = g_rl_k[i];
      t.amb = g_amb[i] != 0;
      res.gres.push_back(t);
    }
  }

  // Local matching
  const size_t fsize = static_cast<size_t>(fine_rows) * fblocks;
  std::vector<uint8_t> s_lr_kept(fsize, 0), s_rl_kept(fsize, 0);
  std::vector<int> s_lr_d(fsize, 0), s_rl_d(fsize, 0);
  for (int j = 0; j < fine_rows; ++j) {
    const int g = j >> 2;
    const int y = 4 * j + 2;
    for (int b = 0; b < fblocks; ++b) {
      const int x = 4 * b + 2;
      int pl = 0;
      const bool plv = prior_at(prior_lr_, j, b, &pl);
      const stage::Span cand = stage::local_candidates(g_lr_kept, g_lr_k, gblocks, s_lr_kept, s_lr_d,
                                                       fblocks, j, b, plv, pl);
      if (!cand.any) continue;
      if (g_amb[static_cast<size_t>(g) * gblocks + (b >> 3)]) {
        ++res.detail.l_vetoed;
        continue;
      }

      const std::vector<int> pos = stage::local_positions(cand.min, cand.max, d_max);
      const std::vector<int> guard = stage::local_guard(pos, d_max);
      if (stage::legal_count(x, 1, offset, width, pos) < 4) continue;
      ++st.l_search;
      if (pos.size() == 32 && pos[16] != pos[15] + 1) ++res.detail.split_windows;
      const stage::Span own = stage::local_candidates(g_lr_kept, g_lr_k, gblocks, s_lr_kept, s_lr_d,
                                                      fblocks, j, b, plv, pl, false);
      if (!own.any || own.min != cand.min || own.max != cand.max) ++res.detail.l_global_above;
      const stage::Winner w1 =
          stage::local_search(lum_l, lum_r, x, y, 1, offset, pos, regs.alpha_l, plv, pl, regs.margin_l,
                              guard);
      const int xr = x - w1.pos - offset;
      int pr = 0;
      const bool prv = prior_at(prior_rl_, j, xr >> 2, &pr);
      const stage::Winner w2 =
          stage::local_search(lum_r, lum_l, xr, y, -1, offset, pos, regs.alpha_l, prv, pr, regs.margin_l,
                              guard);
      const stage::Verdict v = stage::judge_pair(w1, w2);
      res.detail.l_ambiguous += v.ambiguous;
      st.l_reject += v.reject;
      if (!v.kept) continue;

      // a pair that leaves the row above counts as searched only
      if (stage::leaves_row_above(s_lr_kept, s_lr_d, fblocks, j, b, w1.pos)) {
        ++res.detail.l_dropped;
        continue;
      }
      ++st.l_keep;
      const size_t i = static_cast<size_t>(j) * fblocks + b;
      s_lr_kept[i] = 1;
      s_lr_d[i] = w1.pos;
      const size_t ri = static_cast<size_t>(j) * fblocks + (xr >> 2);
      if (!s_rl_kept[ri] || w2.pos > s_rl_d[ri]) s_rl_d[ri] = w2.pos;
      s_rl_kept[ri] = 1;
    }
  }
  for (int j = 0; j < fine_rows; ++j) {
    for (int b = 0; b < fblocks; ++b) {
      const size_t i = static_cast<size_t>(j) * fblocks + b;
      SparseTx t{};
      t.frame = parity;
      t.row = j;
      t.col = b;
      t.last = b == fblocks - 1;
      t.lr_kept = s_lr_kept[i] != 0;
      t.lr_d = s_lr_d[i];
      t.rl_kept = s_rl_kept[i] != 0;
      t.rl_d = s_rl_d[i];
      res.sparse.push_back(t);
    }
  }

  // Dense fields
  std::vector<stage::Field> fill_l(fine_rows), fill_r(fine_rows);
  for (int j = 0; j < fine_rows; ++j) {
    const size_t base = static_cast<size_t>(j) * fblocks;
    const std::vector<uint8_t> kl(s_lr_kept.begin() + base, s_lr_kept.begin() + base + fblocks);
    const std::vector<int> dl(s_lr_d.begin() + base, s_lr_d.begin() + base + fblocks);
    const std::vector<uint8_t> kr(s_rl_kept.begin() + base, s_rl_kept.begin() + base + fblocks);
    const std::vector<int> dr(s_rl_d.begin() + base, s_rl_d.begin() + base + fblocks);
    fill_l[j] = stage::fill_row(kl, dl, width, d_max);
    fill_r[j] = stage::fill_row(kr, dr, width, d_max);
  }
  FrameDetail& det = res.detail;
  det.ml.resize(fine_rows);
  det.mr.resize(fine_rows);
  for (int j = 0; j < fine_rows; ++j) {
    det.ml[j] = stage::median_row(fill_l, j, true);
    det.mr[j] = stage::median_row(fill_r, j, false);
  }
  std::vector<uint8_t> next_lr(fsize, kNoPrior), next_rl(fsize, kNoPrior);
  for (int j = 0; j < fine_rows; ++j) {
    for (int b = 0; b < fblocks; ++b) {
      const int x = 4 * b + 2;
      PriorTx t{};
      t.frame = parity;
      t.row = j;
      t.col = b;
      t.last = b == fblocks - 1;
      t.none = false;
      t.lr_valid = det.ml[j].flag[x] != 0;
      t.lr_d = det.ml[j].value[x];
      t.rl_valid = det.mr[j].flag[x] != 0;
      t.rl_d = det.mr[j].value[x];
      res.dense.push_back(t);
      const size_t i = static_cast<size_t>(j) * fblocks + b;
      if (t.lr_valid) next_lr[i] = static_cast<uint8_t>(std::min(t.lr_d, kPriorMax));
      if (t.rl_valid) next_rl[i] = static_cast<uint8_t>(std::min(t.rl_d, kPriorMax));
    }
  }

  // Fusion and base paths
  det.fused.resize(fine_rows);
  det.base.resize(fine_rows);
  for (int j = 0; j < fine_rows; ++j) {
    det.fused[j] = stage::fuse_row(det.ml[j], det.mr[j], offset);
    det.base[j] = stage::base_path(det.fused[j].r);
    for (int x = 0; x < width; ++x) {
      FusedTx t{};
      t.frame = parity;
      t.row = j;
      t.x = x;
      t.last = x == width - 1;
      t.r = det.fused[j].r[x];
      t.flag = det.fused[j].flag[x] != 0;
      res.fused.push_back(t);
    }
  }

  // Line paths
  const int words = (2 * width - 2 + 31) / 32;
  const int flag_words = width / 32;
  det.line_cmds.resize(path_lines);
  det.line_flags.resize(path_lines);
  for (int y = 0; y < path_lines && fine_rows > 0; ++y) {
    int ja = 0, a = 0;
    if (y > 2) {
      ja = (y - 2) >> 2;
      a = (y - 2) & 3;
    }
    if (ja >= fine_rows - 1) {
      ja = fine_rows - 1;
      a = 0;
    }
    const stage::Fused& row_a = det.fused[ja];
    const stage::Fused& row_b = det.fused[a == 0 ? ja : ja + 1];
    det.line_cmds[y] = a == 0 ? det.base[ja] : stage::interp_path(det.base[ja], det.base[ja + 1], a);
    det.line_flags[y] =
        stage::pack_bits(stage::line_flags(row_a.r, row_a.flag, row_b.r, row_b.flag, a), flag_words);
    const std::vector<uint32_t> packed = stage::pack_bits(det.line_cmds[y], words);
    for (int w = 0; w < words; ++w) {
      PathWordTx t{};
      t.frame = parity;
      t.line = y;
      t.index = w;
      t.last = w == words - 1;
      t.cmds = packed[w];
      res.paths.push_back(t);
    }
  }

  // Eye lines
  for (int e = 0; e < 2; ++e) {
    const stage::Eye eye = stage::eye_params(e, regs.eye_x, regs.eye_dist, regs.dmax);
    for (int y = 0; y < lines; ++y) {
      EyeLine line;
      line.frame = parity;
      line.line = y;
      // Without a complete block-row there is no path, so every line is late
      line.err = (ctl.bad && y >= ctl.bad_line) || fine_rows == 0;
      if (fine_rows > 0) {
        line.pix = stage::render_line(det.line_cmds[y], eye, regs.dmax,
                                      &frame.left[static_cast<size_t>(y) * width],
                                      &frame.right[static_cast<size_t>(y) * width], width);
      } else {
        line.pix.assign(width, kBlackPixel);
      }
      res.eye[e].push_back(std::move(line));
    }
  }

  // State for the next frame
  prev_textured_ = st.textured;
  prior_lr_ = std::move(next_lr);
  prior_rl_ = std::move(next_rl);
  prior_w_ = width;
  prior_h_ = height;
  prior_offset_ = offset;
  // the prior is written only while the frame's own enable is set
  prior_ok_ = regs.prior_en && !ctl.prior_write_failed && !truncated;
  return res;
}

}  // namespace csd
