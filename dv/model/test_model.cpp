#include <algorithm>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "alt_me_model.h"

using namespace altme;

namespace {

int failures = 0;

void check(const std::string& name, bool ok, const std::string& detail = "") {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  if (!ok) {
    ++failures;
    if (!detail.empty()) std::printf("    %s\n", detail.c_str());
  }
}

std::string expected_seen(long long expected, long long seen) {
  return "expected " + std::to_string(expected) + ", seen " + std::to_string(seen);
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%016llx", static_cast<unsigned long long>(value));
  return text;
}

// pictures
Plane make_plane(int width, int height, const std::function<int(int, int)>& sample) {
  Plane plane;
  plane.width = width;
  plane.height = height;
  plane.samples.resize(static_cast<size_t>(width) * height);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      plane.samples[static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(sample(x, y));
    }
  }
  return plane;
}

Plane noise_plane(int width, int height, int bitdepth, uint32_t seed) {
  std::mt19937 generator(seed);
  const uint32_t levels = 1u << bitdepth;
  return make_plane(width, height, [&](int, int) { return generator() % levels; });
}

Plane smooth_plane(int width, int height, int bitdepth, uint32_t seed) {
  const Plane noise = noise_plane(width, height, bitdepth, seed);
  return make_plane(width, height, [&](int x, int y) {
    int sum = 0;
    for (int dy = -4; dy <= 4; ++dy) {
      for (int dx = -4; dx <= 4; ++dx) sum += noise.at(x + dx, y + dy);
    }
    return sum / 81;
  });
}

Plane shifted_integer(const Plane& ref, int vx, int vy) {
  return make_plane(ref.width, ref.height, [&](int x, int y) { return ref.at(x + vx, y + vy); });
}

// whole-plane interpolation, written apart from the model's block predictor
Plane shifted_quarter(const Plane& ref, int bitdepth, int qx, int qy) {
  static const int kLuma[4][8] = {{0, 0, 0, 64, 0, 0, 0, 0},
                                  {-1, 4, -10, 58, 17, -5, 1, 0},
                                  {-1, 4, -11, 40, 40, -11, 4, -1},
                                  {0, 1, -5, 17, 58, -10, 4, -1}};
  const int shift1 = bitdepth - 8;
  const int shift3 = 14 - bitdepth;
  const int xf = qx & 3;
  const int yf = qy & 3;
  const int xi = qx >> 2;
  const int yi = qy >> 2;
  const int margin = 3;

  // horizontal pass with rows of margin above and below
  const int rows = ref.height + 2 * margin + 1;
  std::vector<int> horizontal(static_cast<size_t>(rows) * ref.width);
  for (int r = 0; r < rows; ++r) {
    const int y = r - margin + yi;
    for (int x = 0; x < ref.width; ++x) {
      int value = 0;
      if (xf == 0) {
        value = ref.at(x + xi, y);
      } else {
        for (int k = 0; k < 8; ++k) value += kLuma[xf][k] * ref.at(x + xi + k - 3, y);
        value >>= shift1;
      }
      horizontal[static_cast<size_t>(r) * ref.width + x] = value;
    }
  }

  const int max_sample = (1 << bitdepth) - 1;
  return make_plane(ref.width, ref.height, [&](int x, int y) {
    auto h = [&](int r) { return horizontal[static_cast<size_t>(r) * ref.width + x]; };
    int a = 0;
    if (xf == 0 && yf == 0) {
      a = h(y + margin) << shift3;
    } else if (yf == 0) {
      a = h(y + margin);
    } else {
      int sum = 0;
      for (int k = 0; k < 8; ++k) sum += kLuma[yf][k] * h(y + margin + k - 3);
      a = xf == 0 ? sum >> shift1 : sum >> 6;
    }
    return std::clamp((a + (1 << (shift3 - 1))) >> shift3, 0, max_sample);
  });
}

Descriptor base_descriptor() {
  Descriptor d;
  d.mode.sizes = 0xF;
  d.mode.cap = 240;
  d.mode.bitdepth10 = true;
  return d;
}

// primitives
void test_se_length() {
  const int lengths[] = {7, 7, 5, 5, 3, 1, 3, 5, 5, 7, 7};
  bool ok = true;
  std::string detail;
  for (int d = -5; d <= 5; ++d) {
    const unsigned seen = se_length(d);
    if (seen != static_cast<unsigned>(lengths[d + 5])) {
      ok = false;
      detail += "d " + std::to_string(d) + ": " + expected_seen(lengths[d + 5], seen) + "; ";
    }
  }
  check("se_length_small", ok, detail);

  const bool large = se_length(7) == 7 && se_length(8) == 9 && se_length(-8) == 9 &&
                     se_length(33027) == 33 && se_length(-32768) == 33 && se_length(32767) == 31;
  check("se_length_large", large);
}

