#include "fme_reference.h"

#include <algorithm>
#include <cstdlib>

namespace fme_reference {

namespace {

const int kFilter[4][8] = {
    {0, 0, 0, 64, 0, 0, 0, 0},
    {-1, 4, -10, 58, 17, -5, 1, 0},
    {-1, 4, -11, 40, 40, -11, 4, -1},
    {0, 1, -5, 17, 58, -10, 4, -1},
};

// floor division by a power of two, whatever the sign
int64_t shift_down(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (int64_t{1} << bits) - 1) >> bits);
}

int floor4(int value) { return static_cast<int>(shift_down(value, 2)); }

}  // namespace

int Plane::at(int x, int y) const {
  const int column = std::clamp(x, 0, width - 1);
  const int row = std::clamp(y, 0, height - 1);
  return samples[static_cast<size_t>(row) * width + column];
}

void Plane::set(int x, int y, int value) {
  samples[static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(value);
}

unsigned se_length(int d) {
  const int64_t u = d > 0 ? 2 * int64_t{d} : 1 - 2 * int64_t{d};
  unsigned top = 0;
  while ((u >> (top + 1)) != 0) ++top;
  return 2 * top + 1;
}

uint32_t rate(uint32_t lambda, int mv_x, int mv_y, int mvp_x, int mvp_y) {
  const uint64_t length = se_length(mv_x - mvp_x) + se_length(mv_y - mvp_y);
  return static_cast<uint32_t>((uint64_t{lambda} * length) >> 16);
}

bool better(uint32_t cost_a, int mv_x_a, int mv_y_a, uint32_t cost_b, int mv_x_b, int mv_y_b) {
  if (cost_a != cost_b) return cost_a < cost_b;
  const int norm_a = std::abs(mv_x_a) + std::abs(mv_y_a);
  const int norm_b = std::abs(mv_x_b) + std::abs(mv_y_b);
  if (norm_a != norm_b) return norm_a < norm_b;
  if (mv_y_a != mv_y_b) return mv_y_a < mv_y_b;
  return mv_x_a < mv_x_b;
}

void predict(const Plane& ref, int bitdepth, int x, int y, int n, int px, int py,
             std::vector<int>& pred) {
  const int shift1 = bitdepth - 8;
  const int shift3 = 14 - bitdepth;
  const int xi = floor4(px);
  const int yi = floor4(py);
  const int xf = px - 4 * xi;
  const int yf = py - 4 * yi;
  const int high = (1 << bitdepth) - 1;
  pred.assign(static_cast<size_t>(n) * n, 0);
  for (int row = 0; row < n; ++row) {
    for (int column = 0; column < n; ++column) {
      const int sx = x + column + xi;
      const int sy = y + row + yi;
      int64_t a = 0;
      if (xf == 0 && yf == 0) {
        a = int64_t{ref.at(sx, sy)} << shift3;
      } else if (yf == 0) {
        int64_t sum = 0;
        for (int i = 0; i < 8; ++i) sum += kFilter[xf][i] * ref.at(sx + i - 3, sy);
        a = shift_down(sum, shift1);
      } else if (xf == 0) {
        int64_t sum = 0;
        for (int i = 0; i < 8; ++i) sum += kFilter[yf][i] * ref.at(sx, sy + i - 3);
        a = shift_down(sum, shift1);
      } else {
        int64_t sum = 0;
        for (int k = 0; k < 8; ++k) {
          int64_t h = 0;
          for (int i = 0; i < 8; ++i) h += kFilter[xf][i] * ref.at(sx + i - 3, sy + k - 3);
          sum += kFilter[yf][k] * shift_down(h, shift1);
        }
        a = shift_down(sum, 6);
      }
      const int64_t value = shift_down(a + (int64_t{1} << (shift3 - 1)), shift3);
      pred[static_cast<size_t>(row) * n + column] =
          static_cast<int>(std::clamp<int64_t>(value, 0, high));
    }
  }
}

uint32_t sad(const Plane& cur, int x, int y, int n, const std::vector<int>& pred) {
  uint32_t total = 0;
  for (int row = 0; row < n; ++row) {
    for (int column = 0; column < n; ++column) {
      total += std::abs(cur.at(x + column, y + row) - pred[static_cast<size_t>(row) * n + column]);
    }
  }
  return total;
}

uint32_t satd(const Plane& cur, int x, int y, int n, const std::vector<int>& pred) {
  uint32_t total = 0;
  for (int by = 0; by < n; by += 8) {
    for (int bx = 0; bx < n; bx += 8) {
      int64_t e[8][8];
      for (int row = 0; row < 8; ++row) {
        for (int column = 0; column < 8; ++column) {
          e[row][column] = cur.at(x + bx + column, y + by + row) -
                           pred[static_cast<size_t>(by + row) * n + bx + column];
        }
      }
      int64_t sum = 0;
      for (int i = 0; i < 8; ++i) {
        for (int j = 0; j < 8; ++j) {
          int64_t t = 0;
          for (int k = 0; k < 8; ++k) {
            for (int l = 0; l < 8; ++l) {
              const int sign = (__builtin_popcount(i & k) + __builtin_popcount(l & j)) & 1;
              t += sign ? -e[k][l] : e[k][l];
            }
          }
          sum += std::abs(t);
        }
      }
      total += static_cast<uint32_t>((sum + 2) >> 2);
    }
  }
  return total;
}

Outcome refine(const Plane& cur, const Plane& ref, int x, int y, int n, const Job& job) {
  bool allowed[7][7];
  uint32_t cost[7][7];
  std::vector<int> pred;
  for (int fy = -3; fy <= 3; ++fy) {
    for (int fx = -3; fx <= 3; ++fx) {
      const int px = 4 * job.mv_x + fx;
      const int py = 4 * job.mv_y + fy;
      allowed[fy + 3][fx + 3] = std::abs(px) <= 256 && std::abs(py) <= 256;
      predict(ref, job.bitdepth, x, y, n, px, py, pred);
      const uint32_t distortion = job.satd ? satd(cur, x, y, n, pred) : sad(cur, x, y, n, pred);
      cost[fy + 3][fx + 3] = distortion + rate(job.lambda, px, py, job.mvp_x, job.mvp_y);
    }
  }

  struct Best {
    bool valid = false;
    int fx = 0;
    int fy = 0;
    uint32_t cost = 0;
  };
  auto offer = [&](Best& best, int fx, int fy) {
    if (fx < -3 || fx > 3 || fy < -3 || fy > 3 || !allowed[fy + 3][fx + 3]) return;
    const uint32_t c = cost[fy + 3][fx + 3];
    if (!best.valid || better(c, 4 * job.mv_x + fx, 4 * job.mv_y + fy, best.cost,
                              4 * job.mv_x + best.fx, 4 * job.mv_y + best.fy)) {
      best = {true, fx, fy, c};
    }
  };

  Best best;
  if (!job.half_quarter) {
    for (int fy = -3; fy <= 3; ++fy) {
      for (int fx = -3; fx <= 3; ++fx) offer(best, fx, fy);
    }
  } else {
    Best half;
    for (int fy = -2; fy <= 2; fy += 2) {
      for (int fx = -2; fx <= 2; fx += 2) offer(half, fx, fy);
    }
    best = half;
    for (int dy = -1; dy <= 1; ++dy) {
      for (int dx = -1; dx <= 1; ++dx) {
        if (dx != 0 || dy != 0) offer(best, half.fx + dx, half.fy + dy);
      }
    }
  }
  return {4 * job.mv_x + best.fx, 4 * job.mv_y + best.fy, best.cost};
}

}  // namespace fme_reference
