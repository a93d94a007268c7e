// Stage arithmetic of the reference model

#include "csd_stages.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

namespace csd {
namespace stage {

namespace {

int clampi(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

// Block geometry of the interest operator, in decimated pixels
constexpr int kBlock = 16;
constexpr int kPeakRowFirst = 4;
constexpr int kPeakRowLast = 12;

// Window sizes
constexpr int kGlobalHalfW = 8;
constexpr int kGlobalHalfH = 4;
constexpr int kLocalHalfW = 4;
constexpr int kLocalHalfH = 2;
constexpr int kOneWindow = 32;
constexpr int kSplitWindow = 16;
constexpr int kRowAboveSlack = 4;

}  // namespace

Plane luma(const std::vector<uint32_t>& words, int width, int lines) {
  Plane p;
  p.width = width;
  p.lines = lines;
  p.pix.resize(static_cast<size_t>(width) * lines);
  for (size_t i = 0; i < p.pix.size(); ++i) p.pix[i] = static_cast<uint8_t>((words[i] & 0x3ff) >> 2);
  return p;
}

Plane decimate(const Plane& luma) {
  Plane d;
  d.width = luma.width / 2;
  d.lines = luma.lines;
  d.pix.resize(static_cast<size_t>(d.width) * d.lines);
  for (int y = 0; y < d.lines; ++y) {
    const uint8_t* row = &luma.pix[static_cast<size_t>(y) * luma.width];
    for (int x = 0; x < d.width; ++x) {
      d.pix[static_cast<size_t>(y) * d.width + x] =
          static_cast<uint8_t>((row[2 * x] + row[2 * x + 1] + 1) >> 1);
    }
  }
  return d;
}

int interest(const Plane& dec, int x, int y) {
  int hs = 0, vs = 0, d1 = 0, d2 = 0;
  for (int i = -2; i <= 1; ++i) {
    hs += std::abs(dec.at(x + i, y) - dec.at(x + i + 1, y));
    vs += std::abs(dec.at(x, y + i) - dec.at(x, y + i + 1));
    d1 += std::abs(dec.at(x + i, y + i) - dec.at(x + i + 1, y + i + 1));
    d2 += std::abs(dec.at(x + i, y - i) - dec.at(x + i + 1, y - i - 1));
  }
  return std::max(std::max(hs, vs), std::max(d1, d2));
}

Peak block_peak(const Plane& dec, int g, int b) {
  Peak best;
  best.value = -1;
  for (int row = kPeakRowFirst; row <= kPeakRowLast; ++row) {
    for (int col = 0; col < kBlock; ++col) {
      const int v = interest(dec, kBlock * b + col, kBlock * g + row);
      if (v > best.value) {
        best.value = v;
        best.row = row;
        best.col = col;
      }
    }
  }
  return best;
}

std::vector<uint8_t> clean_classes(const std::vector<uint8_t>& raw, int blocks, int brows) {
  std::vector<uint8_t> out(raw.size());
  for (int g = 0; g < brows; ++g) {
    for (int b = 0; b < blocks; ++b) {
      int n = 0, t = 0;
      auto visit = [&](int gg, int bb) {
        if (gg < 0 || gg >= brows || bb < 0 || bb >= blocks) return;
        ++n;
        t += raw[static_cast<size_t>(gg) * blocks + bb] ? 1 : 0;
      };
      visit(g, b - 1);
      visit(g, b + 1);
      visit(g - 1, b - 1);
      visit(g - 1, b);
      visit(g - 1, b + 1);
      const bool cls = raw[static_cast<size_t>(g) * blocks + b] != 0;
      bool next = cls;
      if (n > 0) {
        if (cls && t == 0) next = false;
        if (!cls && t == n) next = true;
      }
      out[static_cast<size_t>(g) * blocks + b] = next ? 1 : 0;
    }
  }
  return out;
}

Winner pick_winner(const std::vector<int>& positions, const std::vector<int>& costs,
                   const std::vector<int>& sads, int margin) {
  Winner w;

  // positions rise, so a strict compare keeps the lower one on a tie
  for (size_t i = 0; i < positions.size(); ++i) {
    if (!w.found || costs[i] < w.cost) {
      w.found = true;
      w.pos = positions[i];
      w.cost = costs[i];
      w.sad = sads[i];
    }
  }

  // uniqueness on the SAD alone, around the cost winner
  for (size_t i = 0; i < positions.size() && w.found; ++i) {
    if (std::abs(positions[i] - w.pos) >= 2 && sads[i] <= w.sad + margin) w.unique = false;
  }
  return w;
}

Verdict judge_pair(const Winner& forward, const Winner& backward) {
  Verdict v;
  if (!forward.found) return v;
  if (!backward.found) throw std::logic_error("right-to-left search without a legal position");
  v.ambiguous = !forward.unique || !backward.unique;
  if (v.ambiguous) return v;
  v.kept = std::abs(forward.pos - backward.pos) <= 1;
  v.reject = !v.kept;
  return v;
}

Winner global_search(const Plane& ref, const Plane& other, int xc, int yc, int sign, int offd,
                     int gcells, int alpha, bool prior_valid, int prior, int margin) {
  std::vector<int> positions, costs, sads;
  for (int k = 0; k < gcells; ++k) {
    const int oc = xc - sign * (k + offd);
    if (oc < 0 || oc > other.width - 1) continue;
    int sad = 0;
    for (int j = -kGlobalHalfH; j < kGlobalHalfH; ++j) {
      for (int i = -kGlobalHalfW; i < kGlobalHalfW; ++i) {
        sad += std::abs(ref.at(xc + i, yc + j) - other.at(oc + i, yc + j));
      }
    }
    positions.push_back(k);
    sads.push_back(sad);
    costs.push_back(sad + (prior_valid ? alpha * std::abs(2 * k - prior) : 0));
  }
  return pick_winner(positions, costs, sads, margin);
}

std::vector<int> local_positions(int cand_min, int cand_max, int d_max) {
  int lo = cand_min - 2;
  int hi = cand_max + 2;
  if (lo < 0) {
    hi -= lo;
    lo = 0;
  }
  if (hi > d_max) {
    lo -= hi - d_max;
    hi = d_max;
    if (lo < 0) lo = 0;
  }
  std::vector<int> pos;
  if (hi - lo + 1 <= kOneWindow) {
    for (int d = lo; d <= hi; ++d) pos.push_back(d);
  } else {
    for (int d = lo; d < lo + kSplitWindow; ++d) pos.push_back(d);
    for (int d = hi - kSplitWindow + 1; d <= hi; ++d) pos.push_back(d);
  }
  return pos;
}

std::vector<int> local_guard(const std::vector<int>& positions, int d_max) {
  if (d_max < kOneWindow - 1) throw std::invalid_argument("D_MAX below 31 has no room for the guard window");
  std::vector<int> guard;
  if (positions.empty()) return guard;
  const int lo = positions.front();
  const int hi = positions.back();
  const int span = hi - lo + 1;
  if (span != static_cast<int>(positions.size()) || span > kOneWindow) return guard;
  int wlo = std::max(0, lo - ((kOneWindow - span) >> 1));
  if (wlo + kOneWindow - 1 > d_max) wlo = d_max - kOneWindow + 1;
  for (int d = wlo; d < lo; ++d) guard.push_back(d);
  for (int d = hi + 1; d < wlo + kOneWindow; ++d) guard.push_back(d);
  return guard;
}

Span local_candidates(const std::vector<uint8_t>& g_kept, const std::vector<int>& g_k, int gblocks,
                      const std::vector<uint8_t>& l_kept, const std::vector<int>& l_d, int fblocks,
                      int j, int b, bool prior_valid, int prior, bool global_above) {
  Span s;
  auto add = [&s](int c) {
    s.min = s.any ? std::min(s.min, c) : c;
    s.max = s.any ? std::max(s.max, c) : c;
    s.any = true;
  };

  // global results of this block-row and the one above
  const int g = j >> 2;
  for (int gg = global_above ? g - 1 : g; gg <= g; ++gg) {
    if (gg < 0) continue;
    for (int gb = (b >> 3) - 1; gb <= (b >> 3) + 1; ++gb) {
      if (gb < 0 || gb >= gblocks) continue;
      const size_t i = static_cast<size_t>(gg) * gblocks + gb;
      if (g_kept[i]) add(2 * g_k[i]);
    }
  }

  // local results of the fine row above
  if (j > 0) {
    for (int nb = b - 1; nb <= b + 1; ++nb) {
      if (nb < 0 || nb >= fblocks) continue;
      const size_t i = static_cast<size_t>(j - 1) * fblocks + nb;
      if (l_kept[i]) add(l_d[i]);
    }
  }

  if (prior_valid) add(prior);
  return s;
}

bool leaves_row_above(const std::vector<uint8_t>& l_kept, const std::vector<int>& l_d, int fblocks,
                      int j, int b, int d1) {
  if (j == 0) return false;
  for (int nb = b - 1; nb <= b + 1; ++nb) {
    if (nb < 0 || nb >= fblocks) continue;
    const size_t i = static_cast<size_t>(j - 1) * fblocks + nb;
    if (l_kept[i] && std::abs(l_d[i] - d1) > kRowAboveSlack) return true;
  }
  return false;
}

int legal_count(int xc, int sign, int offset, int width, const std::vector<int>& positions) {
  int n = 0;
  for (int d : positions) {
    const int oc = xc - sign * (d + offset);
    if (oc >= 0 && oc <= width - 1) ++n;
  }
  return n;
}

Winner local_search(const Plane& ref, const Plane& other, int xc, int yc, int sign, int offset,
                    const std::vector<int>& positions, int alpha, bool prior_valid, int prior,
                    int margin, const std::vector<int>& guard) {
  auto local_sad = [&](int oc) {
    int sad = 0;
    for (int j = -kLocalHalfH; j <= kLocalHalfH; ++j) {
      for (int i = -kLocalHalfW; i <= kLocalHalfW; ++i) {
        sad += std::abs(ref.at(xc + i, yc + j) - other.at(oc + i, yc + j));
      }
    }
    return sad;
  };

  std::vector<int> legal, costs, sads;
  for (int d : positions) {
    const int oc = xc - sign * (d + offset);
    if (oc < 0 || oc > other.width - 1) continue;
    const int sad = local_sad(oc);
    legal.push_back(d);
    sads.push_back(sad);
    costs.push_back(sad + (prior_valid ? alpha * std::abs(d - prior) : 0));
  }
  Winner w = pick_winner(legal, costs, sads, margin);

  // guard positions are rivals only
  for (int d : guard) {
    const int oc = xc - sign * (d + offset);
    if (!w.found || oc < 0 || oc > other.width - 1) continue;
    if (std::abs(d - w.pos) >= 2 && local_sad(oc) <= w.sad + margin) w.unique = false;
  }
  return w;
}

int64_t recip(int m) { return ((int64_t{1} << 20) + 2 * m) / (4 * m); }

Field fill_row(const std::vector<uint8_t>& kept, const std::vector<int>& d, int width, int d_max) {
  Field f;
  f.value.assign(width, 0);
  f.flag.assign(width, 0);
  f.long_gap.assign(width, 0);
  std::vector<int> at;
  for (size_t b = 0; b < kept.size(); ++b) {
    if (kept[b]) at.push_back(static_cast<int>(b));
  }
  if (at.empty()) return f;
  f.empty = false;

  const int first = 4 * at.front() + 2;
  const int last = 4 * at.back() + 2;
  for (int x = 0; x < first; ++x) f.value[x] = d[at.front()];
  for (int x = last; x < width; ++x) f.value[x] = d[at.back()];
  f.flag[first] = 1;

  // linear segments between kept samples
  for (size_t s = 0; s + 1 < at.size(); ++s) {
    const int pa = 4 * at[s] + 2;
    const int pb = 4 * at[s + 1] + 2;
    const int va = d[at[s]];
    const int vb = d[at[s + 1]];
    const int m = at[s + 1] - at[s];
    const int64_t r = recip(m);
    // a depth edge or a long gap leaves the pixels between the samples invalid
    const bool step = std::abs(vb - va) > kFillEdge;
    const bool edge = step || m > kFillSpan;
    for (int x = pa; x <= pb; ++x) {
      const int64_t num = static_cast<int64_t>(vb - va) * r * (x - pa) + (int64_t{1} << 19);
      f.value[x] = clampi(va + static_cast<int>(num >> 20), 0, d_max);
      const bool inside = x != pa && x != pb;
      f.flag[x] = edge && inside ? 0 : 1;
      f.long_gap[x] = !step && m > kFillSpan && inside ? 1 : 0;
    }
  }
  f.value[last] = d[at.back()];
  return f;
}

Field median_row(const std::vector<Field>& rows, int j, bool long_gaps) {
  const int rows_n = static_cast<int>(rows.size());
  const int width = static_cast<int>(rows[0].value.size());
  Field out;
  out.value.assign(width, 0);
  out.flag.assign(width, 0);

  auto clamp_row = [&](int r) { return clampi(r, 0, rows_n - 1); };
  int repl = -1;
  const int order[7] = {0, 1, -1, 2, -2, 3, -3};
  for (int o : order) {
    const int r = clamp_row(j + o);
    if (!rows[r].empty) {
      repl = r;
      break;
    }
  }
  if (repl < 0) return out;
  out.empty = false;

  int tap_row[7];
  for (int t = 0; t < 7; ++t) {
    const int r = clamp_row(j - 3 + t);
    tap_row[t] = rows[r].empty ? repl : r;
  }

  // an empty row takes its flags from the row below, and only between two non-empty rows
  const Field& own = rows[j];
  const Field& pick = rows[tap_row[3]];
  auto in_frame = [&](int r) { return r >= 0 && r < rows_n; };
  const bool above_filled = in_frame(j - 1) && !rows[j - 1].empty;
  const bool below_filled = in_frame(j + 1) && !rows[j + 1].empty;
  const bool above_open = !in_frame(j - 1) || above_filled;
  const bool below_open = !in_frame(j + 1) || below_filled;
  const bool near = !own.empty || (above_filled && below_filled);

  // a row beside an empty row is checked against its other neighbour
  const Field* edge_check = nullptr;
  if (!own.empty && in_frame(j - 1) && rows[j - 1].empty && below_filled) edge_check = &rows[j + 1];
  if (!own.empty && in_frame(j + 1) && rows[j + 1].empty && above_filled) edge_check = &rows[j - 1];

  int v[7];
  for (int x = 0; x < width; ++x) {
    for (int t = 0; t < 7; ++t) v[t] = rows[tap_row[t]].value[x];
    std::nth_element(v, v + 3, v + 7);
    out.value[x] = v[3];

    bool flag = near && pick.flag[x];
    if (long_gaps && j > 0 && own.long_gap[x]) {
      const Field& above = rows[j - 1];
      flag = !(above.flag[x] && std::abs(above.value[x] - own.value[x]) <= kFillEdge);
    }
    flag = flag && std::abs(pick.value[x] - v[3]) <= kMedianAgree;
    if (edge_check && std::abs(edge_check->value[x] - own.value[x]) > kEdgeRowAgree) flag = false;

    // vertical consensus where the row itself has no valid value, from rows
    // that are not empty, and from one side only when the row on the other
    // side is not empty
    if (!flag && !own.flag[x]) {
      std::vector<int> valid;
      bool from_above = false, from_below = false;
      for (int t = 0; t < 7; ++t) {
        const Field& row = rows[clamp_row(j - 3 + t)];
        if (row.empty || !row.flag[x]) continue;
        valid.push_back(row.value[x]);
        from_above = from_above || t < 3;
        from_below = from_below || t > 3;
      }
      const bool sides = (from_above && from_below) || (from_above && below_open) ||
                         (from_below && above_open);
      std::sort(valid.begin(), valid.end());
      const int n = static_cast<int>(valid.size());
      if (sides && n >= kConsensusTaps && valid[n - 1] - valid[0] <= kConsensusSpread) {
        out.value[x] = valid[(n - 1) / 2];
        flag = true;
      }
    }
    out.flag[x] = flag ? 1 : 0;
  }
  return out;
}

Fused fuse_row(const Field& ml, const Field& mr, int offset) {
  const int width = static_cast<int>(ml.value.size());
  std::vector<int> hit(width, -1);
  std::vector<uint8_t> hit_flag(width, 0);
  for (int xr = 0; xr < width; ++xr) {
    const int xl = clampi(xr + mr.value[xr] + offset, 0, width - 1);
    if (hit[xl] < 0) {
      hit[xl] = xr;
      hit_flag[xl] = mr.flag[xr];
    }
  }

  Fused f;
  f.r.assign(width, 0);
  f.flag.assign(width, 0);
  int last_hit = -1;
  for (int x = 0; x < width; ++x) {
    const int rl = clampi(x - ml.value[x] - offset, 0, width - 1);
    int cand = rl;
    uint8_t flag = ml.flag[x];
    if (hit[x] >= 0) {
      last_hit = x;
    } else if (last_hit >= 0) {
      cand = hit[last_hit];
      flag = x == last_hit + 1 ? hit_flag[last_hit] : 0;
    }
    f.r[x] = x == 0 ? cand : std::max(f.r[x - 1], cand);
    f.flag[x] = flag;
  }
  return f;
}

std::vector<uint8_t> base_path(const std::vector<int>& r) {
  const int width = static_cast<int>(r.size());
  std::vector<uint8_t> cmds;
  cmds.reserve(2 * width - 2);
  for (int i = 0; i < r[0]; ++i) cmds.push_back(1);
  for (int x = 1; x < width; ++x) {
    cmds.push_back(0);
    for (int i = 0; i < r[x] - r[x - 1]; ++i) cmds.push_back(1);
  }
  for (int i = 0; i < width - 1 - r[width - 1]; ++i) cmds.push_back(1);
  return cmds;
}

std::vector<uint8_t> interp_path(const std::vector<uint8_t>& base_a,
                                 const std::vector<uint8_t>& base_b, int a) {
  const size_t n = base_a.size();
  std::vector<uint8_t> out(n);
  int la = 0, lb = 0, lr = 0;
  for (size_t t = 0; t < n; ++t) {
    la += base_a[t] ? 0 : 1;
    lb += base_b[t] ? 0 : 1;
    const int e = (4 - a) * la + a * lb - 4 * lr;
    if (e >= 2) {
      out[t] = 0;
      ++lr;
    } else {
      out[t] = 1;
    }
  }
  return out;
}

std::vector<uint8_t> line_flags(const std::vector<int>& r_a, const std::vector<uint8_t>& f_a,
                                const std::vector<int>& r_b, const std::vector<uint8_t>& f_b,
                                int a) {
  const int width = static_cast<int>(f_a.size());
  std::vector<uint8_t> out(f_a);
  if (a == 0) return out;
  for (int x = 0; x < width; ++x) {
    const int s = std::min(4 * (x >> 2) + 2, width - 1);
    const bool near = std::abs(r_a[s] - r_b[s]) <= kPathNear;
    out[x] = f_a[x] && f_b[x] && near ? 1 : 0;
  }
  return out;
}

std::vector<uint32_t> pack_bits(const std::vector<uint8_t>& bits, int words) {
  std::vector<uint32_t> out(words, 0);
  for (size_t t = 0; t < bits.size(); ++t) {
    if (bits[t]) out[t / 32] |= uint32_t{1} << (t % 32);
  }
  return out;
}

Eye eye_params(int eye, int eye_x, int eye_dist, int dmax) {
  Eye e;
  const int half = eye_dist >> 1;
  e.s = clampi(eye == 0 ? eye_x - half : eye_x + half, -128, 128);
  e.shift = (dmax * e.s + 128) >> 8;
  e.wl = 128 - e.s;
  e.wr = 128 + e.s;
  return e;
}

std::vector<uint32_t> render_line(const std::vector<uint8_t>& cmds, const Eye& eye, int dmax,
                                  const uint32_t* left, const uint32_t* right, int width) {
  constexpr uint32_t kBlack = (512u << 10) | 64u;
  const int n = static_cast<int>(cmds.size());

  // path points, v and left weight per point
  std::vector<int> pl(n + 1), pr(n + 1), wl(n + 1);
  std::vector<int64_t> v(n + 1);
  int l = 0, r = 0;
  for (int i = 0; i <= n; ++i) {
    if (i > 0) {
      if (cmds[i - 1]) ++r; else ++l;
    }
    pl[i] = l;
    pr[i] = r;
    v[i] = static_cast<int64_t>(l) * eye.wl + static_cast<int64_t>(r) * eye.wr;
    int weight = eye.wl;
    if (i > 0 && i < n) {
      if (!cmds[i - 1] && !cmds[i]) weight = 256;
      if (cmds[i - 1] && cmds[i]) weight = 0;
    }
    wl[i] = weight;
  }

  // first point with v >= 256p - 128, v never falls along the path
  std::vector<int> pick(width);
  int i = 0;
  for (int p = 0; p < width; ++p) {
    while (v[i] < 256 * p - 128) ++i;
    pick[p] = i;
  }

  auto y_of = [](uint32_t w) { return static_cast<int>(w & 0x3ff); };
  auto c_of = [](uint32_t w) { return static_cast<int>((w >> 10) & 0x3ff); };

  std::vector<uint32_t> out(width, kBlack);
  const int border = dmax >> 1;
  for (int o = 0; o < width; ++o) {
    const int p = o - eye.shift;
    if (o < border || o >= width - border || p < 0 || p > width - 1) continue;
    const int pt = pick[p];
    const int wy = wl[pt];
    const int yv = (wy * y_of(left[pl[pt]]) + (256 - wy) * y_of(right[pr[pt]]) + 128) >> 8;

    const int odd = o & 1;
    const int pe = std::max(0, p - odd);
    const int ct = pick[pe];
    const int wc = wl[ct];
    const int cl = c_of(left[2 * (pl[ct] >> 1) + odd]);
    const int cr = c_of(right[2 * (pr[ct] >> 1) + odd]);
    const int cv = (wc * cl + (256 - wc) * cr + 128) >> 8;
    out[o] = (static_cast<uint32_t>(cv) << 10) | static_cast<uint32_t>(yv);
  }
  return out;
}

}  // namespace stage
}  // namespace csd