void test_rate_cost() {
  struct Case {
    uint32_t lambda;
    int mv_x, mv_y, mvp_x, mvp_y;
    uint32_t expected;
  };
  const Case cases[] = {
      {0x10000, 0, 0, 0, 0, 2},     {0x38000, 4, -8, 0, 0, 56},
      {0x18000, 1, 0, 0, 0, 6},     {1, 0, 0, 0, 0, 0},
      {0x17FFF, 0, 0, 0, 0, 2},     {0x10000, 12, -4, 12, -4, 2},
      {0x20000, -3, 5, 1, 1, 28},   {0, 100, -100, 0, 0, 0},
      {0xFFFFFF, 259, 259, -32768, -32768, 16895},
  };
  for (const Case& c : cases) {
    const uint32_t seen = rate_cost(c.lambda, c.mv_x, c.mv_y, c.mvp_x, c.mvp_y);
    char name[96];
    std::snprintf(name, sizeof name, "rate_cost_%x_%d_%d_%d_%d", c.lambda, c.mv_x, c.mv_y, c.mvp_x,
                  c.mvp_y);
    check(name, seen == c.expected, expected_seen(c.expected, seen));
  }
}

void test_better() {
  check("better_cost", better(9, 40, 40, 10, 0, 0) && !better(10, 0, 0, 9, 40, 40));
  check("better_norm", better(10, 1, 1, 10, 3, 0) && !better(10, 3, 0, 10, 1, 1));
  check("better_y", better(10, 1, -1, 10, -1, 1) && better(10, 2, 0, 10, 1, 1));
  check("better_x", better(10, -1, 0, 10, 1, 0) && !better(10, 1, 0, 10, -1, 0));
  check("better_self", !better(10, 2, -3, 10, 2, -3));
}

// interpolation
void test_predict_constant() {
  bool ok = true;
  std::string detail;
  for (const int bitdepth : {8, 10}) {
    for (const int value : {0, 1, 100, (1 << bitdepth) - 1}) {
      const Plane ref = make_plane(32, 32, [&](int, int) { return value; });
      std::vector<uint16_t> block(8 * 8);
      for (int py = -5; py <= 5; ++py) {
        for (int px = -5; px <= 5; ++px) {
          predict(ref, bitdepth, 8, 8, 8, px, py, block.data());
          for (const uint16_t sample : block) {
            if (sample != value) {
              ok = false;
              detail = "depth " + std::to_string(bitdepth) + " at " + std::to_string(px) + "," +
                       std::to_string(py) + ": " + expected_seen(value, sample);
            }
          }
        }
      }
    }
  }
  check("predict_constant", ok, detail);
}

bool row_matches(const std::vector<uint16_t>& block, const std::vector<int>& row, int n,
                 std::string& detail) {
  for (int y = 0; y < n; ++y) {
    for (int x = 0; x < n; ++x) {
      if (block[y * n + x] != row[x]) {
        detail = "row " + std::to_string(y) + " column " + std::to_string(x) + ": " +
                 expected_seen(row[x], block[y * n + x]);
        return false;
      }
    }
  }
  return true;
}

void test_predict_ramp() {
  struct Case {
    const char* name;
    int bitdepth, x, px, py;
    std::vector<int> row;
  };
  const std::vector<Case> cases = {
      {"predict_ramp8_half_left", 8, 0, 2, 0, {7, 25, 40, 56, 72, 88, 104, 120}},
      {"predict_ramp8_half_right", 8, 8, 2, 0, {136, 152, 168, 184, 200, 216, 234, 242}},
      {"predict_ramp8_half_negative", 8, 8, -2, 0, {120, 136, 152, 168, 184, 200, 216, 234}},
      {"predict_ramp8_diagonal_left", 8, 0, 2, 2, {7, 25, 40, 56, 72, 88, 104, 120}},
      {"predict_ramp8_diagonal_right", 8, 8, 2, 1, {136, 152, 168, 184, 200, 216, 234, 242}},
      {"predict_ramp8_vertical", 8, 0, 0, 3, {0, 16, 32, 48, 64, 80, 96, 112}},
      {"predict_ramp8_quarter", 8, 4, 1, 0, {68, 84, 100, 116, 132, 148, 164, 180}},
      {"predict_ramp8_three_quarter", 8, 4, 3, 0, {76, 92, 108, 124, 140, 156, 172, 188}},
      {"predict_ramp10_half_left", 10, 0, 2, 0, {26, 98, 159, 224, 288, 352, 416, 480}},
      {"predict_ramp10_half_right", 10, 8, 2, 0, {544, 608, 672, 736, 801, 862, 934, 966}},
      {"predict_ramp10_diagonal_right", 10, 8, 2, 3, {544, 608, 672, 736, 801, 862, 934, 966}},
  };
  for (const Case& c : cases) {
    const int step = c.bitdepth == 8 ? 16 : 64;
    const Plane ref = make_plane(16, 8, [&](int x, int) { return step * x; });
    const int n = 8;
    std::vector<uint16_t> block(n * n);
    predict(ref, c.bitdepth, c.x, 0, n, c.px, c.py, block.data());
    std::string detail;
    check(c.name, row_matches(block, c.row, n, detail), detail);
  }
}

