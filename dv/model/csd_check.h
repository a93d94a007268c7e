// Invariant and accuracy checks shared by the model self-test and the harness
#pragma once

#include <cstdint>
#include <ostream>
#include <string>
#include <vector>

#include "csd_model.h"
#include "csd_scene.h"

namespace csd {

// A line path as packed words: exactly W - 1 ML and W - 1 MR in the first
// 2W - 2 bits and zero bits after them. Monotone by construction of the
// command set, so it ends at (W - 1, W - 1) exactly when both counts hold.
bool check_path_words(const std::vector<uint32_t>& words, int width, std::string* why);

// Same rule on unpacked commands (1 for MR)
bool check_path_cmds(const std::vector<uint8_t>& cmds, int width, std::string* why);

// A fused row: r inside [0, W - 1] and never falling
bool check_fused_row(const std::vector<int>& r, std::string* why);

// A rounded path stays within half a pixel (two quarters) of its exact path
bool check_interp(const std::vector<uint8_t>& base_a, const std::vector<uint8_t>& base_b, int a,
                  const std::vector<uint8_t>& rounded, std::string* why);

// Every kept left-to-right pair has a kept right-to-left sample at
// (x - d - OFFSET) >> 2 that agrees within one pixel or is larger (the
// larger one stays when pairs meet), and every kept right-to-left sample is
// within one pixel of a kept left-to-right sample that reaches it
bool check_sparse_pairs(const std::vector<SparseTx>& sparse, int width, int offset,
                        std::string* why);

// Transaction-level invariants of one frame: row counts, beat order, last
// flags, kept samples against the fine row above, paths and fused rows. Stops
// at the first failure.
bool check_frame(const FrameResult& res, int width, int height, int offset, std::string* why,
                 int lines = -1);

// Model accuracy against ground truth. The targets are judged on the
// disparity beats of the depth build, read off every line path with the flags
// of its fine rows: every beat with its valid bit set counts, occluded pixels
// included, against the disparity of the surface that the left pixel shows,
// and the valid share is over the textured, unoccluded pixels of every line.
// Sparse figures use the grid points (4b + 2, 4j + 2), fused figures every
// pixel of the lines 4j + 2. In a frame with no textured pixel at all, every
// kept sample, flagged pixel and valid beat is wrong whatever its value.
struct Accuracy {
  int beats = 0;          // valid disparity beats of every line
  int beats_close = 0;    // of those, within one pixel of truth
  int line_pixels = 0;    // textured, unoccluded pixels of every line
  int line_valid = 0;     // of those, with a valid beat
  int kept = 0;           // kept sparse left-to-right samples
  int kept_close = 0;     // of those, within one pixel of truth
  int grid_points = 0;    // textured, unoccluded grid points
  int grid_valid = 0;     // of those, kept
  int dense_flagged = 0;  // unoccluded fused pixels with the flag set
  int dense_close = 0;    // of those, within one pixel of truth
  int pixels = 0;         // textured, unoccluded pixels on the grid lines
  int pixels_valid = 0;   // of those, fused flag set
  int frames = 0;
  int untextured_frames = 0;

  void add(const Accuracy& other);

  double beat_accuracy() const { return beats ? double(beats_close) / beats : 0.0; }
  double beat_valid() const { return line_pixels ? double(line_valid) / line_pixels : 0.0; }
  double sparse_accuracy() const { return kept ? double(kept_close) / kept : 0.0; }
  double sparse_valid() const { return grid_points ? double(grid_valid) / grid_points : 0.0; }
  double dense_accuracy() const { return dense_flagged ? double(dense_close) / dense_flagged : 0.0; }
  double dense_valid() const { return pixels ? double(pixels_valid) / pixels : 0.0; }
};

// Prints up to max_misses misses of each kind to log
Accuracy measure_accuracy(const FrameResult& res, const Truth& truth, int max_misses,
                          std::ostream& log);

// Targets of the requirements
constexpr double kKeptWithinOne = 0.95;
constexpr double kTexturedValid = 0.80;

// Frames with texture must reach both targets on the disparity beats, and
// frames without any must keep, flag and send nothing. why names what is missed.
bool accuracy_meets(const Accuracy& acc, std::string* why);

}  // namespace csd
