#pragma once

#include <cstdint>
#include <deque>
#include <utility>
#include <string>
#include <vector>

#include "alt_me_model.h"
#include "result_monitor.h"

struct PictureSet {
  int bitdepth = 10;
  int width = 0;
  int height = 0;
  uint64_t pitch = 0;
  uint64_t ref_base = 0;
  uint64_t cur_base = 0;
  std::string ref_region;
  std::string cur_region;
  int index = 0;
  altme::Plane ref;
  altme::Plane cur;

  // planted quarter-sample vector of every 16x16 block, in raster order
  std::vector<std::pair<int, int>> planted;

  // whole-picture vector of a shifted pair, in quarter samples
  bool shifted = false;
  int shift_x = 0;
  int shift_y = 0;
};

struct ExpectedCtu {
  int index = 0;
  altme::Descriptor desc;
  const PictureSet* pictures = nullptr;
  bool read_error = false;
  altme::CtuResult result;
};

CtuRecord record_of(const altme::CtuResult& result);

class Scoreboard {
 public:

  bool verbose = false;
  void print(const ExpectedCtu& expected, const CtuRecord& record) const;

  void expect(ExpectedCtu expected) { pending_.push_back(std::move(expected)); }
  size_t pending() const { return pending_.size(); }
  void drop_pending() { pending_.clear(); }

  // compares the oldest expected ctu with a streamed one
  void compare(const CtuRecord& seen);

  // checks that hold for any result, whatever the model says
  void check_invariants(const ExpectedCtu& expected, const CtuRecord& seen);

  void fail(const std::string& text);
  void check_edge48(const ExpectedCtu& expected, const CtuRecord& seen);

  std::vector<std::string> failures;
  int compared = 0;
  int mismatched = 0;
  int pus_compared = 0;
  int flagged = 0;
  int bad_seen = 0;
  int edge48_checked = 0;
  std::vector<uint64_t> last_cycles;

 private:
  std::deque<ExpectedCtu> pending_;
  size_t failure_count_ = 0;
};
