// Invariant and accuracy checks

#include "csd_check.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <map>

#include "csd_depth.h"

namespace csd {

namespace {

bool fail(std::string* why, const std::string& text) {
  if (why) *why = text;
  return false;
}

}  // namespace

bool check_path_cmds(const std::vector<uint8_t>& cmds, int width, std::string* why) {
  const size_t n = 2 * static_cast<size_t>(width) - 2;
  if (cmds.size() != n) {
    return fail(why, "path has " + std::to_string(cmds.size()) + " commands, expected " +
                         std::to_string(n));
  }
  int ml = 0, mr = 0;
  for (uint8_t c : cmds) (c ? mr : ml) += 1;
  if (ml != width - 1 || mr != width - 1) {
    return fail(why, "path ends at (" + std::to_string(ml) + ", " + std::to_string(mr) + ")");
  }
  return true;
}

bool check_path_words(const std::vector<uint32_t>& words, int width, std::string* why) {
  const size_t n = 2 * static_cast<size_t>(width) - 2;
  if (words.size() != (n + 31) / 32) {
    return fail(why, "path has " + std::to_string(words.size()) + " words");
  }
  std::vector<uint8_t> cmds(n);
  for (size_t t = 0; t < n; ++t) cmds[t] = (words[t / 32] >> (t % 32)) & 1u;
  for (size_t t = n; t < 32 * words.size(); ++t) {
    if ((words[t / 32] >> (t % 32)) & 1u) {
      return fail(why, "bit " + std::to_string(t) + " past the last command is set");
    }
  }
  return check_path_cmds(cmds, width, why);
}

bool check_fused_row(const std::vector<int>& r, std::string* why) {
  const int width = static_cast<int>(r.size());
  for (int x = 0; x < width; ++x) {
    if (r[x] < 0 || r[x] > width - 1) {
      return fail(why, "r(" + std::to_string(x) + ") = " + std::to_string(r[x]) + " outside the row");
    }
    if (x > 0 && r[x] < r[x - 1]) {
      return fail(why, "r falls at x = " + std::to_string(x));
    }
  }
  return true;
}

bool check_interp(const std::vector<uint8_t>& base_a, const std::vector<uint8_t>& base_b, int a,
                  const std::vector<uint8_t>& rounded, std::string* why) {
  if (base_a.size() != rounded.size() || base_b.size() != rounded.size()) {
    return fail(why, "path lengths differ");
  }
  int la = 0, lb = 0, lr = 0;
  for (size_t t = 0; t < rounded.size(); ++t) {
    la += base_a[t] ? 0 : 1;
    lb += base_b[t] ? 0 : 1;
    lr += rounded[t] ? 0 : 1;
    const int exact = (4 - a) * la + a * lb;
    if (std::abs(4 * lr - exact) > 2) {
      return fail(why, "rounded path leaves the exact one at command " + std::to_string(t));
    }
  }
  return true;
}

bool check_sparse_pairs(const std::vector<SparseTx>& sparse, int width, int offset,
                        std::string* why) {
  const int fblocks = width / 4;
  int rows = 0;
  for (const SparseTx& t : sparse) rows = std::max(rows, t.row + 1);
  std::vector<const SparseTx*> at(static_cast<size_t>(rows) * fblocks, nullptr);
  for (const SparseTx& t : sparse) {
    if (t.row < 0 || t.col < 0 || t.col >= fblocks) return fail(why, "sparse beat outside the row");
    at[static_cast<size_t>(t.row) * fblocks + t.col] = &t;
  }
  for (const SparseTx& t : sparse) {
    if (!t.lr_kept) continue;
    const std::string where = "kept sample at row " + std::to_string(t.row) + " col " + std::to_string(t.col);
    const int xr = 4 * t.col + 2 - t.lr_d - offset;
    if (xr < 0 || xr > width - 1) return fail(why, where + " points outside the right line");
    const SparseTx* rl = at[static_cast<size_t>(t.row) * fblocks + (xr >> 2)];
    if (!rl || !rl->rl_kept || rl->rl_d < t.lr_d - 1) {
      return fail(why, where + " has no agreeing right-to-left sample");
    }
  }

  // every right-to-left sample comes from a kept pair of its own row
  std::vector<uint8_t> reached(at.size(), 0);
  for (const SparseTx& t : sparse) {
    if (!t.lr_kept) continue;
    const int xr = 4 * t.col + 2 - t.lr_d - offset;
    const SparseTx* rl = at[static_cast<size_t>(t.row) * fblocks + (xr >> 2)];
    if (std::abs(rl->rl_d - t.lr_d) <= 1) reached[static_cast<size_t>(t.row) * fblocks + (xr >> 2)] = 1;
  }
  for (const SparseTx& t : sparse) {
    if (t.rl_kept && !reached[static_cast<size_t>(t.row) * fblocks + t.col]) {
      return fail(why, "right-to-left sample at row " + std::to_string(t.row) + " col " + std::to_string(t.col) +
                           " has no kept left-to-right pair within one pixel");
    }
  }
  return true;
}

bool check_frame(const FrameResult& res, int width, int height, int offset, std::string* why,
                 int lines) {
  // a frame cut short is estimated over its complete block-rows only
  const bool truncated = lines >= 0 && lines < height;
  const int brows = truncated ? lines / 16 : height / 16, gblocks = width / 32;
  const int fine_rows = 4 * brows, fblocks = width / 4;
  const int path_lines = brows == 0 ? 0 : (truncated ? lines : height);
  const int words = (2 * width - 2 + 31) / 32;

  // beat counts and order
  if (res.peaks.size() != static_cast<size_t>(brows) * gblocks ||
      res.gres.size() != static_cast<size_t>(brows) * gblocks) {
    return fail(why, "block-row beat counts");
  }
  for (size_t i = 0; i < res.peaks.size(); ++i) {
    const int g = static_cast<int>(i) / gblocks, b = static_cast<int>(i) % gblocks;
    const PeakTx& p = res.peaks[i];
    const GresTx& q = res.gres[i];
    if (p.brow != g || p.block != b || p.last != (b == gblocks - 1) || q.brow != g ||
        q.block != b || q.last != (b == gblocks - 1)) {
      return fail(why, "block-row beat order at " + std::to_string(i));
    }
    if (p.row < 4 || p.row > 12 || p.col < 0 || p.col > 15) return fail(why, "peak outside rows 4 to 12");
  }
  if (res.sparse.size() != static_cast<size_t>(fine_rows) * fblocks ||
      res.dense.size() != static_cast<size_t>(fine_rows) * fblocks) {
    return fail(why, "fine-row beat counts");
  }
  for (size_t i = 0; i < res.sparse.size(); ++i) {
    const int j = static_cast<int>(i) / fblocks, b = static_cast<int>(i) % fblocks;
    const SparseTx& s = res.sparse[i];
    const PriorTx& d = res.dense[i];
    if (s.row != j || s.col != b || s.last != (b == fblocks - 1) || d.row != j || d.col != b ||
        d.last != (b == fblocks - 1) || d.none) {
      return fail(why, "fine-row beat order at " + std::to_string(i));
    }
    if (s.lr_kept) {
      const int xr = 4 * b + 2 - s.lr_d - offset;
      if (xr < 0 || xr > width - 1) return fail(why, "kept sample with an illegal position");
    }
  }

  // no kept sample is more than 4 from a kept neighbour in the fine row above
  for (size_t i = fblocks; i < res.sparse.size(); ++i) {
    const SparseTx& s = res.sparse[i];
    if (!s.lr_kept) continue;
    for (int nb = std::max(0, s.col - 1); nb <= std::min(fblocks - 1, s.col + 1); ++nb) {
      const SparseTx& above = res.sparse[i - fblocks + (nb - s.col)];
      if (above.lr_kept && std::abs(above.lr_d - s.lr_d) > 4) {
        return fail(why, "sparse sample at row " + std::to_string(s.row) + " col " + std::to_string(s.col) +
                             " kept " + std::to_string(s.lr_d) + " under " + std::to_string(above.lr_d) +
                             " at col " + std::to_string(nb) + " of the row above");
      }
    }
  }

  if (!check_sparse_pairs(res.sparse, width, offset, why)) return false;

  // an ambiguous global block is rejected and vetoes its local blocks
  for (const GresTx& q : res.gres) {
    if (q.amb && q.lr_kept) return fail(why, "global block " + std::to_string(q.block) + " of row " +
                                                 std::to_string(q.brow) + " is ambiguous and kept");
  }
  for (const SparseTx& s : res.sparse) {
    const size_t gi = static_cast<size_t>(s.row >> 2) * gblocks + (s.col >> 3);
    if (s.lr_kept && res.gres[gi].amb) {
      return fail(why, "sparse sample at row " + std::to_string(s.row) + " col " +
                           std::to_string(s.col) + " kept under an ambiguous global block");
    }
  }

  // fused rows
  if (res.fused.size() != static_cast<size_t>(fine_rows) * width) return fail(why, "fused beat count");
  for (int j = 0; j < fine_rows; ++j) {
    std::vector<int> r(width);
    for (int x = 0; x < width; ++x) {
      const FusedTx& f = res.fused[static_cast<size_t>(j) * width + x];
      if (f.row != j || f.x != x || f.last != (x == width - 1)) return fail(why, "fused beat order");
      r[x] = f.r;
    }
    std::string inner;
    if (!check_fused_row(r, &inner)) return fail(why, "fused row " + std::to_string(j) + ": " + inner);
  }

  // line paths
  if (res.paths.size() != static_cast<size_t>(path_lines) * words) return fail(why, "path word count");
  for (int y = 0; y < path_lines; ++y) {
    std::vector<uint32_t> line(words);
    for (int w = 0; w < words; ++w) {
      const PathWordTx& p = res.paths[static_cast<size_t>(y) * words + w];
      if (p.line != y || p.index != w || p.last != (w == words - 1)) return fail(why, "path word order");
      line[w] = p.cmds;
    }
    std::string inner;
    if (!check_path_words(line, width, &inner)) {
      return fail(why, "line " + std::to_string(y) + ": " + inner);
    }
  }
  return true;
}

void Accuracy::add(const Accuracy& other) {
  beats += other.beats;
  beats_close += other.beats_close;
  line_pixels += other.line_pixels;
  line_valid += other.line_valid;
  kept += other.kept;
  kept_close += other.kept_close;
  grid_points += other.grid_points;
  grid_valid += other.grid_valid;
  dense_flagged += other.dense_flagged;
  dense_close += other.dense_close;
  pixels += other.pixels;
  pixels_valid += other.pixels_valid;
  frames += other.frames;
  untextured_frames += other.untextured_frames;
}

Accuracy measure_accuracy(const FrameResult& res, const Truth& truth, int max_misses,
                          std::ostream& log) {
  Accuracy acc;
  const int width = truth.width;
  int sparse_misses = 0, dense_misses = 0;
  const bool textured = std::any_of(truth.tex.begin(), truth.tex.end(), [](uint8_t t) { return t != 0; });
  acc.frames = 1;
  acc.untextured_frames = textured ? 0 : 1;

  for (const SparseTx& s : res.sparse) {
    const int x = 4 * s.col + 2, y = 4 * s.row + 2;
    if (y >= truth.height) continue;
    const size_t i = static_cast<size_t>(y) * width + x;
    const bool want = truth.tex[i] && !truth.occ[i];
    if (want) {
      ++acc.grid_points;
      acc.grid_valid += s.lr_kept ? 1 : 0;
    }
    if (!s.lr_kept) continue;
    ++acc.kept;
    if (textured && std::fabs(s.lr_d - truth.disp[i]) <= 1.0f) {
      ++acc.kept_close;
    } else if (sparse_misses++ < max_misses) {
      log << "  sparse miss row " << s.row << " col " << s.col << " (x " << x << ", y " << y
          << "): d " << s.lr_d << ", truth " << truth.disp[i] << (truth.occ[i] ? ", occluded" : "")
          << (textured ? (truth.tex[i] ? "" : ", untextured") : ", kept in a frame with no texture")
          << "\n";
    }
  }
  if (sparse_misses > max_misses) log << "  ... " << sparse_misses - max_misses << " more sparse misses\n";

  for (const FusedTx& f : res.fused) {
    const int y = 4 * f.row + 2;
    if (y >= truth.height) continue;
    const size_t i = static_cast<size_t>(y) * width + f.x;
    if (truth.occ[i]) continue;
    if (truth.tex[i]) {
      ++acc.pixels;
      acc.pixels_valid += f.flag ? 1 : 0;
    }
    if (!f.flag) continue;
    ++acc.dense_flagged;
    const int d = f.x - f.r - truth.offset;
    if (textured && std::fabs(d - truth.disp[i]) <= 1.0f) {
      ++acc.dense_close;
    } else if (dense_misses++ < max_misses) {
      log << "  dense miss row " << f.row << " x " << f.x << ": d " << d << ", truth " << truth.disp[i]
          << (textured ? "" : ", flagged in a frame with no texture") << "\n";
    }
  }
  if (dense_misses > max_misses) log << "  ... " << dense_misses - max_misses << " more dense misses\n";

  // Line flags as csd_path forms them from the fused rows
  std::map<int, std::vector<uint8_t>> row_flags;
  std::map<int, std::vector<int>> row_r;
  for (const FusedTx& f : res.fused) {
    std::vector<uint8_t>& flags = row_flags[f.row];
    std::vector<int>& r = row_r[f.row];
    flags.resize(width, 0);
    r.resize(width, 0);
    if (f.x >= 0 && f.x < width) {
      flags[f.x] = f.flag ? 1 : 0;
      r[f.x] = f.r;
    }
  }
  std::map<int, std::map<int, uint32_t>> line_words;
  for (const PathWordTx& p : res.paths) line_words[p.line][p.index] = p.cmds;
  const int fine_rows = static_cast<int>(row_flags.size());
  const int words = (2 * width - 2 + 31) / 32;
  int beat_misses = 0;
  for (const auto& [y, got] : line_words) {
    if (y >= truth.height || fine_rows == 0 || static_cast<int>(got.size()) != words ||
        !row_flags.count(fine_rows - 1)) {
      continue;
    }
    int ja = y > 2 ? (y - 2) >> 2 : 0;
    int a = y > 2 ? (y - 2) & 3 : 0;
    if (ja >= fine_rows - 1) {
      ja = fine_rows - 1;
      a = 0;
    }
    const int jb = a == 0 ? ja : ja + 1;
    const std::vector<uint8_t> flags =
        stage::line_flags(row_r[ja], row_flags[ja], row_r[jb], row_flags[jb], a);
    std::vector<uint32_t> flag_words((width + 31) / 32, 0);
    for (int x = 0; x < width; ++x) flag_words[x / 32] |= uint32_t{flags[x]} << (x % 32);
    std::vector<uint8_t> cmds(2 * width - 2);
    for (int t = 0; t < 2 * width - 2; ++t) cmds[t] = (got.at(t / 32) >> (t % 32)) & 1;
    const std::vector<uint32_t> beats = depth_disp_line(cmds, flag_words, width, truth.offset, truth.d_max);
    for (int x = 0; x < width; ++x) {
      const size_t i = static_cast<size_t>(y) * width + x;
      const bool valid = (beats[x] >> 8) & 1;
      if (truth.tex[i] && !truth.occ[i]) {
        ++acc.line_pixels;
        acc.line_valid += valid ? 1 : 0;
      }
      if (!valid) continue;
      ++acc.beats;
      const int d = static_cast<int>(beats[x] & 0xff);
      if (textured && std::fabs(d - truth.disp[i]) <= 1.0f) {
        ++acc.beats_close;
      } else if (beat_misses++ < max_misses) {
        log << "  beat miss line " << y << " x " << x << ": d " << d << ", truth " << truth.disp[i]
            << (truth.occ[i] ? ", occluded" : "")
            << (textured ? "" : ", valid in a frame with no texture") << "\n";
      }
    }
  }
  if (beat_misses > max_misses) log << "  ... " << beat_misses - max_misses << " more beat misses\n";
  return acc;
}

bool accuracy_meets(const Accuracy& acc, std::string* why) {
  std::string text;
  if (acc.frames == 0) text = "no frame measured";
  if (acc.untextured_frames > 0 && acc.untextured_frames == acc.frames) {
    if (acc.kept > 0 || acc.dense_flagged > 0 || acc.beats > 0) {
      text = std::to_string(acc.kept) + " disparities kept, " + std::to_string(acc.dense_flagged) +
             " pixels flagged and " + std::to_string(acc.beats) +
             " beats valid with no texture in the frame";
    }
  } else if (acc.frames > 0) {
    if (acc.beat_accuracy() < kKeptWithinOne) text = "kept within one pixel below 95%";
    if (acc.beat_valid() < kTexturedValid) {
      text += std::string(text.empty() ? "" : ", ") + "textured valid below 80%";
    }
  }
  if (why) *why = text;
  return text.empty();
}

}  // namespace csd