void test_predict_against_plane_shift() {
  bool ok = true;
  std::string detail;
  for (const int bitdepth : {8, 10}) {
    const Plane ref = noise_plane(48, 48, bitdepth, 11 + bitdepth);
    for (int qy = -7; qy <= 7; ++qy) {
      for (int qx = -7; qx <= 7; ++qx) {
        const Plane shifted = shifted_quarter(ref, bitdepth, qx, qy);
        for (const int position : {0, 16, 32}) {
          const int n = 16;
          std::vector<uint16_t> block(n * n);
          predict(ref, bitdepth, position, 32 - position, n, qx, qy, block.data());
          for (int y = 0; y < n; ++y) {
            for (int x = 0; x < n; ++x) {
              const int expected = shifted.at(position + x, 32 - position + y);
              if (block[y * n + x] != expected) {
                ok = false;
                detail = "depth " + std::to_string(bitdepth) + " vector " + std::to_string(qx) +
                         "," + std::to_string(qy) + ": " + expected_seen(expected, block[y * n + x]);
              }
            }
          }
        }
      }
    }
  }
  check("predict_full_scale_noise", ok, detail);
}

void test_shift_plane() {
  bool ok = true;
  std::string detail;
  for (const int bitdepth : {8, 10}) {
    const Plane ref = noise_plane(40, 24, bitdepth, 3 + bitdepth);
    for (int phase = 0; phase < 16; ++phase) {
      const int qx = 4 * (phase % 3) - 5 + (phase & 3);
      const int qy = -4 * (phase % 2) + 3 + (phase >> 2);
      const Plane expected = shifted_quarter(ref, bitdepth, qx, qy);
      const Plane seen = shift_plane(ref, bitdepth, qx, qy);
      if (seen.samples != expected.samples) {
        ok = false;
        detail = "depth " + std::to_string(bitdepth) + " vector " + std::to_string(qx) + "," +
                 std::to_string(qy);
      }
    }
  }
  check("shift_plane_every_phase", ok, detail);
}

void test_predict_integer() {
  const Plane ref = noise_plane(40, 40, 10, 5);
  const int n = 8;
  std::vector<uint16_t> block(n * n);
  predict(ref, 10, 4, 36, n, -12, 8, block.data());
  bool ok = true;
  for (int y = 0; y < n; ++y) {
    for (int x = 0; x < n; ++x) ok = ok && block[y * n + x] == ref.at(4 + x - 3, 36 + y + 2);
  }
  check("predict_integer_unchanged", ok);
}

// distortion
void test_distortion() {
  const int n = 16;
  const Plane cur = make_plane(32, 32, [](int x, int y) { return 300 + x - y; });
  std::vector<uint16_t> pred(n * n);
  for (int y = 0; y < n; ++y) {
    for (int x = 0; x < n; ++x) pred[y * n + x] = cur.at(8 + x, 8 + y);
  }
  check("satd_zero", satd(cur, 8, 8, n, pred.data()) == 0);
  check("sad_zero", sad(cur, 8, 8, n, pred.data()) == 0);

  bool ok = true;
  std::string detail;
  for (const int value : {1, 5, -5, 280}) {
    for (int position = 0; position < 64; ++position) {
      std::vector<uint16_t> impulse = pred;
      const int x = 8 + position % 8;
      const int y = position / 8;
      impulse[y * n + x] = static_cast<uint16_t>(impulse[y * n + x] - value);
      const uint32_t seen = satd(cur, 8, 8, n, impulse.data());
      if (seen != 16u * std::abs(value)) {
        ok = false;
        detail = "value " + std::to_string(value) + " at " + std::to_string(position) + ": " +
                 expected_seen(16 * std::abs(value), seen);
      }
    }
  }
  check("satd_impulse", ok, detail);

  std::vector<uint16_t> four = pred;
  for (const int offset : {0, 9, 8 * n + 2, 9 * n + 15}) four[offset] -= 5;
  check("satd_impulse_four_blocks", satd(cur, 8, 8, n, four.data()) == 320,
        expected_seen(320, satd(cur, 8, 8, n, four.data())));
  check("sad_impulse_four_blocks", sad(cur, 8, 8, n, four.data()) == 20);

  std::vector<uint16_t> pair = pred;
  pair[0] -= 1;
  pair[1] -= 1;
  check("satd_pair", satd(cur, 8, 8, n, pair.data()) == 16,
        expected_seen(16, satd(cur, 8, 8, n, pair.data())));

  std::vector<uint16_t> rounding = pred;
  for (int y = 0; y < 4; ++y) {
    for (int x = 0; x < 8; ++x) rounding[y * n + x] -= 1;
  }
  rounding[4 * n] -= 1;
  check("satd_rounding", satd(cur, 8, 8, n, rounding.data()) == 32,
        expected_seen(32, satd(cur, 8, 8, n, rounding.data())));

  std::vector<uint16_t> flat = pred;
  for (int y = 0; y < 8; ++y) {
    for (int x = 0; x < 8; ++x) flat[y * n + x] -= 3;
  }
  check("satd_dc", satd(cur, 8, 8, n, flat.data()) == 48,
        expected_seen(48, satd(cur, 8, 8, n, flat.data())));
}

