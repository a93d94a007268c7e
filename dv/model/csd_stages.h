// Stage functions of the reference model, one per step of design.rst
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace csd {
namespace stage {

// 8-bit luma plane of one camera, lines x width
struct Plane {
  int width = 0;
  int lines = 0;
  std::vector<uint8_t> pix;

  // Edge-clamped read
  int at(int x, int y) const {
    x = x < 0 ? 0 : (x >= width ? width - 1 : x);
    y = y < 0 ? 0 : (y >= lines ? lines - 1 : y);
    return pix[static_cast<size_t>(y) * width + x];
  }
};

// Luma L = Y >> 2 of tdata words
Plane luma(const std::vector<uint32_t>& words, int width, int lines);

// Dec(x) = (L(2x) + L(2x+1) + 1) >> 1
Plane decimate(const Plane& luma);

// I(x, y), largest of the four five-pixel line activities
int interest(const Plane& dec, int x, int y);

struct Peak {
  int row = 0;
  int col = 0;
  int value = 0;
};

// Peak of block b in block-row g over block rows 4 to 12
Peak block_peak(const Plane& dec, int g, int b);

// Cleanup of raw classes, blocks x brows row-major
std::vector<uint8_t> clean_classes(const std::vector<uint8_t>& raw, int blocks, int brows);

// Winner of one search direction, the lowest cost. unique is set when every
// legal position at least two away from pos has a SAD above sad + margin, and
// when there is no such position. The prior term never enters uniqueness.
struct Winner {
  bool found = false;
  int pos = 0;
  int cost = 0;
  int sad = 0;
  bool unique = true;
};

// Winner of legal positions with their costs and SADs, in rising position order
Winner pick_winner(const std::vector<int>& positions, const std::vector<int>& costs,
                   const std::vector<int>& sads, int margin);

// Outcome of one searched block. An ambiguous block is neither kept nor
// rejected, and a block without a legal left-to-right position is none of the three.
struct Verdict {
  bool kept = false;
  bool ambiguous = false;
  bool reject = false;
};

// Throws when the forward search found a position and the backward one did not,
// which the window geometry rules out.
Verdict judge_pair(const Winner& forward, const Winner& backward);

// Global search around (xp, yp). The reference window is in `ref` at xc and
// the other window in `other` at xc - sign * (k + offd). Left to right uses
// sign +1 (ref left), right to left sign -1 (ref right).
Winner global_search(const Plane& ref, const Plane& other, int xc, int yc, int sign, int offd,
                     int gcells, int alpha, bool prior_valid, int prior, int margin);

// Local positions of a candidate set: one window or two 16-position windows
std::vector<int> local_positions(int cand_min, int cand_max, int d_max);

// Guard positions of a one-window range: the positions of the 32-position
// window around it that lie outside the range. A split range has none. Throws
// when d_max is below 31, which no build has.
std::vector<int> local_guard(const std::vector<int>& positions, int d_max);

// Smallest and largest local candidate
struct Span {
  bool any = false;
  int min = 0;
  int max = 0;
};

// Candidates of block b in fine row j. The global fields are block-rows x
// gblocks and the local one fine rows x fblocks, row-major, and only rows
// before j of the local one are read. global_above adds the global results of
// block-row (j >> 2) - 1.
Span local_candidates(const std::vector<uint8_t>& g_kept, const std::vector<int>& g_k, int gblocks,
                      const std::vector<uint8_t>& l_kept, const std::vector<int>& l_d, int fblocks,
                      int j, int b, bool prior_valid, int prior, bool global_above = true);

// True when a kept local result of blocks b - 1 to b + 1 in fine row j - 1
// differs from d1 by more than 4
bool leaves_row_above(const std::vector<uint8_t>& l_kept, const std::vector<int>& l_d, int fblocks,
                      int j, int b, int d1);

// Local search over the given positions, same conventions as global_search
// with the full offset. Illegal positions are skipped, and uniqueness runs over
// every legal position of one or both windows and over the legal guard
// positions, which never win.
Winner local_search(const Plane& ref, const Plane& other, int xc, int yc, int sign, int offset,
                    const std::vector<int>& positions, int alpha, bool prior_valid, int prior,
                    int margin, const std::vector<int>& guard = {});

// Number of positions whose window centre xc - sign * (d + offset) is inside the line
int legal_count(int xc, int sign, int offset, int width, const std::vector<int>& positions);

// R(m) = floor((2^20 + 2m) / (4m))
int64_t recip(int m);

// One filled row of a field
struct Field {
  bool empty = true;
  std::vector<int> value;  // width entries
  std::vector<uint8_t> flag;
  std::vector<uint8_t> long_gap;  // strictly inside a level segment longer than kFillSpan
};

// Largest step and largest distance in blocks between two kept samples that
// the fill still marks valid between them
constexpr int kFillEdge = 4;
constexpr int kFillSpan = 16;

// Largest difference between a row's own value and its median that keeps the flag
constexpr int kMedianAgree = 1;

// A pixel without a valid value of its own takes the lower median of the
// valid taps of non-empty rows when at least kConsensusTaps are valid and span
// at most kConsensusSpread
constexpr int kConsensusTaps = 3;
constexpr int kConsensusSpread = 2;

// Largest difference to the one non-empty neighbour of a row beside an empty
// row that keeps the row's flag
constexpr int kEdgeRowAgree = 1;

// Horizontal fill of one sparse row. kept[b] and d[b] are the samples at 4b + 2.
Field fill_row(const std::vector<uint8_t>& kept, const std::vector<int>& d, int width, int d_max);

// Vertical median of fine row j over the rows of one field. With long_gaps, a
// long level gap of row j is valid unless row j - 1 is valid there at about
// the same value.
Field median_row(const std::vector<Field>& rows, int j, bool long_gaps);

// Fused row r(x) and its flags
struct Fused {
  std::vector<int> r;
  std::vector<uint8_t> flag;
};

Fused fuse_row(const Field& ml, const Field& mr, int offset);

// Base path of a fused row, one entry per command, 1 for MR
std::vector<uint8_t> base_path(const std::vector<int>& r);

// Interpolated path between two bases with a quarters of B
std::vector<uint8_t> interp_path(const std::vector<uint8_t>& base_a,
                                 const std::vector<uint8_t>& base_b, int a);

// Largest difference of the fused right pixel between two fine rows, taken at
// the block sample 4b + 2 of each pixel's block, for which the lines between
// them keep their flags
constexpr int kPathNear = 2;

// Flags of a line a quarters (0 to 3) from fine row A towards fine row B: fA
// for a = 0, else fA & fB where the rows are near at the pixel's block sample
std::vector<uint8_t> line_flags(const std::vector<int>& r_a, const std::vector<uint8_t>& f_a,
                                const std::vector<int>& r_b, const std::vector<uint8_t>& f_b,
                                int a);

// Pack commands 32 to a word, command t at bit t % 32 of word t / 32
std::vector<uint32_t> pack_bits(const std::vector<uint8_t>& bits, int words);

// Virtual camera of one eye
struct Eye {
  int s = 0;
  int shift = 0;
  int wl = 128;
  int wr = 128;
};

Eye eye_params(int eye, int eye_x, int eye_dist, int dmax);

// One rendered eye line, W tdata words
std::vector<uint32_t> render_line(const std::vector<uint8_t>& cmds, const Eye& eye, int dmax,
                                  const uint32_t* left, const uint32_t* right, int width);

}  // namespace stage
}  // namespace csd
