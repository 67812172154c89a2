#pragma once

#include <cstdint>
#include <vector>

namespace altme {

enum { kSize8 = 0, kSize16 = 1, kSize32 = 2, kSize64 = 3 };

// luma plane, samples at their bit depth, read with edge replication
struct Plane {
  int width = 0;
  int height = 0;
  std::vector<uint16_t> samples;
  uint16_t at(int x, int y) const;
};

struct Mode {
  unsigned sizes = 0xF;  // resolved mask, bit i is size 8 << i
  unsigned cap = 240;
  bool bitdepth10 = true;
  bool satd = false;
  bool half_quarter = false;
  bool nostop = false;
};

struct Descriptor {
  bool bad = false;
  uint16_t tag = 0;
  int ctu_x = 0;
  int ctu_y = 0;
  uint32_t lambda = 0;  // Q8.16
  int mvp_x = 0;        // quarter samples
  int mvp_y = 0;
  Mode mode;
};

struct ImeResult {
  int mv_x = 0;  // integer samples
  int mv_y = 0;
  uint32_t cost = 0;
  unsigned evaluated = 0;
  unsigned charged = 0;
  unsigned passes = 0;  // centre pass included, one per charged expansion
};

struct PuResult {
  int size = 0;  // size code
  int x8 = 0;    // position in the ctu, units of 8
  int y8 = 0;
  int mv_x = 0;  // quarter samples
  int mv_y = 0;
  uint32_t cost = 0;
  unsigned evaluated = 0;
  unsigned charged = 0;
};

struct CtuResult {
  uint16_t tag = 0;
  int ctu_x = 0;
  int ctu_y = 0;
  bool bad = false;
  bool read_error = false;
  unsigned total_evaluated = 0;
  std::vector<PuResult> pus;  // chosen partition, z-order

  // own and split cost equal in the merge of an inside block, per size code
  bool merge_tie[4] = {false, false, false, false};
};

// primitives
unsigned se_length(int d);
uint32_t rate_cost(uint32_t lambda, int mv_x_q, int mv_y_q, int mvp_x, int mvp_y);
bool better(uint32_t cost_a, int mv_x_a, int mv_y_a, uint32_t cost_b, int mv_x_b, int mv_y_b);

// predicted n x n block for a pu at picture (x, y) displaced by (px, py) quarter samples
void predict(const Plane& ref, int bitdepth, int x, int y, int n, int px, int py, uint16_t* out);
uint32_t sad(const Plane& cur, int x, int y, int n, const uint16_t* pred);
uint32_t satd(const Plane& cur, int x, int y, int n, const uint16_t* pred);

// whole plane predicted at one vector, block by block with predict
Plane shift_plane(const Plane& ref, int bitdepth, int px, int py);

// one pu at picture (x, y) of size n
ImeResult tz_search(const Plane& cur, const Plane& ref, int x, int y, int n, const Descriptor& d);
PuResult refine(const Plane& cur, const Plane& ref, int x, int y, int n, const Descriptor& d,
                const ImeResult& ime);

// searched and inside maps of a ctu, bit z of entry s is block z of size code s
struct BlockMaps {
  uint64_t inside[4] = {0, 0, 0, 0};
  uint64_t search[4] = {0, 0, 0, 0};
};
BlockMaps block_maps(int width, int height, int ctu_x, int ctu_y, unsigned sizes);

// whole ctu; built restricts the sizes searched to those the hardware has
CtuResult run_ctu(const Plane& cur, const Plane& ref, const Descriptor& d, unsigned built = 0xF);

// picture registers as a push copies them
struct Picture {
  uint64_t ref_base = 0;
  uint64_t cur_base = 0;
  uint32_t pitch = 0;  // bytes
  int width = 0;
  int height = 0;
};

// descriptor rules of the job unit; mode.sizes is the resolved mask
bool descriptor_valid(const Picture& picture, const Descriptor& d);

}  // namespace altme