// integer search
void test_tz_shift() {
  const Plane ref = noise_plane(256, 256, 8, 21);
  struct Case {
    int vx, vy;
    bool nostop;
  };
  const Case cases[] = {{1, 0, false},  {-2, 2, false}, {0, -1, false},  {1, 1, false},
                        {4, -4, true},  {0, 8, true},   {16, 16, true},  {-8, -24, true},
                        {48, 16, true}, {-64, 0, true}, {-16, 48, true}, {0, 64, true}};
  for (const Case& c : cases) {
    const Plane cur = shifted_integer(ref, c.vx, c.vy);
    Descriptor d = base_descriptor();
    d.mode.nostop = c.nostop;
    d.mvp_x = 12;
    d.mvp_y = -20;
    const ImeResult result = tz_search(cur, ref, 112, 96, 16, d);
    const bool ok = result.mv_x == c.vx && result.mv_y == c.vy && result.cost == 0 &&
                    result.evaluated <= result.charged && result.charged <= 240;
    const std::string name = "tz_shift_" + std::to_string(c.vx) + "_" + std::to_string(c.vy);
    check(name, ok,
          "seen " + std::to_string(result.mv_x) + "," + std::to_string(result.mv_y) + " cost " +
              std::to_string(result.cost));
  }
}

void test_tz_order() {
  const int points[80][2] = {
      {0, -1},    {-1, 0},   {1, 0},    {0, 1},     {-1, -1},   {1, -1},   {-1, 1},    {1, 1},
      {0, -2},    {-2, 0},   {2, 0},    {0, 2},     {-2, -2},   {2, -2},   {-2, 2},    {2, 2},
      {0, -4},    {-4, 0},   {4, 0},    {0, 4},     {-4, -4},   {4, -4},   {-4, 4},    {4, 4},
      {0, -8},    {-8, 0},   {8, 0},    {0, 8},     {-8, -8},   {8, -8},   {-8, 8},    {8, 8},
      {0, -16},   {-16, 0},  {16, 0},   {0, 16},    {-4, -12},  {4, -12},  {-4, 12},   {4, 12},
      {-8, -8},   {8, -8},   {-8, 8},   {8, 8},     {-12, -4},  {12, -4},  {-12, 4},   {12, 4},
      {0, -32},   {-32, 0},  {32, 0},   {0, 32},    {-8, -24},  {8, -24},  {-8, 24},   {8, 24},
      {-16, -16}, {16, -16}, {-16, 16}, {16, 16},   {-24, -8},  {24, -8},  {-24, 8},   {24, 8},
      {0, -64},   {-64, 0},  {64, 0},   {0, 64},    {-16, -48}, {16, -48}, {-16, 48},  {16, 48},
      {-32, -32}, {32, -32}, {-32, 32}, {32, 32},   {-48, -16}, {48, -16}, {-48, 16},  {48, 16}};
  const Plane ref = noise_plane(256, 256, 8, 23);
  bool ok = true;
  std::string detail;
  for (int index = 0; index < 80; ++index) {
    bool repeated = false;
    for (int earlier = 0; earlier < index; ++earlier) {
      repeated = repeated || (points[earlier][0] == points[index][0] &&
                              points[earlier][1] == points[index][1]);
    }
    const Plane cur = shifted_integer(ref, points[index][0], points[index][1]);
    Descriptor d = base_descriptor();
    d.mode.nostop = true;

    d.mode.cap = 2 + index;
    const ImeResult reached = tz_search(cur, ref, 96, 96, 8, d);
    d.mode.cap = 1 + index;
    const ImeResult short_of = tz_search(cur, ref, 96, 96, 8, d);
    const bool found = reached.mv_x == points[index][0] && reached.mv_y == points[index][1];
    const bool missed = short_of.mv_x != points[index][0] || short_of.mv_y != points[index][1];
    if (!found || (!repeated && !missed)) {
      ok = false;
      detail = "point " + std::to_string(index) + " (" + std::to_string(points[index][0]) + "," +
               std::to_string(points[index][1]) + ")";
    }
  }
  check("tz_point_order", ok, detail);
}

