// Self-test of the reference model: hand-computed stage cases, invariants
// and accuracy on generated scenes, determinism and run time

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <iostream>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "csd_check.h"
#include "csd_model.h"
#include "csd_scene.h"
#include "csd_stages.h"

using namespace csd;

namespace {

int g_fail = 0;
int g_known = 0;
int g_pass = 0;

void expect(bool ok, const std::string& what) {
  if (ok) {
    ++g_pass;
  } else {
    ++g_fail;
    std::cout << "FAIL " << what << "\n";
  }
}

template <typename T>
std::string show(const std::vector<T>& v) {
  std::ostringstream s;
  for (size_t i = 0; i < v.size(); ++i) s << (i ? " " : "") << +v[i];
  return s.str();
}

template <typename T>
void expect_eq(const std::vector<T>& got, const std::vector<T>& want, const std::string& what) {
  expect(got == want, what + ": got [" + show(got) + "], want [" + show(want) + "]");
}

Build test_build() { return Build{}; }

// Hand-computed stage cases

void case_fill() {
  // m = 1, R(1) = 262144, samples 10 at x 14 and 20 at x 18
  std::vector<uint8_t> kept(8, 0);
  std::vector<int> d(8, 0);
  kept[3] = 1;
  d[3] = 10;
  kept[4] = 1;
  d[4] = 20;
  stage::Field f = stage::fill_row(kept, d, 32, 63);
  expect(stage::recip(1) == 262144, "R(1)");
  expect(stage::recip(3) == 87381, "R(3)");
  expect_eq(std::vector<int>(f.value.begin() + 12, f.value.begin() + 21),
            std::vector<int>{10, 10, 10, 13, 15, 18, 20, 20, 20}, "fill rising over 4 pixels");
  // a step of 10 is a depth edge, so only the two samples are flagged
  expect_eq(std::vector<uint8_t>(f.flag.begin() + 12, f.flag.begin() + 21),
            std::vector<uint8_t>{0, 0, 1, 0, 0, 0, 1, 0, 0}, "fill flags across a depth edge");

  // a step of 4 is not
  d[4] = 14;
  f = stage::fill_row(kept, d, 32, 63);
  expect_eq(std::vector<uint8_t>(f.flag.begin() + 12, f.flag.begin() + 21),
            std::vector<uint8_t>{0, 0, 1, 1, 1, 1, 1, 0, 0}, "fill flags over a step of 4");

  // samples 16 blocks apart are flagged between, 17 blocks apart only at themselves
  std::vector<uint8_t> far(20, 0);
  std::vector<int> far_d(20, 8);
  far[1] = 1;
  far[17] = 1;
  f = stage::fill_row(far, far_d, 80, 63);
  expect(f.flag[6] == 1 && f.flag[70] == 1 && f.flag[71] == 0,
         "fill flags over a gap of 16 blocks");
  far[18] = 1;
  far[17] = 0;
  f = stage::fill_row(far, far_d, 80, 63);
  expect(f.flag[6] == 1 && f.flag[7] == 0 && f.flag[73] == 0 && f.flag[74] == 1,
         "fill flags over a gap of 17 blocks");
  expect(f.long_gap[6] == 0 && f.long_gap[7] == 1 && f.long_gap[73] == 1 && f.long_gap[74] == 0,
         "long gap marks of a gap of 17 blocks");
  far_d[18] = 13;
  f = stage::fill_row(far, far_d, 80, 63);
  expect(f.flag[40] == 0 && f.long_gap[40] == 0, "a gap of 17 blocks across a depth edge is no long gap");

  // a lone sample is flagged at its own pixel
  std::vector<uint8_t> lone(8, 0);
  lone[5] = 1;
  f = stage::fill_row(lone, d, 32, 63);
  expect(f.flag[22] == 1 && f.flag[21] == 0 && f.flag[23] == 0, "fill flag of a lone sample");
  d[4] = 20;

  // falling values use the floor of the shift
  d[3] = 20;
  d[4] = 10;
  f = stage::fill_row(kept, d, 32, 63);
  expect_eq(std::vector<int>(f.value.begin() + 14, f.value.begin() + 19),
            std::vector<int>{20, 18, 15, 13, 10}, "fill falling over 4 pixels");

  std::vector<uint8_t> none(8, 0);
  f = stage::fill_row(none, d, 32, 63);
  expect(f.empty, "fill of a row with no kept sample is empty");
}

stage::Field const_row(int width, int value, bool flag) {
  stage::Field f;
  f.empty = false;
  f.value.assign(width, value);
  f.flag.assign(width, flag ? 1 : 0);
  f.long_gap.assign(width, 0);
  return f;
}

void case_median() {
  const int w = 4;
  stage::Field empty;
  empty.value.assign(w, 0);
  empty.flag.assign(w, 0);
  empty.long_gap.assign(w, 0);
  struct Want {
    int j, value, flag;
  };
  auto check = [](const std::vector<stage::Field>& rows, const Want& want, const std::string& set) {
    const stage::Field m = stage::median_row(rows, want.j, true);
    expect(m.value[0] == want.value && m.flag[0] == want.flag,
           "median of " + set + " at j " + std::to_string(want.j) + ": got " +
               std::to_string(m.value[0]) + "/" + std::to_string(m.flag[0]));
  };

  // rows 0..7: 5, empty, 9, empty, 1, 7, empty, 3; flags set on rows 2 and 5 only
  std::vector<stage::Field> rows = {const_row(w, 5, false), empty, const_row(w, 9, true), empty,
                                    const_row(w, 1, false), const_row(w, 7, true), empty,
                                    const_row(w, 3, false)};
  // j 3: row 4 replaces, taps 5 1 9 1 1 7 1. j 0: 5 5 5 5 5 9 5. j 7: 1 7 3 3 3 3 3.
  // j 6: row 7 replaces, 3 1 7 3 3 3 3. j 5: 9 7 1 7 7 3 3, own flag and value
  // 7, but row 6 is empty and row 4 is 6 away, so the flag goes. j 1: row 2
  // replaces, 5 5 5 9 9 9 1, and its 9 is 4 from the median 5. Row 2 is one
  // valid tap, however often it replaces, so there is no consensus.
  const Want wants[] = {{3, 1, 0}, {0, 5, 0}, {7, 3, 0}, {6, 3, 0}, {5, 7, 0}, {1, 5, 0}};
  for (const Want& want : wants) check(rows, want, "set 1");

  // rows 0..7: 6, 6, empty, 7, 6, empty, empty, empty, all flagged
  std::vector<stage::Field> near = {const_row(w, 6, true), const_row(w, 6, true), empty,
                                    const_row(w, 7, true), const_row(w, 6, true), empty,
                                    empty, empty};
  // j 2: row 3 below replaces, 6 6 6 7 7 6 7, flag of row 3 (7 is within 1 of
  // 6). j 5 to 7 lie under the last filled row, so they lend no flag, and only
  // rows 3 and 4 are valid taps.
  const Want near_wants[] = {{2, 6, 1}, {5, 6, 0}, {6, 6, 0}, {7, 6, 0}};
  for (const Want& want : near_wants) check(near, want, "set 2");

  // rows 0..7: 6, 6, 6, 6, 30, empty, empty, empty, all flagged. j 6: row 4 is
  // two rows away and the valid taps 6 30 30 30 30 30 30 disagree.
  std::vector<stage::Field> far_rows = {const_row(w, 6, true), const_row(w, 6, true),
                                        const_row(w, 6, true), const_row(w, 6, true),
                                        const_row(w, 30, true), empty, empty, empty};
  check(far_rows, {6, 30, 0}, "set 3");

  // j 3: taps 20 20 20 8 9 9 20 with 8 9 9 valid. Row 3 is 12 from the median
  // 20, so its flag goes, and a row valid on its own takes no consensus.
  std::vector<stage::Field> lone = {const_row(w, 20, false), const_row(w, 20, false),
                                    const_row(w, 20, false), const_row(w, 8, true),
                                    const_row(w, 9, true),   const_row(w, 9, true),
                                    const_row(w, 20, false)};
  check(lone, {3, 20, 0}, "set 4");

  // rows 0..6: 6, 6, 6, 20, then empty, flags on rows 0 to 2. At j 3 the valid
  // taps are all above and row 4 is empty, so there is no consensus. With row 4
  // filled (20, no flag) the three rows above give 6 with its flag.
  std::vector<stage::Field> one_side = {const_row(w, 6, true), const_row(w, 6, true),
                                        const_row(w, 6, true), const_row(w, 20, false),
                                        empty, empty, empty};
  check(one_side, {3, 20, 0}, "set 5");
  one_side[4] = const_row(w, 20, false);
  check(one_side, {3, 6, 1}, "set 6");

  // rows 0..3: 7, 8, empty, empty, all flagged. Row 1 lies beside an empty row
  // and row 0 is within 1, so it keeps its flag. With row 0 at 10 it loses it.
  std::vector<stage::Field> beside = {const_row(w, 7, true), const_row(w, 8, true), empty, empty};
  check(beside, {1, 8, 1}, "set 7");
  beside[0] = const_row(w, 10, true);
  check(beside, {1, 8, 0}, "set 8");

  std::vector<stage::Field> all_empty(8, empty);
  all_empty[0] = const_row(w, 4, true);
  const stage::Field m = stage::median_row(all_empty, 7, true);
  expect(m.empty && m.value[0] == 0 && m.flag[0] == 0, "median of an empty window is 0, flag 0");

  // row 1 keeps 8 at blocks 1 and 18 only, rows 2 to 4 are 8 and row 0 varies
  std::vector<uint8_t> far(20, 0);
  far[1] = far[18] = 1;
  const stage::Field gap = stage::fill_row(far, std::vector<int>(20, 8), 80, 63);
  struct GapCase {
    int above;
    bool above_flag, long_gaps;
    int flag;
    const char* what;
  };
  const GapCase gap_cases[] = {
      {20, true, true, 1, "a long gap under another surface is valid"},
      {11, true, true, 0, "a long gap under the same surface is invalid"},
      {12, true, true, 0, "a long gap under a surface 4 away is invalid"},
      {13, true, true, 1, "a long gap under a surface 5 away is valid"},
      {8, false, true, 1, "a long gap under an invalid row is valid"},
      {20, true, false, 0, "a long gap without the rule is invalid"},
  };
  for (const GapCase& c : gap_cases) {
    const stage::Field above = const_row(80, c.above, c.above_flag);
    const stage::Field level = const_row(80, 8, true);
    const std::vector<stage::Field> gap_rows = {above, gap, level, level, level};
    const stage::Field g = stage::median_row(gap_rows, 1, c.long_gaps);
    expect(g.value[40] == 8 && g.flag[40] == c.flag && g.flag[6] == 1, c.what);
  }
}

void case_fusion() {
  stage::Field ml, mr;
  ml.empty = mr.empty = false;
  ml.value = {0, 0, 0, 0, 3, 3, 3, 3};
  ml.flag = {1, 1, 1, 1, 1, 1, 1, 0};
  mr.value = {0, 0, 0, 0, 3, 3, 3, 3};
  mr.flag = {1, 1, 1, 1, 1, 1, 1, 1};
  // right pixels 0..3 land on 0..3, 4..7 all on 7, so 4..6 take the hit at 3,
  // and only 4 keeps its flag
  const stage::Fused f = stage::fuse_row(ml, mr, 0);
  expect_eq(f.r, std::vector<int>{0, 1, 2, 3, 3, 3, 3, 4}, "fused r");
  expect_eq(f.flag, std::vector<uint8_t>{1, 1, 1, 1, 1, 0, 0, 0}, "fused flags");

  // offset moves both projections
  ml.value.assign(8, 1);
  mr.value.assign(8, 1);
  const stage::Fused g = stage::fuse_row(ml, mr, 2);
  expect_eq(g.r, std::vector<int>{0, 0, 0, 0, 1, 2, 3, 4}, "fused r with OFFSET 2");
}

void case_path() {
  const std::vector<uint8_t> cmds = stage::base_path({1, 1, 2, 4, 4, 5});
  expect_eq(cmds, std::vector<uint8_t>{1, 0, 0, 1, 0, 1, 1, 0, 0, 1}, "base path of a known row");
  expect(stage::pack_bits(cmds, 1)[0] == 617u, "packed base path");
  std::string why;
  const bool base_ok = check_path_cmds(cmds, 6, &why);
  expect(base_ok, "base path invariant " + why);

  // a = 2 between the identity and a path that goes all MR first
  std::vector<int> id(6), late(6, 5);
  for (int x = 0; x < 6; ++x) id[x] = x;
  const std::vector<uint8_t> a = stage::base_path(id);
  const std::vector<uint8_t> b = stage::base_path(late);
  const std::vector<uint8_t> half = stage::interp_path(a, b, 2);
  const bool half_ok = check_path_cmds(half, 6, &why);
  expect(half_ok, "interpolated path invariant " + why);
  const bool near_ok = check_interp(a, b, 2, half, &why);
  expect(near_ok, "interpolated path stays near the exact one " + why);
  expect_eq(stage::interp_path(a, b, 0), a, "a = 0 gives base A");
  // E(t) for t = 1..10: 2 2 4 4 6 8 12 14 18 20, ties go to ML
  expect_eq(half, std::vector<uint8_t>{0, 1, 1, 1, 0, 1, 0, 0, 0, 1}, "interpolated path a = 2");

  // Line flags: block 0 (sample x = 2) differs by 2, block 1 (x = 6) by 3,
  // block 2 (x = 10) by 0, and pixel 9 is flagged in row A only
  const std::vector<int> r_a{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
  const std::vector<int> r_b{0, 1, 4, 4, 4, 5, 9, 9, 9, 9, 10, 11};
  std::vector<uint8_t> f_a(12, 1), f_b(12, 1);
  f_b[9] = 0;
  f_a[0] = 0;
  expect_eq(stage::line_flags(r_a, f_a, r_b, f_b, 0), f_a, "line flags at a = 0 are row A's");
  for (int frac = 1; frac < 4; ++frac) {
    expect_eq(stage::line_flags(r_a, f_a, r_b, f_b, frac),
              std::vector<uint8_t>{0, 1, 1, 1, 0, 0, 0, 0, 1, 0, 1, 1},
              "line flags at a = " + std::to_string(frac) + " need both rows and a step of at most 2");
  }
}

void case_eye() {
  stage::Eye e = stage::eye_params(1, 100, 64, 63);
  expect(e.s == 128 && e.shift == 32, "eye 1 clamps at the right camera");
  e = stage::eye_params(0, 100, 64, 63);
  expect(e.s == 68 && e.shift == 17, "eye 0 at S 68");
  e = stage::eye_params(0, -50, 64, 63);
  expect(e.s == -82 && e.shift == -20 && e.wl == 210, "SHIFT floors a negative value");

  // W 8, identity path L R L R ..., S 0, DMAX 2 so the border is one pixel
  std::vector<int> id(8);
  for (int x = 0; x < 8; ++x) id[x] = x;
  const std::vector<uint8_t> path = stage::base_path(id);
  std::vector<uint32_t> left(8), right(8);
  for (int x = 0; x < 8; ++x) {
    left[x] = (uint32_t(500 + x) << 10) | uint32_t(100 + x);
    right[x] = (uint32_t(300 + x) << 10) | uint32_t(200 + x);
  }
  left[3] = (600u << 10) | 400u;
  right[2] = (520u << 10) | 201u;
  right[1] = (300u << 10) | 201u;
  const stage::Eye mid = stage::eye_params(0, 0, 0, 2);
  const std::vector<uint32_t> out = stage::render_line(path, mid, 2, left.data(), right.data(), 8);
  // p 3 takes point (3, 2) between ML and MR: Y (128*400 + 128*201 + 128) >> 8 = 301.
  // Chroma of odd o uses pe 2, point (2, 1), left sample 3 and right sample 1:
  // (128*600 + 128*300 + 128) >> 8 = 450.
  expect(out[3] == ((450u << 10) | 301u), "rendered pixel o 3: got " + std::to_string(out[3] & 0x3ff) +
                                              "/" + std::to_string(out[3] >> 10));
  expect(out[0] == ((512u << 10) | 64u) && out[7] == ((512u << 10) | 64u), "black borders");

  // inside an ML run the left camera alone is used
  const std::vector<uint8_t> occl = stage::base_path({0, 0, 0, 0, 4, 5, 6, 7});
  const stage::Eye right_eye = stage::eye_params(1, 128, 0, 0);
  const std::vector<uint32_t> o2 = stage::render_line(occl, right_eye, 0, left.data(), right.data(), 8);
  // S 128 gives wl 0, and p 0 takes the first point of the path
  expect((o2[0] & 0x3ff) == 200, "S 128 edge pixel from the right camera");
}

void case_local_range() {
  auto span = [](int lo, int hi) {
    std::vector<int> v;
    for (int d = lo; d <= hi; ++d) v.push_back(d);
    return v;
  };
  expect_eq(stage::local_positions(0, 0, 63), span(0, 4), "range 0 0 moves up");
  expect_eq(stage::local_positions(61, 63, 63), span(57, 63), "range near D_MAX moves down");
  std::vector<int> two = span(2, 17);
  for (int d : span(37, 52)) two.push_back(d);
  expect_eq(stage::local_positions(4, 50, 63), two, "wide range splits in two windows");
  std::vector<int> full = span(0, 15);
  for (int d : span(48, 63)) full.push_back(d);
  expect_eq(stage::local_positions(0, 63, 63), full, "full range");
  std::vector<int> split = span(8, 23);
  for (int d : span(26, 41)) split.push_back(d);
  expect_eq(stage::local_positions(10, 39, 63), split, "span of 34 splits");
  expect_eq(stage::local_positions(10, 37, 63), span(8, 39), "span of 32 is one window");
  auto two_spans = [&](int lo_a, int hi_a, int lo_b, int hi_b) {
    std::vector<int> g = span(lo_a, hi_a);
    for (int d : span(lo_b, hi_b)) g.push_back(d);
    return g;
  };
  expect_eq(stage::local_guard(span(16, 22), 63), two_spans(4, 15, 23, 35),
            "guard window 4..35, twelve below and thirteen above");
  expect_eq(stage::local_guard(span(16, 20), 63), two_spans(3, 15, 21, 34), "guard window 3..34 of range 16..20");
  expect_eq(stage::local_guard(span(20, 25), 63), two_spans(7, 19, 26, 38), "even range, thirteen on each side");
  expect_eq(stage::local_guard(span(0, 4), 63), span(5, 31), "window at d 0 takes the whole guard above");
  expect_eq(stage::local_guard(span(6, 10), 63), two_spans(0, 5, 11, 31), "window 0..31 of range 6..10");
  expect_eq(stage::local_guard(span(57, 63), 63), span(32, 56), "window D_MAX - 31..D_MAX");
  expect_eq(stage::local_guard(span(40, 44), 63), two_spans(27, 39, 45, 58), "window 27..58 stays below D_MAX");
  expect_eq(stage::local_guard(span(50, 54), 63), two_spans(32, 49, 55, 63), "window 37..68 moved down to 32..63");
  expect_eq(stage::local_guard(span(250, 254), 255), two_spans(224, 249, 255, 255), "window at D_MAX 255");
  expect_eq(stage::local_guard(span(10, 35), 63), two_spans(7, 9, 36, 38), "26 positions leave three on each side");
  expect_eq(stage::local_guard(span(10, 40), 63), std::vector<int>{41}, "31 positions leave one above");
  expect_eq(stage::local_guard(span(8, 39), 63), std::vector<int>{}, "32 positions leave no guard");
  expect_eq(stage::local_guard(split, 63), std::vector<int>{}, "split range has no guard");
  bool threw = false;
  try {
    stage::local_guard(span(0, 4), 30);
  } catch (const std::invalid_argument&) {
    threw = true;
  }
  expect(threw, "D_MAX below 31 is a model error");
  expect(stage::legal_count(6, 1, 0, 256, span(0, 4)) == 5 && stage::legal_count(2, 1, 0, 256, span(0, 4)) == 3,
         "legal positions at the left edge");
}

// Global fields of two block-rows of 4 blocks and local rows of 32 blocks (W 128)
void case_local_candidates() {
  const int gblocks = 4, fblocks = 32;
  std::vector<uint8_t> g_kept(2 * gblocks, 0), l_kept(8 * fblocks, 0);
  std::vector<int> g_k(2 * gblocks, 0), l_d(8 * fblocks, 0);
  auto set_g = [&](int g, int b, int k) {
    g_kept[g * gblocks + b] = 1;
    g_k[g * gblocks + b] = k;
  };
  auto set_l = [&](int j, int b, int d) {
    l_kept[j * fblocks + b] = 1;
    l_d[j * fblocks + b] = d;
  };
  auto cand = [&](int j, int b, bool plv, int pl, bool above) {
    const stage::Span s = stage::local_candidates(g_kept, g_k, gblocks, l_kept, l_d, fblocks, j, b, plv, pl, above);
    return s.any ? std::vector<int>{s.min, s.max} : std::vector<int>{};
  };
  set_g(0, 1, 10);
  set_g(1, 2, 3);
  set_l(3, 31, 60);
  set_l(4, 7, 33);
  set_l(4, 10, 40);
  set_l(4, 31, 50);
  set_l(5, 0, 2);

  expect_eq(cand(5, 8, false, 0, false), std::vector<int>{6, 33}, "own block-row and fine row above");
  expect_eq(cand(5, 8, false, 0, true), std::vector<int>{6, 33}, "block-row above inside the span adds nothing");
  expect_eq(cand(5, 11, false, 0, true), std::vector<int>{6, 40}, "fine row above at b - 1");
  expect_eq(cand(5, 0, false, 0, true), std::vector<int>{20, 20}, "block 1 of block-row 0 reaches fine row 5, block 0");
  expect_eq(cand(5, 0, false, 0, false), std::vector<int>{}, "without block-row 0 there is no candidate");
  expect_eq(cand(5, 0, true, 45, true), std::vector<int>{20, 45}, "prior sample adds");
  expect_eq(cand(5, 31, false, 0, true), std::vector<int>{6, 50}, "block 4 lies outside the frame, and col 32 does not wrap to col 0 of fine row 5");
  expect_eq(cand(4, 0, false, 0, true), std::vector<int>{20, 20}, "fine row 4 takes block-row 0 as the block-row above");
  expect_eq(cand(4, 0, false, 0, false), std::vector<int>{}, "fine row 4 has nothing of its own");
  expect_eq(cand(3, 8, false, 0, true), std::vector<int>{20, 20}, "block-row 0 has no block-row above");
  expect_eq(cand(0, 8, false, 0, true), std::vector<int>{20, 20}, "fine row 0 takes its own block-row only");
  expect_eq(cand(7, 24, false, 0, true), std::vector<int>{6, 6}, "block-row 0 block 1 is two blocks from block 3");

  auto leaves = [&](int j, int b, int d1) { return stage::leaves_row_above(l_kept, l_d, fblocks, j, b, d1); };
  expect(!leaves(5, 8, 29) && !leaves(5, 8, 37), "4 from the row above is kept");
  expect(leaves(5, 8, 28) && leaves(5, 8, 38), "5 from the row above is dropped");
  expect(!leaves(5, 9, 37) && leaves(5, 9, 35), "col 10 is a neighbour of col 9, col 7 is not");
  expect(leaves(5, 11, 20) && !leaves(5, 12, 20) && !leaves(5, 13, 20), "only b - 1 to b + 1 count");
  expect(!leaves(5, 0, 20) && !leaves(5, 31, 50), "no wrap to the other edge of the row");
  expect(!leaves(6, 8, 0) && !leaves(0, 8, 0), "rows without a kept neighbour above keep everything");
  expect(leaves(5, 30, 45) && !leaves(5, 30, 46), "col 31 at the right edge");
}

void case_search_ties() {
  stage::Plane flat;
  flat.width = 64;
  flat.lines = 16;
  flat.pix.assign(64 * 16, 100);
  const std::vector<int> pos = {3, 4, 5, 6, 7};
  stage::Winner w = stage::local_search(flat, flat, 30, 8, 1, 0, pos, 8, false, 0, 45);
  expect(w.found && w.pos == 3 && w.cost == 0, "local tie goes to the lower d");
  w = stage::local_search(flat, flat, 30, 8, -1, 0, pos, 8, true, 6, 45);
  expect(w.found && w.pos == 6 && w.cost == 0, "local prior picks d 6");
  w = stage::local_search(flat, flat, 30, 8, 1, 0, pos, 2, true, 10, 45);
  expect(w.pos == 7 && w.cost == 6, "local prior cost ALPHA_L * |d - pL|");
  w = stage::global_search(flat, flat, 20, 8, 1, 0, 32, 16, false, 0, 128);
  expect(w.found && w.pos == 0, "global tie goes to the lower k");
  w = stage::global_search(flat, flat, 20, 8, 1, 0, 32, 1, true, 9, 128);
  expect(w.pos == 4 && w.cost == 1, "global prior cost ALPHA_G * |2k - pL|, tie to lower k");
  w = stage::global_search(flat, flat, 5, 8, 1, 3, 32, 0, false, 0, 128);
  expect(w.found && w.pos == 0, "global position legal at the edge");
  w = stage::global_search(flat, flat, 2, 8, 1, 3, 32, 0, false, 0, 128);
  expect(!w.found, "no legal global position");
}

// Plane of `lines` rows whose every row is column(x)
stage::Plane columns(int width, int lines, int (*column)(int)) {
  stage::Plane p;
  p.width = width;
  p.lines = lines;
  p.pix.resize(static_cast<size_t>(width) * lines);
  for (int y = 0; y < lines; ++y) {
    for (int x = 0; x < width; ++x) p.pix[static_cast<size_t>(y) * width + x] = static_cast<uint8_t>(column(x));
  }
  return p;
}

int stripe4(int x) {
  const int wave[4] = {60, 140, 200, 140};
  return wave[x & 3];
}

// Uniqueness on the SAD alone, around the cost winner
void case_uniqueness() {
  stage::Plane flat;
  flat.width = 64;
  flat.lines = 16;
  flat.pix.assign(64 * 16, 100);
  const std::vector<int> pos = {3, 4, 5, 6, 7, 8, 9};

  // cost(d) = 10 |d - 6| would clear MARGIN_L 19 two away, but every SAD is 0
  stage::Winner w = stage::local_search(flat, flat, 30, 8, 1, 0, pos, 10, true, 6, 19);
  expect(w.pos == 6 && w.cost == 0 && !w.unique, "flat local window with a prior: the prior picks d 6 but the SADs tie");
  w = stage::local_search(flat, flat, 30, 8, 1, 0, pos, 8, false, 0, 0);
  expect(w.pos == 3 && !w.unique, "untextured local window is not unique even with MARGIN_L 0");
  w = stage::local_search(flat, flat, 30, 8, 1, 0, {5, 6}, 8, false, 0, 4095);
  expect(w.pos == 5 && w.unique, "local direction with no position two away is unique");

  // only positions 0 and 1 are legal at xc 5, offd 4, so the ties beyond do not count
  w = stage::global_search(flat, flat, 5, 8, 1, 4, 32, 0, false, 0, 4095);
  expect(w.found && w.pos == 0 && w.unique, "illegal global positions do not count against uniqueness");
  w = stage::global_search(flat, flat, 6, 8, 1, 4, 32, 0, false, 0, 0);
  expect(w.found && w.pos == 0 && !w.unique, "a legal global tie two away is not unique");

  // cost(k) = 64 |2k - 10| puts k 3 and 7 at 256 over the winner, the SADs stay 0
  w = stage::global_search(flat, flat, 40, 8, 1, 0, 32, 64, true, 10, 128);
  expect(w.pos == 5 && w.cost == 0 && !w.unique, "flat global block with a prior is not unique");

  // decimated stripes of period 4 (8 camera pixels): k 1 and k 5 have the same SAD
  stage::Plane left = columns(64, 16, stripe4);
  stage::Plane right = columns(64, 16, [](int x) { return stripe4(x + 1); });
  w = stage::global_search(left, right, 40, 8, 1, 0, 8, 0, false, 0, 128);
  expect(w.found && w.pos == 1 && w.cost == 0 && !w.unique, "stripes of period 8: k 1 and k 5 tie, not unique");
  w = stage::global_search(left, right, 40, 8, 1, 0, 4, 0, false, 0, 128);
  expect(w.found && w.pos == 1 && w.unique, "stripes with GCELLS 4 have no alias in range");
  // a prior at pL 2 adds 64 * 8 = 512 to k 5, past MARGIN_G, but its SAD is still 0
  w = stage::global_search(left, right, 40, 8, 1, 0, 8, 64, true, 2, 128);
  expect(w.found && w.pos == 1 && w.cost == 0 && !w.unique, "stripes with a prior at k 1 stay ambiguous");
  w = stage::global_search(right, left, 40, 8, -1, 0, 8, 64, true, 2, 128);
  expect(w.found && w.pos == 1 && !w.unique, "stripes right to left with a prior stay ambiguous");

  // local stripes of period 8 at d 10: a range of 16 to 22 holds only the alias
  // at d 18, and the guard brings in d 10 and d 26
  stage::Plane stripes_l = columns(120, 16, [](int x) { return stripe4(x >> 1); });
  stage::Plane stripes_r = columns(120, 16, [](int x) { return stripe4((x + 10) >> 1); });
  std::vector<int> range;
  for (int d = 16; d <= 22; ++d) range.push_back(d);
  w = stage::local_search(stripes_l, stripes_r, 60, 8, 1, 0, range, 8, false, 0, 45);
  expect(w.pos == 18 && w.sad == 0 && w.unique, "local stripes without a guard keep the alias d 18");
  w = stage::local_search(stripes_l, stripes_r, 60, 8, 1, 0, range, 8, false, 0, 45,
                          stage::local_guard(range, 63));
  expect(w.pos == 18 && w.sad == 0 && !w.unique, "a guard position one period away makes d 18 ambiguous");
  w = stage::local_search(stripes_r, stripes_l, 42, 8, -1, 0, range, 8, false, 0, 45,
                          stage::local_guard(range, 63));
  expect(w.pos == 18 && !w.unique, "the guard works right to left too");
  w = stage::local_search(stripes_l, stripes_r, 60, 8, 1, 0, range, 8, false, 0, 45, {10, 26, 200});
  expect(w.pos == 18 && !w.unique, "a guard position never wins, even at the same SAD");
  w = stage::local_search(stripes_l, stripes_r, 22, 8, 1, 0, range, 8, false, 0, 45, {26});
  expect(w.found && w.pos == 18 && w.unique, "an illegal guard position is no rival");

  // the example of the text: k 9 gives the range 16..20 and the window 3..34,
  // where 34 is as good a rival as 10 and 26
  const std::vector<int> narrow = {16, 17, 18, 19, 20};
  w = stage::local_search(stripes_l, stripes_r, 60, 8, 1, 0, narrow, 8, false, 0, 45, stage::local_guard(narrow, 63));
  expect(w.pos == 18 && w.sad == 0 && !w.unique, "range 16..20 of the stripes is ambiguous");
  w = stage::local_search(stripes_l, stripes_r, 60, 8, 1, 0, narrow, 8, false, 0, 45, {34});
  expect(w.pos == 18 && !w.unique, "d 34 at the top of the window is a rival on its own");

  // tiles 16 wide at d 26 under a background at d 8: range 6..10, window 0..31
  stage::Plane tiles_l = columns(120, 16, [](int x) { return 12 * std::abs(x % 16 - 8); });
  stage::Plane tiles_r = columns(120, 16, [](int x) { return 12 * std::abs((x + 26) % 16 - 8); });
  const std::vector<int> background = {6, 7, 8, 9, 10};
  const std::vector<int> tile_guard = stage::local_guard(background, 63);
  w = stage::local_search(tiles_l, tiles_r, 60, 8, 1, 0, background, 8, false, 0, 45);
  expect(w.pos == 10 && w.sad == 0 && w.unique, "tiles without a guard keep the alias d 10");
  w = stage::local_search(tiles_l, tiles_r, 60, 8, 1, 0, background, 8, false, 0, 45, tile_guard);
  expect(w.pos == 10 && !w.unique, "the window 0..31 reaches the tiles at d 26");
  w = stage::local_search(tiles_r, tiles_l, 50, 8, -1, 0, background, 8, false, 0, 45, tile_guard);
  expect(w.pos == 10 && !w.unique, "the tiles right to left see d 26 too");
  std::vector<int> eight_each;
  for (int d : tile_guard) {
    if (d <= 18) eight_each.push_back(d);
  }
  w = stage::local_search(tiles_l, tiles_r, 60, 8, 1, 0, background, 8, false, 0, 45, eight_each);
  expect(w.pos == 10 && w.unique, "a guard of eight above the range would not reach d 26");

  // ramp: L(x) = 2x, R(x) = 2x + 10, so SAD(d) = 90 |d - 5| with its minimum at d 5.
  // ALPHA_L 200 with pL 8 moves the cost winner to d 8 (cost = SAD = 270). Under
  // the cost, d 6 (490) and d 5 (600) would clear 270 + 30, but SAD(5) = 0 does not.
  stage::Plane ramp_l = columns(120, 16, [](int x) { return 2 * x; });
  stage::Plane ramp_r = columns(120, 16, [](int x) { return 2 * x + 10; });
  const std::vector<int> near = {2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
  w = stage::local_search(ramp_l, ramp_r, 60, 8, 1, 0, near, 0, false, 0, 30);
  expect(w.pos == 5 && w.sad == 0 && w.unique, "ramp without a prior: d 5 unique");
  w = stage::local_search(ramp_l, ramp_r, 60, 8, 1, 0, near, 200, true, 8, 30);
  expect(w.pos == 8 && w.sad == 270 && w.cost == 270 && !w.unique,
         "ramp with a prior: cost winner d 8 is judged on SADs, and SAD(5) = 0 is a rival");

  // pick_winner by hand. SADs 200 200 100 0 20 40 200 200, a prior moves the
  // winner to 4 (SAD 20). Around 4 every rival two away is above 20 + 50. Around
  // the SAD minimum at 3, position 5 (40) would not clear 0 + 50.
  const std::vector<int> eight = {0, 1, 2, 3, 4, 5, 6, 7};
  const std::vector<int> sads = {200, 200, 100, 0, 20, 40, 200, 200};
  const std::vector<int> costs = {400, 360, 220, 80, 20, 80, 280, 320};
  w = stage::pick_winner(eight, costs, sads, 50);
  expect(w.pos == 4 && w.sad == 20 && w.unique, "uniqueness around the cost winner, not the SAD minimum");
  // SAD(7) 65 clears the SAD minimum by more than 50 but not the winner's SAD
  std::vector<int> sads65 = sads;
  sads65[7] = 65;
  w = stage::pick_winner(eight, costs, sads65, 50);
  expect(w.pos == 4 && !w.unique, "the margin is added to the winner's SAD: 65 <= 20 + 50");
  // a cost winner two away from the SAD minimum is never unique
  w = stage::pick_winner(eight, {400, 360, 220, 80, 60, 20, 280, 320}, sads, 0);
  expect(w.pos == 5 && !w.unique, "the SAD minimum two away is a rival of the cost winner");

  // pick_winner on its own: ties to the lower position, strict margin
  w = stage::pick_winner({0, 1, 2, 3}, {50, 10, 30, 10}, {50, 10, 30, 10}, 0);
  expect(w.pos == 1 && !w.unique, "pick_winner tie two away");
  w = stage::pick_winner({0, 1, 2, 4}, {50, 10, 11, 21}, {50, 10, 11, 21}, 10);
  expect(w.pos == 1 && w.unique, "pick_winner 21 > 10 + 10");
  w = stage::pick_winner({}, {}, {}, 0);
  expect(!w.found, "pick_winner with no legal position");
}

// Triangle wave of period 36 camera pixels
int wave36(int x) { return 7 * std::abs(((x % 36) + 36) % 36 - 18); }
int wave36_right(int x) { return wave36(x + 10); }

// A split range searches 2..17 and 37..52. The texture repeats every 36
// pixels, so the true d 10 has its only alias d 46 in the other window.
void case_split_uniqueness() {
  const stage::Plane left = columns(128, 16, wave36);
  const stage::Plane right = columns(128, 16, wave36_right);
  const std::vector<int> split = stage::local_positions(4, 50, 63);
  expect(split.size() == 32 && split[15] == 17 && split[16] == 37, "split range 2..17 and 37..52");
  std::vector<int> first(split.begin(), split.begin() + 16);

  stage::Winner w = stage::local_search(left, right, 62, 8, 1, 0, first, 0, false, 0, 45);
  expect(w.pos == 10 && w.sad == 0 && w.unique, "first window alone: d 10 unique");
  w = stage::local_search(left, right, 62, 8, 1, 0, split, 0, false, 0, 45);
  expect(w.pos == 10 && w.sad == 0 && !w.unique, "split range: the alias d 46 in the second window is a rival");
  w = stage::local_search(right, left, 52, 8, -1, 0, split, 0, false, 0, 45);
  expect(w.pos == 10 && !w.unique, "split range right to left: d 46 in the second window is a rival");
  // a prior at 10 does not hide the alias
  w = stage::local_search(left, right, 62, 8, 1, 0, split, 8, true, 10, 45);
  expect(w.pos == 10 && !w.unique, "split range with a prior at d 10 stays ambiguous");
}

// Outcomes of a searched block: kept, consistency reject, ambiguous
void case_verdict() {
  auto winner = [](int pos, bool unique) {
    stage::Winner w;
    w.found = true;
    w.pos = pos;
    w.unique = unique;
    return w;
  };
  stage::Verdict v = stage::judge_pair(winner(6, true), winner(7, true));
  expect(v.kept && !v.ambiguous && !v.reject, "unique pair one apart is kept");
  v = stage::judge_pair(winner(6, true), winner(9, true));
  expect(!v.kept && !v.ambiguous && v.reject, "unique pair three apart is a consistency reject");
  v = stage::judge_pair(winner(6, false), winner(9, true));
  expect(!v.kept && v.ambiguous && !v.reject, "forward not unique: ambiguous, not a reject");
  v = stage::judge_pair(winner(6, true), winner(6, false));
  expect(!v.kept && v.ambiguous && !v.reject, "backward not unique with equal positions: ambiguous, not kept");
  v = stage::judge_pair(stage::Winner{}, stage::Winner{});
  expect(!v.kept && !v.ambiguous && !v.reject, "no legal position: none of the three");
  bool threw = false;
  try {
    stage::judge_pair(winner(6, true), stage::Winner{});
  } catch (const std::logic_error&) {
    threw = true;
  }
  expect(threw, "a backward search without a legal position is a model error");
}

void case_cleanup() {
  // 3 blocks by 2 rows
  // row 0: T U T   row 1: U U T
  const std::vector<uint8_t> raw = {1, 0, 1, 0, 0, 1};
  const std::vector<uint8_t> got = stage::clean_classes(raw, 3, 2);
  // (0,0) n 1 t 0 -> U; (0,1) n 2 t 2 -> T; (0,2) n 1 t 0 -> U;
  // (1,0) n 3 (right, above, above-right) t 1 -> U; (1,1) n 5 t 3 -> U; (1,2) n 3 t 2 -> T
  expect_eq(got, std::vector<uint8_t>{0, 1, 0, 0, 0, 1}, "cleanup");
}

// A frame with no texture fails the targets as soon as one disparity is kept,
// even one equal to the truth
void case_untextured_accuracy() {
  Truth truth;
  truth.width = 32;
  truth.height = 16;
  truth.disp.assign(32 * 16, 20.0f);
  truth.occ.assign(32 * 16, 0);
  truth.tex.assign(32 * 16, 0);
  FrameResult res;
  for (int j = 0; j < 4; ++j) {
    for (int b = 0; b < 8; ++b) res.sparse.push_back(SparseTx{0, j, b, b == 7, false, 0, false, 0});
  }
  std::ostringstream log;
  std::string why;
  Accuracy a = measure_accuracy(res, truth, 0, log);
  const bool meets = a.untextured_frames == 1 && accuracy_meets(a, &why);
  expect(meets, "untextured frame with nothing kept meets: " + why);
  res.sparse[9].lr_kept = true;
  res.sparse[9].lr_d = 20;
  a = measure_accuracy(res, truth, 0, log);
  expect(a.kept == 1 && a.kept_close == 0 && !accuracy_meets(a, &why),
         "untextured frame with one disparity kept fails");
  truth.tex[0] = 1;
  a = measure_accuracy(res, truth, 0, log);
  expect(a.untextured_frames == 0 && a.kept_close == 1, "a frame with texture counts the kept truth as close");
}

// Random rows: every base and interpolated path keeps its invariants, and the
// fill formula lands exactly on vb at pb, so the segment joins need no rule
void case_random_rows() {
  uint32_t state = 12345;
  auto next = [&state](int n) {
    state = state * 1664525u + 1013904223u;
    return static_cast<int>((state >> 8) % static_cast<uint32_t>(n));
  };
  int path_bad = 0, interp_bad = 0;
  std::string why;
  for (int trial = 0; trial < 300; ++trial) {
    const int width = 32 * (1 + next(4));
    std::vector<int> ra(width), rb(width);
    for (int x = 0; x < width; ++x) {
      ra[x] = std::max(x ? ra[x - 1] : 0, std::min(width - 1, x + next(40) - 20));
      rb[x] = std::max(x ? rb[x - 1] : 0, std::min(width - 1, x - next(64)));
    }
    const std::vector<uint8_t> a = stage::base_path(ra), b = stage::base_path(rb);
    if (!check_path_cmds(a, width, &why) || !check_path_cmds(b, width, &why)) ++path_bad;
    for (int q = 1; q < 4; ++q) {
      const std::vector<uint8_t> m = stage::interp_path(a, b, q);
      if (!check_path_cmds(m, width, &why) || !check_interp(a, b, q, m, &why)) ++interp_bad;
    }
  }
  expect(path_bad == 0, "random base paths keep 2W - 2 commands ending at (W - 1, W - 1)");
  expect(interp_bad == 0, "random interpolated paths stay within half a pixel and end at (W - 1, W - 1)");

  int join_bad = 0;
  for (int m = 1; m < 480; ++m) {
    const int64_t r = stage::recip(m);
    for (int diff = -255; diff <= 255; diff += 17) {
      const int64_t step = (static_cast<int64_t>(diff) * r * (4 * m) + (int64_t{1} << 19)) >> 20;
      if (step != diff) ++join_bad;
    }
  }
  expect(join_bad == 0, "fill reaches vb at pb for m up to 479");
}

// Scene runs

std::string digest(const FrameResult& r) {
  std::ostringstream s;
  for (const auto& t : r.peaks) s << t.frame << t.brow << t.block << t.last << t.mask_on << t.textured << t.search << t.row << ',' << t.col << ';';
  for (const auto& t : r.gres) s << t.lr_kept << t.lr_k << ',' << t.rl_kept << t.rl_k << ',' << t.amb << ';';
  for (const auto& t : r.sparse) s << t.lr_kept << t.lr_d << ',' << t.rl_kept << t.rl_d << ';';
  for (const auto& t : r.dense) s << t.lr_valid << t.lr_d << ',' << t.rl_valid << t.rl_d << ';';
  for (const auto& t : r.fused) s << t.r << t.flag << ';';
  for (const auto& t : r.paths) s << t.cmds << ';';
  for (int e = 0; e < 2; ++e) {
    for (const auto& l : r.eye[e]) {
      s << l.err;
      for (uint32_t p : l.pix) s << p << ',';
    }
  }
  const Stats& st = r.stats;
  s << st.g_search << st.g_keep << st.g_reject << st.l_search << st.l_keep << st.l_reject << st.textured << st.late_prior;
  return s.str();
}

std::string base_name(const std::string& path) {
  const size_t slash = path.find_last_of('/');
  std::string b = slash == std::string::npos ? path : path.substr(slash + 1);
  const size_t dot = b.rfind(".scn");
  return dot == std::string::npos ? b : b.substr(0, dot);
}

bool starts_with(const std::string& s, const char* p) { return s.rfind(p, 0) == 0; }

// Every interior block of the constant scene is known: d 12, k 6
void check_const_plane(const Scene& sc, const FrameResult& r, const std::string& tag) {
  const int d = 12;
  int bad = 0, checked = 0;
  for (const SparseTx& t : r.sparse) {
    const int x = 4 * t.col + 2;
    if (x - 4 - d < 0) continue;
    ++checked;
    const SparseTx& rl = r.sparse[static_cast<size_t>(t.row) * (sc.width / 4) + ((x - d) >> 2)];
    if (!t.lr_kept || t.lr_d != d || !rl.rl_kept || rl.rl_d != d) ++bad;
  }
  expect(checked > 0 && bad == 0, tag + " every interior sparse pair is d 12 (" + std::to_string(bad) +
                                      " of " + std::to_string(checked) + " differ)");
  int gbad = 0;
  for (size_t i = 0; i < r.gres.size(); ++i) {
    const int xp = 16 * r.peaks[i].block + r.peaks[i].col;
    if (xp - 8 - 6 < 0) continue;
    if (!r.gres[i].lr_kept || r.gres[i].lr_k != 6) ++gbad;
  }
  expect(gbad == 0, tag + " every interior global result is k 6");
}

// Counters against the transactions: every searched global block is kept,
// rejected for consistency, ambiguous or without a legal position, and the
// kept flags match the counts
int g_frames_reject_and_amb = 0;

int check_counts(const Scene& sc, const FrameResult& r, const std::string& tag) {
  const int wd = sc.width / 2, gcells = sc.d_max / 2 + 1;
  const int offd = sc.regs.offset >= 0 ? sc.regs.offset / 2 : -((-sc.regs.offset + 1) / 2);
  int no_legal = 0, kept = 0, amb = 0, amb_bad = 0;
  for (size_t i = 0; i < r.gres.size(); ++i) {
    const PeakTx& p = r.peaks[i];
    const GresTx& q = r.gres[i];
    const int xp = 16 * p.block + p.col;
    bool legal = false;
    for (int k = 0; k < gcells; ++k) legal = legal || (xp - k - offd >= 0 && xp - k - offd <= wd - 1);
    if (p.search && !legal) ++no_legal;
    kept += q.lr_kept;
    amb += q.amb;
    if (q.amb && (!p.search || !legal)) ++amb_bad;
    if (q.amb && q.lr_kept) ++amb_bad;
  }
  expect(amb_bad == 0, tag + " amb only on searched, unkept blocks with a legal position (" +
                           std::to_string(amb_bad) + " others)");
  expect(amb == r.detail.g_ambiguous, tag + " amb bits match the model's own count");
  expect(kept == r.stats.g_keep && r.stats.g_search == r.stats.g_keep + r.stats.g_reject + amb + no_legal,
         tag + " g_search " + std::to_string(r.stats.g_search) + " = g_keep " + std::to_string(r.stats.g_keep) +
             " + g_reject " + std::to_string(r.stats.g_reject) + " + " + std::to_string(amb) + " ambiguous + " +
             std::to_string(no_legal) + " without a legal position, " + std::to_string(kept) + " kept in the rows");
  if (r.stats.g_reject > 0 && amb > 0) ++g_frames_reject_and_amb;
  int lkept = 0;
  for (const SparseTx& t : r.sparse) lkept += t.lr_kept;
  expect(lkept == r.stats.l_keep &&
             r.stats.l_search == r.stats.l_keep + r.stats.l_reject + r.detail.l_ambiguous + r.detail.l_dropped,
         tag + " l_search " + std::to_string(r.stats.l_search) + " = l_keep " + std::to_string(r.stats.l_keep) +
             " + l_reject " + std::to_string(r.stats.l_reject) + " + " + std::to_string(r.detail.l_ambiguous) +
             " ambiguous + " + std::to_string(r.detail.l_dropped) + " dropped against the row above, " +
             std::to_string(lkept) + " kept in the rows");
  return no_legal;
}

void run_scene(const std::string& path, double* worst_ms) {
  Scene sc;
  std::string err;
  if (!read_scene(path, &sc, &err)) {
    expect(false, "read " + err);
    return;
  }
  const std::string name = base_name(path);
  Build build = test_build();
  build.d_max = sc.d_max;
  Model model(build), again(build);
  Accuracy tot;
  std::ostringstream misses;
  int tiled_above = 0, tiled_dropped = 0;
  for (size_t f = 0; f < sc.frames.size(); ++f) {
    const std::string tag = name + " frame " + std::to_string(f);
    const auto t0 = std::chrono::steady_clock::now();
    const FrameResult r = model.run_frame(sc.regs, sc.frames[f], FrameCtl{});
    const double ms = std::chrono::duration<double, std::milli>(std::chrono::steady_clock::now() - t0).count();
    if (sc.width == build.w_max && sc.height == build.h_max && ms > *worst_ms) *worst_ms = ms;
    const FrameResult r2 = again.run_frame(sc.regs, sc.frames[f], FrameCtl{});
    expect(digest(r) == digest(r2), tag + " deterministic");
    expect(r.peaks.empty() || r.peaks[0].frame == static_cast<int>(f % 2), tag + " parity");

    std::string why;
    const bool frame_ok = check_frame(r, sc.width, sc.height, sc.regs.offset, &why);
    expect(frame_ok, tag + " invariants: " + why);
    int interp_bad = 0;
    const int rows = sc.height / 4;
    for (int y = 3; y < 4 * (rows - 1) + 2; ++y) {
      const int j = (y - 2) >> 2, a = (y - 2) & 3;
      if (a == 0) continue;
      if (!check_interp(r.detail.base[j], r.detail.base[j + 1], a, r.detail.line_cmds[y], &why)) ++interp_bad;
    }
    expect(interp_bad == 0, tag + " rounded paths within half a pixel");
    expect(r.eye[0].size() == static_cast<size_t>(sc.height) && r.eye[1].size() == static_cast<size_t>(sc.height),
           tag + " eye line counts");

    check_counts(sc, r, tag);

    if (starts_with(name, "const_plane")) check_const_plane(sc, r, tag);
    if (starts_with(name, "flat")) {
      expect(r.stats.textured == 0, tag + " flat frame has no textured block");
      expect(r.detail.mask_on == (f > 0), tag + " mask on after a frame with count 0");
      expect(f == 0 || r.stats.g_search == 0, tag + " masked flat frame searches nothing");
      expect(f > 0 || (r.stats.g_search > 0 && r.detail.g_ambiguous == r.stats.g_search && r.stats.l_search == 0),
             tag + " unmasked flat frame: every searched global block ambiguous, no local search");
      expect(r.stats.g_reject == 0 && r.stats.g_keep == 0 && r.stats.l_reject == 0,
             tag + " flat frame: ambiguous blocks count no keep and no reject");
    }
    if (starts_with(name, "mask_mixed")) {
      expect(r.detail.mask_on == (f > 0), tag + " mask on from the second frame");
      expect(f == 0 || r.stats.g_search == r.stats.textured, tag + " masked frame searches textured blocks only");
      expect(f > 0 || r.detail.l_vetoed > 0, tag + " local blocks with candidates vetoed by an ambiguous global block");
    }
    if (starts_with(name, "tiled_wall")) {
      tiled_above += r.detail.l_global_above;
      tiled_dropped += r.detail.l_dropped;
    }
    if (starts_with(name, "const_plane") && f == 0) {
      // a kept sample 5 from its neighbour above must fail the frame check
      FrameResult bent = r;
      const size_t fblocks = static_cast<size_t>(sc.width / 4);
      const size_t at = 8 * fblocks + fblocks / 2;
      const bool both = bent.sparse[at].lr_kept && bent.sparse[at - fblocks].lr_kept;
      bent.sparse[at].lr_d = bent.sparse[at - fblocks].lr_d + 5;
      std::string bent_why;
      const bool caught = both && !check_frame(bent, sc.width, sc.height, sc.regs.offset, &bent_why) &&
                          bent_why.find("of the row above") != std::string::npos;
      expect(caught,
             tag + " frame check finds a kept sample 5 from the row above: " + bent_why);
    }
    if (starts_with(name, "depth_edge_wide")) {
      expect(r.detail.split_windows > 0, tag + " a candidate span over 32 occurs");
    }
    expect(r.detail.prior_used == (f > 0 && sc.regs.prior_en), tag + " prior use");

    misses << " " << tag << "\n";
    const Accuracy a = measure_accuracy(r, sc.truth[f], 6, misses);
    tot.add(a);
    std::printf("  %-34s kept %4d within 1 px %6.2f%%  grid valid %6.2f%%  dense ok %6.2f%%  dense valid %6.2f%%  "
                "g %d/%d/%d amb %d l %d/%d/%d amb %d tex %d split %d dropped %d above %d\n",
                tag.c_str(), a.kept, 100 * a.sparse_accuracy(), 100 * a.sparse_valid(), 100 * a.dense_accuracy(),
                100 * a.dense_valid(), r.stats.g_search, r.stats.g_keep, r.stats.g_reject, r.detail.g_ambiguous,
                r.stats.l_search, r.stats.l_keep, r.stats.l_reject, r.detail.l_ambiguous, r.stats.textured,
                r.detail.split_windows, r.detail.l_dropped, r.detail.l_global_above);
  }

  const Accuracy& a = tot;
  std::string why;
  const bool ok = accuracy_meets(a, &why);
  if (a.untextured_frames == a.frames) {
    std::printf("  %-34s no texture in any frame: %d disparities kept, %d pixels flagged, %d beats valid "
                "(target 0): %s\n",
                name.c_str(), a.kept, a.dense_flagged, a.beats, ok ? "meets" : (sc.accuracy_target ? "FAIL" : "below, known issue"));
  } else {
    std::printf("  %-34s total valid within 1 px %6.2f%% (target 95%%), textured valid %6.2f%% (target 80%%): %s\n",
                name.c_str(), 100 * a.beat_accuracy(), 100 * a.beat_valid(),
                ok ? (sc.accuracy_target ? "meets" : "meets, but listed in accuracy_known")
                   : (sc.accuracy_target ? "FAIL" : "below, known issue"));
  }
  if (starts_with(name, "tiled_wall")) {
    expect(tiled_above > 0, name + " global results of the block-row above widen some local range");
    expect(tiled_dropped > 0, name + " some kept local pair leaves the row above by more than 4");
  }
  if (!ok) std::cout << misses.str();
  if (sc.accuracy_target) {
    expect(ok, name + " accuracy targets: " + why);
  } else {
    expect(!ok, name + " meets the accuracy targets but is listed in accuracy_known of scenes.json");
    ++g_known;
  }
}

// Global results on one frame as MARGIN_G grows: a larger margin never keeps
// a block that a smaller one rejected, nor clears an amb bit
void case_margin_order(const std::string& path) {
  Scene sc;
  std::string err;
  if (!read_scene(path, &sc, &err)) {
    expect(false, "read " + err);
    return;
  }
  Build build = test_build();
  build.d_max = sc.d_max;
  const int margins[] = {0, 128, 1024, 4095};
  std::vector<FrameResult> runs;
  for (int m : margins) {
    Regs regs = sc.regs;
    regs.margin_g = m;
    Model model(build);
    runs.push_back(model.run_frame(regs, sc.frames[0], FrameCtl{}));
  }
  int bad = 0;
  for (size_t m = 1; m < runs.size(); ++m) {
    for (size_t i = 0; i < runs[m].gres.size(); ++i) {
      const GresTx& lo = runs[m - 1].gres[i];
      const GresTx& hi = runs[m].gres[i];
      if ((hi.lr_kept && !lo.lr_kept) || (lo.amb && !hi.amb)) ++bad;
    }
  }
  const std::string name = base_name(path);
  expect(bad == 0, name + " global keep and amb are monotone in MARGIN_G");
  expect(runs[0].detail.g_ambiguous < runs[3].detail.g_ambiguous,
         name + " MARGIN_G 4095 finds more ambiguous blocks than 0 (" + std::to_string(runs[0].detail.g_ambiguous) +
             ", " + std::to_string(runs[3].detail.g_ambiguous) + ")");
  std::printf("  %-34s ambiguous global blocks at MARGIN_G 0, 128, 1024, 4095: %d %d %d %d\n", name.c_str(),
              runs[0].detail.g_ambiguous, runs[1].detail.g_ambiguous, runs[2].detail.g_ambiguous,
              runs[3].detail.g_ambiguous);

  // MARGIN_L reaches the local matcher
  Regs strict = sc.regs;
  strict.margin_l = 4095;
  Model model(build);
  const FrameResult r = model.run_frame(strict, sc.frames[0], FrameCtl{});
  expect(r.stats.l_keep < runs[1].stats.l_keep, name + " MARGIN_L 4095 keeps fewer local pairs than 45");

  // with OFFSET 200 the leftmost blocks have no legal position, so no amb and no reject
  Regs far = sc.regs;
  far.offset = 200;
  Model shifted(build);
  const FrameResult s = shifted.run_frame(far, sc.frames[0], FrameCtl{});
  Scene moved = sc;
  moved.regs = far;
  expect(check_counts(moved, s, name + " OFFSET 200") > 0, name + " OFFSET 200 leaves blocks without a legal position");
  std::string why;
  const bool far_ok = check_frame(s, sc.width, sc.height, far.offset, &why);
  expect(far_ok, name + " OFFSET 200 invariants: " + why);
}

void run_prior_cases(const std::string& path) {
  Scene sc;
  std::string err;
  if (!read_scene(path, &sc, &err)) {
    expect(false, "read " + err);
    return;
  }
  Build build = test_build();
  build.d_max = sc.d_max;
  Regs regs = sc.regs;
  regs.prior_en = true;
  const int rows = sc.height / 4;

  // late rows count only when there is a prior
  {
    Model m(build);
    FrameCtl late;
    late.late_prior_rows = {1, 5, rows + 3};
    const FrameResult r0 = m.run_frame(regs, sc.frames[0], late);
    expect(r0.stats.late_prior == 0, "late prior rows without a prior count nothing");
    const FrameResult r1 = m.run_frame(regs, sc.frames[1 % sc.frames.size()], late);
    expect(r1.stats.late_prior == 2 && r1.detail.prior_used, "two late prior rows counted");
  }
  // a failed prior write, a new OFFSET or a clear enable leaves the next frame without prior
  {
    Model m(build);
    FrameCtl failed;
    failed.prior_write_failed = true;
    m.run_frame(regs, sc.frames[0], failed);
    expect(!m.run_frame(regs, sc.frames[0], FrameCtl{}).detail.prior_used, "failed prior write");
    expect(m.run_frame(regs, sc.frames[0], FrameCtl{}).detail.prior_used, "prior back after a good frame");
    Regs moved = regs;
    moved.offset = regs.offset + 2;
    expect(!m.run_frame(moved, sc.frames[0], FrameCtl{}).detail.prior_used, "OFFSET change drops the prior");
    Regs off = regs;
    off.prior_en = false;
    expect(!m.run_frame(off, sc.frames[0], FrameCtl{}).detail.prior_used, "prior enable clear");
    expect(!m.run_frame(regs, sc.frames[0], FrameCtl{}).detail.prior_used,
           "no prior after a frame that did not write one");
    FrameCtl errors;
    errors.prior_error_rows = {0, 2};
    errors.late_prior_rows = {2, 3};
    const FrameResult re = m.run_frame(regs, sc.frames[0], errors);
    expect(re.detail.prior_used && re.stats.dram_err == 1 && re.stats.late_prior == 2,
           "prior read errors and late rows counted once each");
    m.reset();
    const FrameResult r = m.run_frame(regs, sc.frames[0], FrameCtl{});
    expect(!r.detail.prior_used && r.peaks[0].frame == 0 && !r.detail.mask_on, "reset clears prior, mask and parity");
  }
  // a truncated frame is estimated over its complete block-rows and sends eye
  // lines for its complete lines
  {
    Model m(build);
    Frame shortf = sc.frames[0];
    shortf.lines = sc.height - 28;
    const FrameResult r = m.run_frame(regs, shortf, FrameCtl{});
    std::string why;
    const bool short_ok = check_frame(r, sc.width, sc.height, regs.offset, &why, shortf.lines) &&
                          r.eye[0].size() == static_cast<size_t>(shortf.lines) &&
                          r.sparse.size() == static_cast<size_t>(4 * (shortf.lines / 16) * (sc.width / 4));
    expect(short_ok, "truncated frame " + why);
  }
  // the bad line sets tuser[1] from that line on
  {
    Model m(build);
    FrameCtl bad;
    bad.bad = true;
    bad.bad_line = 9;
    const FrameResult r = m.run_frame(regs, sc.frames[0], bad);
    expect(!r.eye[0][8].err && r.eye[0][9].err && r.eye[1].back().err, "tuser[1] from the bad line on");
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::cout << "model stage cases\n";
  case_fill();
  case_median();
  case_fusion();
  case_path();
  case_eye();
  case_local_range();
  case_local_candidates();
  case_search_ties();
  case_uniqueness();
  case_split_uniqueness();
  case_verdict();
  case_untextured_accuracy();
  case_cleanup();
  case_random_rows();

  double worst_ms = 0;
  std::string prior_scene;
  std::cout << "model scenes (figures are the algorithm's, not the RTL's)\n";
  for (int i = 1; i < argc; ++i) {
    run_scene(argv[i], &worst_ms);
    if (base_name(argv[i]) == "occluding_box_256x128") prior_scene = argv[i];
  }
  expect(argc > 1, "scene files given");
  expect(!prior_scene.empty(), "occluding_box_256x128 scene present for the prior cases");
  expect(g_frames_reject_and_amb > 0, "some scene frame has both consistency rejects and ambiguous global blocks");
  if (!prior_scene.empty()) {
    run_prior_cases(prior_scene);
    case_margin_order(prior_scene);
  }

  std::printf("slowest 256x128 frame %.1f ms\n", worst_ms);
  expect(worst_ms > 0 && worst_ms < 1000.0, "a 256x128 frame runs in under a second");
  std::printf("%d checks passed, %d failed, %d known accuracy issues\n", g_pass, g_fail, g_known);
  return g_fail ? 1 : 0;
}
