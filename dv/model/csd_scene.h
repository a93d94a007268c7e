// Reader of the scene files written by dv/tests/cases/scenes.py
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "csd_model.h"

namespace csd {

// Ground truth of one frame, left-referenced, lines x width
struct Truth {
  int width = 0;
  int height = 0;
  int offset = 0;
  int d_max = 0;
  std::vector<float> disp;     // disparity relative to OFFSET
  std::vector<uint8_t> occ;    // 1 where the left pixel has no right match
  std::vector<uint8_t> tex;    // 1 on textured surfaces
};

struct Scene {
  int width = 0;
  int height = 0;
  int d_max = 0;
  bool accuracy_target = true;  // clear for scenes listed as accuracy known issues
  Regs regs;
  std::vector<Frame> frames;
  std::vector<Truth> truth;
};

// Returns false with a reason on a malformed or truncated file
bool read_scene(const std::string& path, Scene* scene, std::string* error);

}  // namespace csd