void test_tz_miss_reset() {
  const Plane flat = make_plane(128, 128, [](int, int) { return 300; });
  Descriptor d = base_descriptor();
  d.lambda = 0x10000;
  d.mvp_x = 24;
  const ImeResult result = tz_search(flat, flat, 48, 48, 8, d);
  const bool ok = result.mv_x == 6 && result.mv_y == 0 && result.cost == 2 &&
                  result.charged == 193 && result.evaluated == 193 && result.passes == 13;
  check("tz_miss_reset", ok,
        "vector " + std::to_string(result.mv_x) + "," + std::to_string(result.mv_y) + " charged " +
            std::to_string(result.charged) + " passes " + std::to_string(result.passes));
}

void test_tz_cap() {
  const Plane ref = noise_plane(128, 128, 10, 31);
  const Plane cur = shifted_integer(ref, 3, -5);
  struct Case {
    const char* name;
    unsigned cap;
    bool nostop;
    unsigned charged, passes;
  };
  const Case cases[] = {{"tz_cap_1", 1, false, 1, 1},
                        {"tz_cap_17", 17, false, 17, 2},
                        {"tz_cap_20", 20, false, 20, 3},
                        {"tz_cap_240_nostop", 240, true, 240, 16},
                        {"tz_cap_100_nostop", 100, true, 100, 8}};
  for (const Case& c : cases) {
    Descriptor d = base_descriptor();
    d.mode.cap = c.cap;
    d.mode.nostop = c.nostop;
    d.lambda = 0x8000;
    const ImeResult result = tz_search(cur, ref, 40, 48, 8, d);
    const bool ok = result.charged == c.charged && result.passes == c.passes &&
                    result.evaluated <= result.charged;
    check(c.name, ok,
          "charged " + expected_seen(c.charged, result.charged) + ", passes " +
              expected_seen(c.passes, result.passes));
  }
}

void test_tz_flat() {
  const Plane flat = make_plane(128, 128, [](int, int) { return 77; });
  for (const uint32_t lambda : {0u, 0x10000u}) {
    Descriptor d = base_descriptor();
    d.lambda = lambda;
    const ImeResult result = tz_search(flat, flat, 64, 64, 32, d);
    const uint32_t cost = lambda == 0 ? 0 : 2;
    const bool ok = result.mv_x == 0 && result.mv_y == 0 && result.cost == cost &&
                    result.charged == 49 && result.evaluated == 49 && result.passes == 4;
    check("tz_flat_lambda_" + std::to_string(lambda), ok,
          "charged " + std::to_string(result.charged) + " evaluated " +
              std::to_string(result.evaluated) + " passes " + std::to_string(result.passes));
  }
}

void test_tz_range_edge() {
  const Plane ref = noise_plane(320, 320, 8, 41);
  struct Case {
    int vx;
    unsigned evaluated;
  };
  for (const Case c : {Case{64, 175}, Case{-64, 174}}) {
    const Plane cur = shifted_integer(ref, c.vx, 0);
    Descriptor d = base_descriptor();
    d.mode.nostop = true;
    const ImeResult result = tz_search(cur, ref, 152, 152, 16, d);
    const bool ok = result.mv_x == c.vx && result.mv_y == 0 && result.charged == 240 &&
                    result.evaluated == c.evaluated && result.passes == 16;
    check("tz_range_edge_" + std::to_string(c.vx), ok,
          "vector " + std::to_string(result.mv_x) + "," + std::to_string(result.mv_y) +
              ", evaluated " + expected_seen(c.evaluated, result.evaluated) + ", charged " +
              std::to_string(result.charged));
  }
}

// refinement
void test_refine_recovers() {
  for (const int bitdepth : {8, 10}) {
    for (const bool use_satd : {false, true}) {
      const Plane ref = noise_plane(64, 64, bitdepth, 51 + bitdepth);
      bool ok = true;
      std::string detail;
      for (int fy = -3; fy <= 3; ++fy) {
        for (int fx = -3; fx <= 3; ++fx) {
          const int qx = 8 + fx;
          const int qy = -4 + fy;
          const Plane cur = shifted_quarter(ref, bitdepth, qx, qy);
          Descriptor d = base_descriptor();
          d.mode.bitdepth10 = bitdepth == 10;
          d.mode.satd = use_satd;
          ImeResult ime;
          ime.mv_x = 2;
          ime.mv_y = -1;
          const PuResult result = refine(cur, ref, 24, 24, 16, d, ime);
          if (result.mv_x != qx || result.mv_y != qy || result.cost != 0) {
            ok = false;
            detail = "planted " + std::to_string(qx) + "," + std::to_string(qy) + " seen " +
                     std::to_string(result.mv_x) + "," + std::to_string(result.mv_y);
          }
        }
      }
      check(std::string("refine_all48_") + (use_satd ? "satd" : "sad") + std::to_string(bitdepth),
            ok, detail);
    }
  }
}

