// Accuracy of the reference model on generated scenes, one line per scene:
// valid disparity beats of every line, those more than a pixel off, the share
// within one pixel, the share of textured unoccluded pixels valid, and the
// share of kept sparse samples within one pixel

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <sstream>
#include <string>

#include "csd_check.h"
#include "csd_model.h"
#include "csd_scene.h"

using namespace csd;

namespace {

std::string scene_name(const std::string& path) {
  const size_t slash = path.find_last_of('/');
  std::string name = slash == std::string::npos ? path : path.substr(slash + 1);
  const size_t dot = name.rfind(".scn");
  return dot == std::string::npos ? name : name.substr(0, dot);
}

bool run(const std::string& path, const Build& build, int* misses) {
  Scene scene;
  std::string error;
  if (!read_scene(path, &scene, &error)) {
    std::printf("ERROR %s\n", error.c_str());
    return false;
  }
  if (scene.d_max != build.d_max || scene.width > build.w_max || scene.height > build.h_max) {
    std::printf("ERROR %s: scene D_MAX %d and size %dx%d do not fit the build (%dx%d, D_MAX %d)\n",
                path.c_str(), scene.d_max, scene.width, scene.height, build.w_max, build.h_max,
                build.d_max);
    return false;
  }

  Model model(build);
  Accuracy total;
  std::ostringstream discard;
  try {
    for (size_t f = 0; f < scene.frames.size(); ++f) {
      const FrameResult result = model.run_frame(scene.regs, scene.frames[f], FrameCtl{});
      total.add(measure_accuracy(result, scene.truth[f], 0, discard));
    }
  } catch (const std::exception& caught) {
    std::printf("ERROR %s: %s\n", path.c_str(), caught.what());
    return false;
  }

  std::string why;
  const bool meets = accuracy_meets(total, &why);
  std::string verdict = meets ? "meets" : "MISS " + why;
  if (!meets && !scene.accuracy_target) verdict += " (listed)";
  if (meets && !scene.accuracy_target) verdict += " (listed, but meets)";
  if (total.untextured_frames == total.frames) {
    std::printf("  %-30s %7d %7d %9s %9s %9s  %s\n", scene_name(path).c_str(), total.beats,
                total.beats - total.beats_close, "-", "-", "-", verdict.c_str());
  } else {
    std::printf("  %-30s %7d %7d %8.2f%% %8.2f%% %8.2f%%  %s\n", scene_name(path).c_str(),
                total.beats, total.beats - total.beats_close, 100 * total.beat_accuracy(),
                100 * total.beat_valid(), 100 * total.sparse_accuracy(), verdict.c_str());
  }
  *misses += meets ? 0 : 1;
  return true;
}

}  // namespace

// accuracy W_MAX H_MAX D_MAX LANES scene.scn ...
int main(int argc, char** argv) {
  if (argc < 6) {
    std::fprintf(stderr, "usage: %s W_MAX H_MAX D_MAX LANES scene.scn ...\n", argv[0]);
    return 2;
  }
  Build build;
  build.w_max = std::atoi(argv[1]);
  build.h_max = std::atoi(argv[2]);
  build.d_max = std::atoi(argv[3]);
  build.lanes = std::atoi(argv[4]);
  std::printf("build %dx%d, D_MAX %d, GCELLS %d, %d lanes\n", build.w_max, build.h_max, build.d_max,
              build.gcells(), build.lanes);
  std::printf("  %-30s %7s %7s %9s %9s %9s  %s\n", "scene", "valid", "wrong", "within 1", "tex valid",
              "sparse", "targets 95% and 80%");

  int failed = 0, misses = 0;
  for (int i = 5; i < argc; ++i) {
    if (!run(argv[i], build, &misses)) ++failed;
  }
  std::printf("%d scenes, %d miss a target, %d could not be run\n", argc - 5, misses, failed);
  return failed ? 1 : 0;
}
