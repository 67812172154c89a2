#include "alt_me_model.h"

#include <algorithm>
#include <array>
#include <cstdlib>

namespace altme {

namespace {

constexpr int kCtuSize = 64;
constexpr int kSearchRange = 64;
constexpr int kFracRange = 256;
constexpr unsigned kPassPoints = 16;
constexpr int kTaps = 8;

// luma filters indexed by the fraction, row 0 is never used
const int kFilter[4][kTaps] = {
    {0, 0, 0, 0, 0, 0, 0, 0},
    {-1, 4, -10, 58, 17, -5, 1, 0},
    {-1, 4, -11, 40, 40, -11, 4, -1},
    {0, 1, -5, 17, 58, -10, 4, -1},
};

struct Offset {
  int x;
  int y;
};

using Expansion = std::array<Offset, kPassPoints>;

struct Candidate {
  int x = 0;  // unit of the caller, integer or quarter samples
  int y = 0;
  uint32_t cost = 0;
};

// expansion patterns
std::array<Offset, 8> square_ring(int d) {
  return {{{0, -d}, {-d, 0}, {d, 0}, {0, d}, {-d, -d}, {d, -d}, {-d, d}, {d, d}}};
}

Expansion two_rings(int first, int second) {
  Expansion points{};
  const std::array<Offset, 8> inner = square_ring(first);
  const std::array<Offset, 8> outer = square_ring(second);
  std::copy(inner.begin(), inner.end(), points.begin());
  std::copy(outer.begin(), outer.end(), points.begin() + 8);
  return points;
}

Expansion diamond(int d) {
  const int q = d / 4;
  return {{{0, -d},
           {-d, 0},
           {d, 0},
           {0, d},
           {-q, -3 * q},
           {q, -3 * q},
           {-q, 3 * q},
           {q, 3 * q},
           {-2 * q, -2 * q},
           {2 * q, -2 * q},
           {-2 * q, 2 * q},
           {2 * q, 2 * q},
           {-3 * q, -q},
           {3 * q, -q},
           {-3 * q, q},
           {3 * q, q}}};
}

const std::array<Expansion, 5>& expansions() {
  static const std::array<Expansion, 5> table = {
      two_rings(1, 2), two_rings(4, 8), diamond(16), diamond(32), diamond(64)};
  return table;
}

// block geometry
enum class Extent { kInside, kCrossing, kAbsent };

int block_size(int size_code) { return 8 << size_code; }

int blocks_per_side(int size_code) { return kCtuSize / block_size(size_code); }

int block_count(int size_code) { return blocks_per_side(size_code) * blocks_per_side(size_code); }

// x from the even bits of the z-order index, y from the odd bits
Offset block_position(int size_code, int z) {
  int column = 0;
  int row = 0;
  for (int bit = 0; bit < 3; ++bit) {
    column |= ((z >> (2 * bit)) & 1) << bit;
    row |= ((z >> (2 * bit + 1)) & 1) << bit;
  }
  return {column * block_size(size_code), row * block_size(size_code)};
}

Extent block_extent(int width, int height, int ctu_x, int ctu_y, int size_code, int z) {
  const Offset position = block_position(size_code, z);
  const int left = kCtuSize * ctu_x + position.x;
  const int top = kCtuSize * ctu_y + position.y;
  const int n = block_size(size_code);
  if (left >= width || top >= height) return Extent::kAbsent;
  if (left + n <= width && top + n <= height) return Extent::kInside;
  return Extent::kCrossing;
}

bool map_bit(uint64_t map, int z) { return ((map >> z) & 1) != 0; }

bool smaller_size_enabled(unsigned sizes, int size_code) {
  return (sizes & ((1u << size_code) - 1)) != 0;
}

// costs
bool better_candidate(const Candidate& a, const Candidate& b) {
  return better(a.cost, a.x, a.y, b.cost, b.x, b.y);
}

bool in_search_range(int vx, int vy) {
  return std::abs(vx) <= kSearchRange && std::abs(vy) <= kSearchRange;
}

bool excluded(int px, int py) { return std::abs(px) > kFracRange || std::abs(py) > kFracRange; }

uint32_t integer_cost(const Plane& cur, const Plane& ref, int x, int y, int n,
                      const Descriptor& d, int vx, int vy) {
  uint32_t distortion = 0;
  for (int row = 0; row < n; ++row) {
    for (int column = 0; column < n; ++column) {
      const int difference =
          cur.at(x + column, y + row) - ref.at(x + vx + column, y + vy + row);
      distortion += std::abs(difference);
    }
  }
  return distortion + rate_cost(d.lambda, 4 * vx, 4 * vy, d.mvp_x, d.mvp_y);
}

int filter_row(const Plane& ref, int x, int y, int fraction) {
  int sum = 0;
  for (int tap = 0; tap < kTaps; ++tap) sum += kFilter[fraction][tap] * ref.at(x + tap - 3, y);
  return sum;
}

int filter_column(const Plane& ref, int x, int y, int fraction) {
  int sum = 0;
  for (int tap = 0; tap < kTaps; ++tap) sum += kFilter[fraction][tap] * ref.at(x, y + tap - 3);
  return sum;
}

}  // namespace

uint16_t Plane::at(int x, int y) const {
  const int column = std::clamp(x, 0, width - 1);
  const int row = std::clamp(y, 0, height - 1);
  return samples[static_cast<size_t>(row) * width + column];
}

unsigned se_length(int d) {
  const int64_t u = d > 0 ? 2 * static_cast<int64_t>(d) : 1 - 2 * static_cast<int64_t>(d);
  unsigned log2 = 0;
  while ((u >> (log2 + 1)) != 0) ++log2;
  return 2 * log2 + 1;
}

uint32_t rate_cost(uint32_t lambda, int mv_x_q, int mv_y_q, int mvp_x, int mvp_y) {
  const uint64_t rate = se_length(mv_x_q - mvp_x) + se_length(mv_y_q - mvp_y);
  return static_cast<uint32_t>((static_cast<uint64_t>(lambda) * rate) >> 16);
}

bool better(uint32_t cost_a, int mv_x_a, int mv_y_a, uint32_t cost_b, int mv_x_b, int mv_y_b) {
  if (cost_a != cost_b) return cost_a < cost_b;
  const int norm_a = std::abs(mv_x_a) + std::abs(mv_y_a);
  const int norm_b = std::abs(mv_x_b) + std::abs(mv_y_b);
  if (norm_a != norm_b) return norm_a < norm_b;
  if (mv_y_a != mv_y_b) return mv_y_a < mv_y_b;
  return mv_x_a < mv_x_b;
}

// Negative intermediates rely on >> being an arithmetic shift, as the formulas define it.
void predict(const Plane& ref, int bitdepth, int x, int y, int n, int px, int py,
             uint16_t* out) {
  const int shift1 = bitdepth - 8;
  const int shift2 = 6;
  const int shift3 = 14 - bitdepth;
  const int max_sample = (1 << bitdepth) - 1;
  const int xi = px >> 2;
  const int yi = py >> 2;
  const int xf = px & 3;
  const int yf = py & 3;
  const int left = x + xi;
  const int top = y + yi;

  // horizontal pass over the filter margin rows, used by diagonal positions
  std::vector<int> h;
  if (xf != 0 && yf != 0) {
    h.resize(static_cast<size_t>(n + kTaps - 1) * n);
    for (int row = 0; row < n + kTaps - 1; ++row) {
      for (int column = 0; column < n; ++column) {
        h[static_cast<size_t>(row) * n + column] =
            filter_row(ref, left + column, top + row - 3, xf) >> shift1;
      }
    }
  }

  for (int row = 0; row < n; ++row) {
    for (int column = 0; column < n; ++column) {
      const int sx = left + column;
      const int sy = top + row;
      int a = 0;
      if (xf == 0 && yf == 0) {
        a = ref.at(sx, sy) << shift3;
      } else if (yf == 0) {
        a = filter_row(ref, sx, sy, xf) >> shift1;
      } else if (xf == 0) {
        a = filter_column(ref, sx, sy, yf) >> shift1;
      } else {
        int sum = 0;
        for (int tap = 0; tap < kTaps; ++tap) {
          sum += kFilter[yf][tap] * h[static_cast<size_t>(row + tap) * n + column];
        }
        a = sum >> shift2;
      }
      const int rounded = (a + (1 << (shift3 - 1))) >> shift3;
      out[row * n + column] = static_cast<uint16_t>(std::clamp(rounded, 0, max_sample));
    }
  }
}

Plane shift_plane(const Plane& ref, int bitdepth, int px, int py) {
  constexpr int kBlock = 16;
  Plane out;
  out.width = ref.width;
  out.height = ref.height;
  out.samples.resize(ref.samples.size());
  std::vector<uint16_t> block(kBlock * kBlock);
  for (int y = 0; y < ref.height; y += kBlock) {
    for (int x = 0; x < ref.width; x += kBlock) {
      predict(ref, bitdepth, x, y, kBlock, px, py, block.data());
      for (int row = 0; row < kBlock && y + row < ref.height; ++row) {
        for (int column = 0; column < kBlock && x + column < ref.width; ++column) {
          out.samples[static_cast<size_t>(y + row) * ref.width + x + column] =
              block[row * kBlock + column];
        }
      }
    }
  }
  return out;
}

uint32_t sad(const Plane& cur, int x, int y, int n, const uint16_t* pred) {
  uint32_t sum = 0;
  for (int row = 0; row < n; ++row) {
    for (int column = 0; column < n; ++column) {
      sum += std::abs(cur.at(x + column, y + row) - pred[row * n + column]);
    }
  }
  return sum;
}

uint32_t satd(const Plane& cur, int x, int y, int n, const uint16_t* pred) {
  // sylvester order 8, entry (i, j) is -1 to the number of common one bits
  int hadamard[8][8];
  for (int i = 0; i < 8; ++i) {
    for (int j = 0; j < 8; ++j) hadamard[i][j] = (__builtin_popcount(i & j) & 1) ? -1 : 1;
  }

  uint32_t total = 0;
  for (int block_y = 0; block_y < n; block_y += 8) {
    for (int block_x = 0; block_x < n; block_x += 8) {
      int e[8][8];
      for (int i = 0; i < 8; ++i) {
        for (int j = 0; j < 8; ++j) {
          const int column = block_x + j;
          const int row = block_y + i;
          e[i][j] = cur.at(x + column, y + row) - pred[row * n + column];
        }
      }

      // t = h8 * e * h8
      int he[8][8];
      for (int i = 0; i < 8; ++i) {
        for (int j = 0; j < 8; ++j) {
          int sum = 0;
          for (int k = 0; k < 8; ++k) sum += hadamard[i][k] * e[k][j];
          he[i][j] = sum;
        }
      }
      uint32_t magnitude = 0;
      for (int i = 0; i < 8; ++i) {
        for (int j = 0; j < 8; ++j) {
          int t = 0;
          for (int k = 0; k < 8; ++k) t += he[i][k] * hadamard[k][j];
          magnitude += std::abs(t);
        }
      }
      total += (magnitude + 2) >> 2;
    }
  }
  return total;
}

ImeResult tz_search(const Plane& cur, const Plane& ref, int x, int y, int n,
                    const Descriptor& d) {
  const unsigned cap = d.mode.cap;
  const bool nostop = d.mode.nostop;

  // centre pass
  Candidate best;
  best.cost = integer_cost(cur, ref, x, y, n, d, 0, 0);
  unsigned charged = 1;
  unsigned evaluated = 1;
  unsigned passes = 1;

  // iterations
  while (charged < cap) {
    // The miss count starts again with every iteration.
    const Candidate centre = best;
    unsigned misses = 0;
    for (const Expansion& expansion : expansions()) {
      const unsigned count = std::min(kPassPoints, cap - charged);
      charged += count;
      ++passes;

      bool any = false;
      Candidate expansion_best;
      for (unsigned point = 0; point < count; ++point) {
        Candidate candidate;
        candidate.x = centre.x + expansion[point].x;
        candidate.y = centre.y + expansion[point].y;
        if (!in_search_range(candidate.x, candidate.y)) continue;
        candidate.cost = integer_cost(cur, ref, x, y, n, d, candidate.x, candidate.y);
        ++evaluated;
        if (!any || better_candidate(candidate, expansion_best)) expansion_best = candidate;
        any = true;
      }

      // A hit must beat the running best, which an earlier expansion of this iteration may
      // have moved away from the centre. Integer vectors order like their quarter values.
      if (any && better_candidate(expansion_best, best)) {
        best = expansion_best;
        misses = 0;
      } else {
        ++misses;
      }

      if (charged == cap) break;
      if (!nostop && misses == 3) break;
    }

    if (charged == cap) break;
    const bool moved = best.x != centre.x || best.y != centre.y;
    if (!nostop && !moved) break;
  }

  ImeResult result;
  result.mv_x = best.x;
  result.mv_y = best.y;
  result.cost = best.cost;
  result.evaluated = evaluated;
  result.charged = charged;
  result.passes = passes;
  return result;
}

PuResult refine(const Plane& cur, const Plane& ref, int x, int y, int n, const Descriptor& d,
                const ImeResult& ime) {
  const int bitdepth = d.mode.bitdepth10 ? 10 : 8;
  std::vector<uint16_t> pred(static_cast<size_t>(n) * n);

  auto evaluate = [&](int px, int py) {
    predict(ref, bitdepth, x, y, n, px, py, pred.data());
    const uint32_t distortion =
        d.mode.satd ? satd(cur, x, y, n, pred.data()) : sad(cur, x, y, n, pred.data());
    Candidate candidate;
    candidate.x = px;
    candidate.y = py;
    candidate.cost = distortion + rate_cost(d.lambda, px, py, d.mvp_x, d.mvp_y);
    return candidate;
  };

  // the integer position is never excluded, because |4 * mv| <= 256
  const int base_x = 4 * ime.mv_x;
  const int base_y = 4 * ime.mv_y;
  Candidate best = evaluate(base_x, base_y);

  if (!d.mode.half_quarter) {
    for (int fy = -3; fy <= 3; ++fy) {
      for (int fx = -3; fx <= 3; ++fx) {
        if (fx == 0 && fy == 0) continue;
        if (excluded(base_x + fx, base_y + fy)) continue;
        const Candidate candidate = evaluate(base_x + fx, base_y + fy);
        if (better_candidate(candidate, best)) best = candidate;
      }
    }
  } else {
    static const Offset kNeighbours[8] = {{1, 0},  {-1, 0}, {0, 1},  {0, -1},
                                          {1, 1},  {-1, 1}, {1, -1}, {-1, -1}};

    // half-sample step
    for (const Offset& neighbour : kNeighbours) {
      const int px = base_x + 2 * neighbour.x;
      const int py = base_y + 2 * neighbour.y;
      if (excluded(px, py)) continue;
      const Candidate candidate = evaluate(px, py);
      if (better_candidate(candidate, best)) best = candidate;
    }

    // quarter-sample step around the half winner
    const Candidate half = best;
    for (const Offset& neighbour : kNeighbours) {
      const int px = half.x + neighbour.x;
      const int py = half.y + neighbour.y;
      if (excluded(px, py)) continue;
      const Candidate candidate = evaluate(px, py);
      if (better_candidate(candidate, best)) best = candidate;
    }
  }

  PuResult result;
  result.size = __builtin_ctz(static_cast<unsigned>(n)) - 3;
  result.x8 = (x % kCtuSize) / 8;
  result.y8 = (y % kCtuSize) / 8;
  result.mv_x = best.x;
  result.mv_y = best.y;
  result.cost = best.cost;
  result.evaluated = ime.evaluated;
  result.charged = ime.charged;
  return result;
}

BlockMaps block_maps(int width, int height, int ctu_x, int ctu_y, unsigned sizes) {
  BlockMaps maps;
  for (int size_code = kSize8; size_code <= kSize64; ++size_code) {
    for (int z = 0; z < block_count(size_code); ++z) {
      if (block_extent(width, height, ctu_x, ctu_y, size_code, z) != Extent::kInside) continue;
      maps.inside[size_code] |= uint64_t{1} << z;

      // forced blocks tile the inside part of a crossing parent
      const bool enabled = ((sizes >> size_code) & 1) != 0;
      const bool parent_crossing =
          size_code < kSize64 &&
          block_extent(width, height, ctu_x, ctu_y, size_code + 1, z >> 2) == Extent::kCrossing;
      const bool forced = !enabled && parent_crossing && !smaller_size_enabled(sizes, size_code);
      if (enabled || forced) maps.search[size_code] |= uint64_t{1} << z;
    }
  }
  return maps;
}

CtuResult run_ctu(const Plane& cur, const Plane& ref, const Descriptor& d, unsigned built) {
  CtuResult result;
  result.tag = d.tag;
  result.ctu_x = d.ctu_x;
  result.ctu_y = d.ctu_y;
  result.bad = d.bad;
  if (d.bad) return result;

  // A size that is not built counts as not enabled, for forced blocks and the merge too.
  const unsigned sizes = d.mode.sizes & built;
  const BlockMaps maps = block_maps(cur.width, cur.height, d.ctu_x, d.ctu_y, sizes);

  // search every searched pu
  std::array<std::vector<PuResult>, 4> pus;
  for (int size_code = kSize8; size_code <= kSize64; ++size_code) {
    pus[size_code].resize(block_count(size_code));
    for (int z = 0; z < block_count(size_code); ++z) {
      if (!map_bit(maps.search[size_code], z)) continue;
      const Offset position = block_position(size_code, z);
      const int x = kCtuSize * d.ctu_x + position.x;
      const int y = kCtuSize * d.ctu_y + position.y;
      const int n = block_size(size_code);
      const ImeResult ime = tz_search(cur, ref, x, y, n, d);
      pus[size_code][z] = refine(cur, ref, x, y, n, d, ime);
      result.total_evaluated += ime.evaluated;
    }
  }

  // merge bottom-up
  struct Choice {
    bool valid = false;  // the block has a best
    bool own = false;
    uint64_t cost = 0;
  };
  std::array<std::vector<Choice>, 4> choices;
  for (int size_code = kSize8; size_code <= kSize64; ++size_code) {
    choices[size_code].resize(block_count(size_code));
    for (int z = 0; z < block_count(size_code); ++z) {
      Choice& choice = choices[size_code][z];
      const Extent extent = block_extent(cur.width, cur.height, d.ctu_x, d.ctu_y, size_code, z);
      if (extent == Extent::kAbsent) continue;

      bool split_valid = size_code > kSize8;
      uint64_t split_cost = 0;
      if (size_code > kSize8) {
        for (int child = 4 * z; child < 4 * z + 4; ++child) {
          const Choice& below = choices[size_code - 1][child];
          if (below.valid) {
            split_cost += below.cost;
          } else {
            split_valid = false;
          }
        }
      }

      if (extent == Extent::kCrossing) {
        choice.valid = true;
        choice.cost = split_cost;
        continue;
      }

      const bool has_own = map_bit(maps.search[size_code], z);
      const bool has_split = split_valid && smaller_size_enabled(sizes, size_code);
      const uint64_t own_cost = pus[size_code][z].cost;
      if (has_own && has_split && own_cost == split_cost) result.merge_tie[size_code] = true;
      if (has_own && (!has_split || own_cost <= split_cost)) {
        choice.valid = true;
        choice.own = true;
        choice.cost = own_cost;
      } else if (has_split) {
        choice.valid = true;
        choice.cost = split_cost;
      }
    }
  }

  // read out from the 64x64 block down, in z-order
  auto read_out = [&](auto& self, int size_code, int z) -> void {
    const Choice& choice = choices[size_code][z];
    if (!choice.valid) return;
    if (choice.own) {
      result.pus.push_back(pus[size_code][z]);
      return;
    }
    for (int child = 4 * z; child < 4 * z + 4; ++child) self(self, size_code - 1, child);
  };
  read_out(read_out, kSize64, 0);
  return result;
}

bool descriptor_valid(const Picture& picture, const Descriptor& d) {
  const unsigned sizes = d.mode.sizes & 0xF;
  if (__builtin_popcount(sizes) < 2) return false;
  if (d.mode.cap == 0 || d.mode.cap > 240) return false;

  for (const int dimension : {picture.width, picture.height}) {
    if (dimension <= 0 || dimension > 8192 || dimension % 8 != 0) return false;
  }

  if (picture.ref_base % 32 != 0 || picture.cur_base % 32 != 0) return false;
  const uint64_t stripe_bytes =
      static_cast<uint64_t>(picture.height) * (d.mode.bitdepth10 ? 20 : 16);
  if (picture.pitch % 32 != 0 || picture.pitch < stripe_bytes) return false;

  if (kCtuSize * d.ctu_x >= picture.width || kCtuSize * d.ctu_y >= picture.height) return false;
  return true;
}

}  // namespace altme
