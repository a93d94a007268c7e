// Test registry: the named tests of csd_tb_tests.cpp and those that other
// files add with a static TestRegistrar

#include "csd_tb.h"

namespace tb {

std::vector<TestEntry>& extra_tests() {
  static std::vector<TestEntry> list;
  return list;
}

const std::vector<TestEntry>& all_tests() {
  static const std::vector<TestEntry> list = [] {
    std::vector<TestEntry> out = tests();
    out.insert(out.end(), extra_tests().begin(), extra_tests().end());
    return out;
  }();
  return list;
}

}  // namespace tb
