#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <utility>
#include <vector>

#include "../../model/alt_me_model.h"

namespace {

constexpr int kWidth = 1024;
constexpr int kHeight = 512;
constexpr int kCtuSize = 64;

// scenario kinds, numbered as the testbench names them
enum Kind {
  kRandom10 = 0,
  kRandom8 = 1,
  kNostop = 2,
  kSmallCap = 3,
  kFlat = 4,
  kEdge = 5,
  kPlanted = 6,
  kEmpty = 7,
};

struct Ctu {
  int ctu_x = 0;
  int ctu_y = 0;
  uint64_t map = 0;
  altme::Descriptor descriptor;
};

struct Scenario {
  int size = 16;
  altme::Plane ref;
  altme::Plane cur;
  std::vector<Ctu> ctus;
  std::map<std::pair<int, int>, altme::ImeResult> expected;
};

Scenario scenario;
std::mt19937 rng;

int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

bool chance(int percent) { return uniform(0, 99) < percent; }

void new_plane(altme::Plane& plane) {
  plane.width = kWidth;
  plane.height = kHeight;
  plane.samples.assign(static_cast<size_t>(kWidth) * kHeight, 0);
}

uint16_t& sample(altme::Plane& plane, int x, int y) {
  return plane.samples[static_cast<size_t>(y) * plane.width + x];
}

int clamp_sample(int value, int max_value) { return std::clamp(value, 0, max_value); }

// low-frequency texture from a coarse random grid, plus noise
void texture(altme::Plane& plane, int max_value, int cell, int noise) {
  const int grid_w = kWidth / cell + 2;
  const int grid_h = kHeight / cell + 2;
  std::vector<int> grid(static_cast<size_t>(grid_w) * grid_h);
  for (int& value : grid) value = uniform(0, max_value);
  for (int y = 0; y < kHeight; ++y) {
    for (int x = 0; x < kWidth; ++x) {
      const int gx = x / cell;
      const int gy = y / cell;
      const int fx = x % cell;
      const int fy = y % cell;
      auto at = [&](int i, int j) { return grid[static_cast<size_t>(j) * grid_w + i]; };
      const int top = at(gx, gy) * (cell - fx) + at(gx + 1, gy) * fx;
      const int bottom = at(gx, gy + 1) * (cell - fx) + at(gx + 1, gy + 1) * fx;
      const int value = (top * (cell - fy) + bottom * fy) / (cell * cell);
      sample(plane, x, y) = clamp_sample(value + uniform(-noise, noise), max_value);
    }
  }
}

void white_noise(altme::Plane& plane, int max_value) {
  for (uint16_t& value : plane.samples) value = uniform(0, max_value);
}

// current picture as the reference moved by (dx, dy), with noise
void shifted(const altme::Plane& ref, altme::Plane& cur, int dx, int dy, int noise,
             int max_value) {
  for (int y = 0; y < kHeight; ++y) {
    for (int x = 0; x < kWidth; ++x) {
      sample(cur, x, y) = clamp_sample(ref.at(x + dx, y + dy) + uniform(-noise, noise), max_value);
    }
  }
}

int pu_x(int z) { return scenario.size * ((z & 1) | ((z >> 1) & 2) | ((z >> 2) & 4)); }
int pu_y(int z) { return scenario.size * (((z >> 1) & 1) | ((z >> 2) & 2) | ((z >> 3) & 4)); }

int block_count() { return (kCtuSize / scenario.size) * (kCtuSize / scenario.size); }

uint64_t all_blocks() { return ~uint64_t{0} >> (64 - block_count()); }

uint64_t random_map(int kind) {
  if (kind == kEmpty) {
    // no pu at all, or the pus of some parts only
    if (scenario.size == 8) {
      static const uint64_t quadrants[] = {0, 0x000000000000FFFF, 0xFFFF0000FFFF0000,
                                           0xFFFFFFFFFFFF0000};
      return quadrants[uniform(0, 3)];
    }
    switch (scenario.size == 16 ? uniform(0, 2) : 0) {
      case 0: return 0;
      case 1: return 0x0F0F;
      default: return 0xF0F0;
    }
  }
  if (chance(40)) return all_blocks();
  uint64_t map = 0;
  for (int z = 0; z < block_count(); ++z) {
    if (chance(60)) map |= uint64_t{1} << z;
  }
  return map;
}

void random_descriptor(int kind, Ctu& ctu) {
  altme::Descriptor& d = ctu.descriptor;
  d.ctu_x = ctu.ctu_x;
  d.ctu_y = ctu.ctu_y;
  d.mode.bitdepth10 = kind != kRandom8;

  switch (uniform(0, 3)) {
    case 0: d.lambda = 0; break;
    case 1: d.lambda = uniform(0, (1 << 18) - 1); break;
    case 2: d.lambda = uniform(0, (1 << 21) - 1); break;
    default: d.lambda = uniform(0, (1 << 24) - 1); break;
  }
  switch (uniform(0, 3)) {
    case 0: d.mvp_x = d.mvp_y = 0; break;
    case 1:
      d.mvp_x = uniform(-300, 300);
      d.mvp_y = uniform(-300, 300);
      break;
    default:
      d.mvp_x = uniform(-32768, 32767);
      d.mvp_y = uniform(-32768, 32767);
      break;
  }

  d.mode.cap = chance(50) ? 240 : uniform(1, 240);
  d.mode.nostop = chance(20);
  if (kind == kNostop) {
    d.mode.cap = 240;
    d.mode.nostop = true;
  }
  if (kind == kSmallCap) {
    static const unsigned caps[] = {1, 2, 16, 17};
    d.mode.cap = caps[uniform(0, 3)];
    d.mode.nostop = chance(50);
  }
  if (kind == kEdge) d.mode.cap = chance(70) ? 240 : uniform(17, 240);
}

}  // namespace