void test_refine_half_quarter() {
  const Plane ref = smooth_plane(96, 96, 10, 61);
  bool ok = true;
  std::string detail;
  for (int fy = -3; fy <= 3; ++fy) {
    for (int fx = -3; fx <= 3; ++fx) {
      const int qx = -12 + fx;
      const int qy = 4 + fy;
      const Plane cur = shifted_quarter(ref, 10, qx, qy);
      Descriptor d = base_descriptor();
      d.mode.half_quarter = true;
      ImeResult ime;
      ime.mv_x = -3;
      ime.mv_y = 1;
      const PuResult result = refine(cur, ref, 40, 40, 16, d, ime);
      if (result.mv_x != qx || result.mv_y != qy || result.cost != 0) {
        ok = false;
        detail = "planted " + std::to_string(qx) + "," + std::to_string(qy) + " seen " +
                 std::to_string(result.mv_x) + "," + std::to_string(result.mv_y);
      }
    }
  }
  check("refine_half_quarter", ok, detail);
}

void test_refine_exclusion() {
  const Plane ref = noise_plane(256, 256, 10, 71);
  struct Case {
    int base_x, base_y, qx, qy;
  };
  for (const Case c : {Case{64, 0, 258, 1}, Case{-64, 64, -257, 259}}) {
    const Plane cur = shifted_quarter(ref, 10, c.qx, c.qy);
    Descriptor d = base_descriptor();
    ImeResult ime;
    ime.mv_x = c.base_x;
    ime.mv_y = c.base_y;
    ime.evaluated = 123;
    ime.charged = 200;
    const PuResult result = refine(cur, ref, 96, 96, 8, d, ime);
    const bool ok = std::abs(result.mv_x) <= 256 && std::abs(result.mv_y) <= 256 &&
                    result.cost > 0 && result.evaluated == 123 && result.charged == 200;
    check("refine_exclusion_" + std::to_string(c.qx) + "_" + std::to_string(c.qy), ok,
          "seen " + std::to_string(result.mv_x) + "," + std::to_string(result.mv_y));
  }
}

// block maps
void test_block_maps() {
  struct Case {
    const char* name;
    int width, height, ctu_x, ctu_y;
    unsigned sizes;
    uint64_t inside[4];
    uint64_t search[4];
  };
  const Case cases[] = {
      {"maps_bottom_48_rows", 3840, 2160, 5, 33, 0xC,
       {0x00FF00FFFFFFFFFF, 0x33FF, 0x3, 0}, {0, 0x3300, 0x3, 0}},
      {"maps_inside", 3840, 2160, 5, 20, 0xA,
       {~uint64_t{0}, 0xFFFF, 0xF, 1}, {0, 0xFFFF, 0, 1}},
      {"maps_right_8_columns", 1928, 1080, 30, 3, 0xC,
       {0x0000050500000505, 0, 0, 0}, {0x0000050500000505, 0, 0, 0}},
      {"maps_right_24_columns_32_64", 1944, 1080, 30, 3, 0xC,
       {0x00005F5F00005F5F, 0x505, 0, 0}, {0x0000505000005050, 0x505, 0, 0}},
      {"maps_right_24_columns_16_64", 1944, 1080, 30, 3, 0xA,
       {0x00005F5F00005F5F, 0x505, 0, 0}, {0x0000505000005050, 0x505, 0, 0}},
      {"maps_right_24_columns_8_16", 1944, 1080, 30, 3, 0x3,
       {0x00005F5F00005F5F, 0x505, 0, 0}, {0x00005F5F00005F5F, 0x505, 0, 0}},
      {"maps_right_48_columns_32_64", 1968, 1080, 30, 3, 0xC,
       {0x0F0FFFFF0F0FFFFF, 0x5F5F, 0x5, 0}, {0, 0x5050, 0x5, 0}},
      {"maps_right_48_columns_8_64", 1968, 1080, 30, 3, 0x9,
       {0x0F0FFFFF0F0FFFFF, 0x5F5F, 0x5, 0}, {0x0F0FFFFF0F0FFFFF, 0, 0, 0}},
      {"maps_right_48_columns_16_32", 1968, 1080, 30, 3, 0x6,
       {0x0F0FFFFF0F0FFFFF, 0x5F5F, 0x5, 0}, {0, 0x5F5F, 0x5, 0}},
      {"maps_corner_24_by_48", 1944, 1072, 30, 16, 0xC,
       {0x0000005F00005F5F, 0x105, 0, 0}, {0x0000005000005050, 0x105, 0, 0}},
  };
  for (const Case& c : cases) {
    const BlockMaps maps = block_maps(c.width, c.height, c.ctu_x, c.ctu_y, c.sizes);
    bool ok = true;
    std::string detail;
    for (int s = 0; s < 4; ++s) {
      if (maps.inside[s] != c.inside[s] || maps.search[s] != c.search[s]) {
        ok = false;
        detail += "size " + std::to_string(8 << s) + " inside " + hex(maps.inside[s]) +
                  " search " + hex(maps.search[s]) + "; ";
      }
    }
    check(c.name, ok, detail);
  }
}

// whole ctu
struct ExpectedPu {
  int size, x8, y8, mv_x, mv_y;
};

