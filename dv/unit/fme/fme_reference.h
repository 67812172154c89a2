#pragma once

#include <cstdint>
#include <vector>

namespace fme_reference {

// luma plane, read with the reference padding of the standard
struct Plane {
  int width = 0;
  int height = 0;
  std::vector<uint16_t> samples;
  int at(int x, int y) const;
  void set(int x, int y, int value);
};

struct Job {
  int bitdepth = 8;
  bool satd = false;
  bool half_quarter = false;
  uint32_t lambda = 0;
  int mvp_x = 0;  // quarter samples
  int mvp_y = 0;
  int mv_x = 0;  // integer winner, samples
  int mv_y = 0;
};

struct Outcome {
  int mv_x = 0;  // quarter samples
  int mv_y = 0;
  uint32_t cost = 0;
};

unsigned se_length(int d);
uint32_t rate(uint32_t lambda, int mv_x, int mv_y, int mvp_x, int mvp_y);
bool better(uint32_t cost_a, int mv_x_a, int mv_y_a, uint32_t cost_b, int mv_x_b, int mv_y_b);
void predict(const Plane& ref, int bitdepth, int x, int y, int n, int px, int py,
             std::vector<int>& pred);
uint32_t sad(const Plane& cur, int x, int y, int n, const std::vector<int>& pred);
uint32_t satd(const Plane& cur, int x, int y, int n, const std::vector<int>& pred);

// pu of size n at picture (x, y)
Outcome refine(const Plane& cur, const Plane& ref, int x, int y, int n, const Job& job);

}  // namespace fme_reference
