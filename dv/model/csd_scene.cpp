// Scene file reader, format described in dv/tests/cases/scenes.py

#include "csd_scene.h"

#include <cstring>
#include <fstream>

namespace csd {

namespace {

constexpr char kMagic[4] = {'C', 'S', 'D', 'S'};
constexpr int32_t kVersion = 2;
constexpr int kHeaderWords = 19;
constexpr int kMarginMax = 4095;

template <typename T>
bool read_array(std::ifstream& in, std::vector<T>* out, size_t n) {
  out->resize(n);
  in.read(reinterpret_cast<char*>(out->data()), static_cast<std::streamsize>(n * sizeof(T)));
  return static_cast<size_t>(in.gcount()) == n * sizeof(T);
}

}  // namespace

bool read_scene(const std::string& path, Scene* scene, std::string* error) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    *error = "cannot open " + path;
    return false;
  }
  char magic[4];
  in.read(magic, 4);
  if (in.gcount() != 4 || std::memcmp(magic, kMagic, 4) != 0) {
    *error = path + ": bad magic";
    return false;
  }
  std::vector<int32_t> h;
  if (!read_array(in, &h, kHeaderWords - 1)) {
    *error = path + ": short header";
    return false;
  }

  // header words after the magic
  if (h[0] != kVersion) {
    *error = path + ": unknown version";
    return false;
  }
  scene->width = h[1];
  scene->height = h[2];
  const int frames = h[3];
  scene->d_max = h[5];
  Regs& r = scene->regs;
  r.width = h[1];
  r.height = h[2];
  r.offset = h[4];
  r.prior_en = h[6] != 0;
  r.mask_min = h[7];
  r.mask_max = h[8];
  r.tex_thresh = h[9];
  r.alpha_g = h[10];
  r.alpha_l = h[11];
  r.eye_x = h[12];
  r.eye_dist = h[13];
  r.dmax = h[14];
  scene->accuracy_target = h[15] != 0;
  r.margin_g = h[16];
  r.margin_l = h[17];
  if (r.margin_g < 0 || r.margin_g > kMarginMax || r.margin_l < 0 || r.margin_l > kMarginMax) {
    *error = path + ": MARGIN outside 12 bits";
    return false;
  }
  if (scene->width <= 0 || scene->height <= 0 || frames <= 0 || frames > 64) {
    *error = path + ": bad sizes";
    return false;
  }

  const size_t n = static_cast<size_t>(scene->width) * scene->height;
  scene->frames.clear();
  scene->truth.clear();
  for (int f = 0; f < frames; ++f) {
    Frame fr;
    fr.width = scene->width;
    fr.lines = scene->height;
    Truth t;
    t.width = scene->width;
    t.height = scene->height;
    t.offset = r.offset;
    t.d_max = scene->d_max;
    if (!read_array(in, &fr.left, n) || !read_array(in, &fr.right, n) ||
        !read_array(in, &t.disp, n) || !read_array(in, &t.occ, n) || !read_array(in, &t.tex, n)) {
      *error = path + ": truncated frame " + std::to_string(f);
      return false;
    }
    scene->frames.push_back(std::move(fr));
    scene->truth.push_back(std::move(t));
  }
  char extra;
  if (in.read(&extra, 1); in.gcount() != 0) {
    *error = path + ": trailing bytes";
    return false;
  }
  return true;
}

}  // namespace csd