bool partition_matches(const CtuResult& result, const std::vector<ExpectedPu>& expected,
                       std::string& detail) {
  if (result.pus.size() != expected.size()) {
    detail = "pu count " + expected_seen(expected.size(), result.pus.size());
    return false;
  }
  for (size_t i = 0; i < expected.size(); ++i) {
    const PuResult& pu = result.pus[i];
    const ExpectedPu& e = expected[i];
    if (pu.size != e.size || pu.x8 != e.x8 || pu.y8 != e.y8 || pu.mv_x != e.mv_x ||
        pu.mv_y != e.mv_y) {
      detail = "pu " + std::to_string(i) + " seen size " + std::to_string(pu.size) + " at " +
               std::to_string(pu.x8) + "," + std::to_string(pu.y8) + " vector " +
               std::to_string(pu.mv_x) + "," + std::to_string(pu.mv_y);
      return false;
    }
  }
  return true;
}

void test_ctu_flat() {
  const Plane flat = make_plane(3840, 2160, [](int, int) { return 512; });
  std::string detail;

  Descriptor d = base_descriptor();
  d.ctu_x = 3;
  d.ctu_y = 2;
  d.tag = 0xBEEF;
  const CtuResult whole = run_ctu(flat, flat, d);
  bool ok = partition_matches(whole, {{kSize64, 0, 0, 0, 0}}, detail) &&
            whole.total_evaluated == 85 * 49 && whole.tag == 0xBEEF && !whole.bad &&
            whole.pus[0].cost == 0;
  check("ctu_flat_own_wins_ties", ok, detail + " total " + std::to_string(whole.total_evaluated));
  check("ctu_flat_ties_at_every_size",
        whole.merge_tie[kSize16] && whole.merge_tie[kSize32] && whole.merge_tie[kSize64] &&
            !whole.merge_tie[kSize8],
        "");

  d.ctu_y = 33;
  d.mode.sizes = 0xC;
  const CtuResult bottom = run_ctu(flat, flat, d);
  ok = partition_matches(bottom,
                         {{kSize32, 0, 0, 0, 0},
                          {kSize32, 4, 0, 0, 0},
                          {kSize16, 0, 4, 0, 0},
                          {kSize16, 2, 4, 0, 0},
                          {kSize16, 4, 4, 0, 0},
                          {kSize16, 6, 4, 0, 0}},
                         detail) &&
       bottom.total_evaluated == 6 * 49;
  check("ctu_flat_bottom_48_rows", ok, detail + " total " + std::to_string(bottom.total_evaluated));

  const Plane narrow = make_plane(1944, 1080, [](int, int) { return 512; });
  d.ctu_x = 30;
  d.ctu_y = 3;
  const CtuResult right = run_ctu(narrow, narrow, d);
  ok = partition_matches(right,
                         {{kSize16, 0, 0, 0, 0},
                          {kSize8, 2, 0, 0, 0},
                          {kSize8, 2, 1, 0, 0},
                          {kSize16, 0, 2, 0, 0},
                          {kSize8, 2, 2, 0, 0},
                          {kSize8, 2, 3, 0, 0},
                          {kSize16, 0, 4, 0, 0},
                          {kSize8, 2, 4, 0, 0},
                          {kSize8, 2, 5, 0, 0},
                          {kSize16, 0, 6, 0, 0},
                          {kSize8, 2, 6, 0, 0},
                          {kSize8, 2, 7, 0, 0}},
                         detail) &&
       right.total_evaluated == 12 * 49;
  check("ctu_flat_right_24_columns", ok, detail + " total " + std::to_string(right.total_evaluated));

  d = base_descriptor();
  d.ctu_x = 1;
  d.ctu_y = 1;
  const CtuResult built = run_ctu(flat, flat, d, 0x2);
  std::vector<ExpectedPu> sixteen;
  for (int z = 0; z < 16; ++z) {
    const int x = (z & 1) | ((z >> 1) & 2);
    const int y = ((z >> 1) & 1) | ((z >> 2) & 2);
    sixteen.push_back({kSize16, 2 * x, 2 * y, 0, 0});
  }
  ok = partition_matches(built, sixteen, detail) && built.total_evaluated == 16 * 49;
  check("ctu_flat_built_16", ok, detail + " total " + std::to_string(built.total_evaluated));
}