extern "C" {

// sets up one row of continuing ctus and returns how many there are
int tb_scenario(int kind, int seed, int size) {
  rng.seed(static_cast<uint32_t>(seed) * 7919u + static_cast<uint32_t>(kind));
  scenario = Scenario();
  scenario.size = size;
  new_plane(scenario.ref);
  new_plane(scenario.cur);

  const int max_value = kind == kRandom8 ? 255 : 1023;
  switch (kind) {
    case kFlat: {
      const int ref_value = uniform(0, max_value);
      const int cur_value = chance(50) ? ref_value : uniform(0, max_value);
      std::fill(scenario.ref.samples.begin(), scenario.ref.samples.end(), ref_value);
      std::fill(scenario.cur.samples.begin(), scenario.cur.samples.end(), cur_value);
      break;
    }
    case kEdge: {
      // a ramp under a bright current block pulls every search to one corner of the range
      const int step_x = uniform(0, 1) ? 2 : -2;
      const int step_y = uniform(0, 2) == 0 ? 0 : uniform(0, 1) ? 2 : -2;
      for (int y = 0; y < kHeight; ++y) {
        for (int x = 0; x < kWidth; ++x) {
          const int value = 512 + step_x * (x - kWidth / 2) / 2 + step_y * (y - kHeight / 2);
          sample(scenario.ref, x, y) = clamp_sample(value + uniform(0, 3), max_value);
          sample(scenario.cur, x, y) = max_value;
        }
      }
      break;
    }
    default: {
      if (chance(30)) {
        white_noise(scenario.ref, max_value);
      } else {
        texture(scenario.ref, max_value, uniform(4, 24), uniform(0, max_value / 40));
      }
      shifted(scenario.ref, scenario.cur, uniform(-56, 56), uniform(-56, 56),
              uniform(0, max_value / 30), max_value);
      break;
    }
  }

  const int count = kind == kNostop ? 2 : uniform(1, 4);
  const int first_x = uniform(2, 8);
  const int row = uniform(2, 4);
  for (int k = 0; k < count; ++k) {
    Ctu ctu;
    ctu.ctu_x = first_x + k;
    ctu.ctu_y = row;
    ctu.map = random_map(kind);
    // the first ctu of a nostop row searches every pu, so the worst case is measured
    if (kind == kNostop && k == 0) ctu.map = all_blocks();
    random_descriptor(kind, ctu);
    scenario.ctus.push_back(ctu);
  }

  // copy reference blocks far out into the current pus, so some searches end at the range edge
  if (kind == kPlanted) {
    for (const Ctu& ctu : scenario.ctus) {
      for (int z = 0; z < block_count(); ++z) {
        const int vx = uniform(0, 1) ? uniform(56, 64) : -uniform(56, 64);
        const int vy = uniform(-64, 64);
        const int x0 = ctu.ctu_x * kCtuSize + pu_x(z);
        const int y0 = ctu.ctu_y * kCtuSize + pu_y(z);
        for (int j = 0; j < scenario.size; ++j) {
          for (int i = 0; i < scenario.size; ++i) {
            sample(scenario.cur, x0 + i, y0 + j) = scenario.ref.at(x0 + vx + i, y0 + vy + j);
          }
        }
      }
    }
  }
  return count;
}

void tb_ctu(int k, int* ctu_x, int* ctu_y, long long* map, int* lambda, int* mvp_x, int* mvp_y,
            int* cap, int* nostop, int* bitdepth10) {
  const Ctu& ctu = scenario.ctus.at(static_cast<size_t>(k));
  *ctu_x = ctu.ctu_x;
  *ctu_y = ctu.ctu_y;
  *map = static_cast<long long>(ctu.map);
  *lambda = static_cast<int>(ctu.descriptor.lambda);
  *mvp_x = ctu.descriptor.mvp_x;
  *mvp_y = ctu.descriptor.mvp_y;
  *cap = static_cast<int>(ctu.descriptor.mode.cap);
  *nostop = ctu.descriptor.mode.nostop;
  *bitdepth10 = ctu.descriptor.mode.bitdepth10;
}

int tb_ref(int x, int y) { return scenario.ref.at(x, y); }

int tb_cur(int x, int y) { return scenario.cur.at(x, y); }

void tb_expect(int k, int pu_index, int* mv_x, int* mv_y, int* cost, int* evaluated,
               int* charged, int* passes) {
  const auto key = std::make_pair(k, pu_index);
  auto found = scenario.expected.find(key);
  if (found == scenario.expected.end()) {
    const Ctu& ctu = scenario.ctus.at(static_cast<size_t>(k));
    const int x = ctu.ctu_x * kCtuSize + pu_x(pu_index);
    const int y = ctu.ctu_y * kCtuSize + pu_y(pu_index);
    found = scenario.expected
                .emplace(key, altme::tz_search(scenario.cur, scenario.ref, x, y, scenario.size,
                                               ctu.descriptor))
                .first;
  }
  const altme::ImeResult& result = found->second;
  *mv_x = result.mv_x;
  *mv_y = result.mv_y;
  *cost = static_cast<int>(result.cost);
  *evaluated = static_cast<int>(result.evaluated);
  *charged = static_cast<int>(result.charged);
  *passes = static_cast<int>(result.passes);
}

}  // extern "C"