void test_ctu_split() {
  const Plane ref = noise_plane(192, 192, 10, 81);
  const int vectors[4][2] = {{1, 0}, {0, -1}, {-2, 2}, {1, 1}};
  const Plane cur = make_plane(192, 192, [&](int x, int y) {
    if (x < 64 || x >= 128 || y < 64 || y >= 128) return static_cast<int>(ref.at(x, y));
    const int quadrant = (x >= 96 ? 1 : 0) + (y >= 96 ? 2 : 0);
    return static_cast<int>(ref.at(x + vectors[quadrant][0], y + vectors[quadrant][1]));
  });
  Descriptor d = base_descriptor();
  d.ctu_x = 1;
  d.ctu_y = 1;
  const CtuResult result = run_ctu(cur, ref, d);
  std::string detail;
  bool ok = partition_matches(result,
                              {{kSize32, 0, 0, 4, 0},
                               {kSize32, 4, 0, 0, -4},
                               {kSize32, 0, 4, -8, 8},
                               {kSize32, 4, 4, 4, 4}},
                              detail);
  for (const PuResult& pu : result.pus) ok = ok && pu.cost == 0;
  check("ctu_split_quadrants", ok, detail);
}

void test_ctu_range_edge() {
  const Plane ref = noise_plane(384, 256, 8, 91);
  const Plane cur = shifted_integer(ref, 64, 0);
  Descriptor d = base_descriptor();
  d.mode.sizes = 0xC;
  d.mode.nostop = true;
  d.mode.bitdepth10 = false;
  d.ctu_x = 2;
  d.ctu_y = 1;
  const CtuResult result = run_ctu(cur, ref, d);
  std::string detail;
  bool ok = partition_matches(result, {{kSize64, 0, 0, 256, 0}}, detail) &&
            result.total_evaluated == 5 * 175;
  if (ok) {
    ok = result.pus[0].evaluated == 175 && result.pus[0].charged == 240 && result.pus[0].cost == 0;
  }
  check("ctu_range_edge_counts", ok, detail + " total " + std::to_string(result.total_evaluated));
}

void test_ctu_bad() {
  const Plane flat = make_plane(64, 64, [](int, int) { return 1; });
  Descriptor d = base_descriptor();
  d.bad = true;
  d.tag = 7;
  d.ctu_x = 5;
  const CtuResult result = run_ctu(flat, flat, d);
  check("ctu_bad_descriptor",
        result.bad && result.pus.empty() && result.total_evaluated == 0 && result.tag == 7 &&
            result.ctu_x == 5);
}

void test_descriptor_valid() {
  Picture picture;
  picture.ref_base = 0x1000;
  picture.cur_base = 0x100000020;
  picture.width = 3840;
  picture.height = 2160;
  picture.pitch = 2160 * 20;
  Descriptor d = base_descriptor();
  d.ctu_x = 59;
  d.ctu_y = 33;
  check("valid_baseline", descriptor_valid(picture, d));

  struct Change {
    const char* name;
    std::function<void(Picture&, Descriptor&)> apply;
  };
  const Change changes[] = {
      {"invalid_one_size", [](Picture&, Descriptor& e) { e.mode.sizes = 0x4; }},
      {"invalid_cap_0", [](Picture&, Descriptor& e) { e.mode.cap = 0; }},
      {"invalid_cap_241", [](Picture&, Descriptor& e) { e.mode.cap = 241; }},
      {"invalid_width_0", [](Picture& p, Descriptor&) { p.width = 0; }},
      {"invalid_width_8200", [](Picture& p, Descriptor&) { p.width = 8200; }},
      {"invalid_height_odd", [](Picture& p, Descriptor&) { p.height = 2164; }},
      {"invalid_ref_base", [](Picture& p, Descriptor&) { p.ref_base = 0x1010; }},
      {"invalid_cur_base", [](Picture& p, Descriptor&) { p.cur_base = 0x100000030; }},
      {"invalid_pitch_alignment", [](Picture& p, Descriptor&) { p.pitch += 16; }},
      {"invalid_pitch_small", [](Picture& p, Descriptor&) { p.pitch = 2160 * 16; }},
      {"invalid_ctu_x", [](Picture&, Descriptor& e) { e.ctu_x = 60; }},
      {"invalid_ctu_y", [](Picture&, Descriptor& e) { e.ctu_y = 34; }},
  };
  for (const Change& change : changes) {
    Picture p = picture;
    Descriptor e = d;
    change.apply(p, e);
    check(change.name, !descriptor_valid(p, e));
  }

  Descriptor eight = d;
  eight.mode.bitdepth10 = false;
  Picture small_pitch = picture;
  small_pitch.pitch = 2160 * 16;
  check("valid_pitch_8bit", descriptor_valid(small_pitch, eight));
}

}  // namespace

int main() {
  test_se_length();
  test_rate_cost();
  test_better();
  test_predict_constant();
  test_predict_ramp();
  test_predict_against_plane_shift();
  test_shift_plane();
  test_predict_integer();
  test_distortion();
  test_tz_shift();
  test_tz_order();
  test_tz_miss_reset();
  test_tz_cap();
  test_tz_flat();
  test_tz_range_edge();
  test_refine_recovers();
  test_refine_half_quarter();
  test_refine_exclusion();
  test_block_maps();
  test_ctu_flat();
  test_ctu_split();
  test_ctu_range_edge();
  test_ctu_bad();
  test_descriptor_valid();

  std::printf("%d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
