#include "scoreboard.h"

#include <cstdio>
#include <cstdlib>

namespace {

std::string describe(const ExpectedCtu& expected) {
  char text[96];
  std::snprintf(text, sizeof text, "ctu %d (%d,%d) tag %u", expected.index, expected.desc.ctu_x,
                expected.desc.ctu_y, unsigned(expected.desc.tag));
  return text;
}

std::string describe(const PuRecord& pu) {
  char text[160];
  std::snprintf(text, sizeof text, "size %d at (%d,%d) mv (%d,%d) cost %u eval %u charged %u",
                8 << pu.size, 8 * pu.x8, 8 * pu.y8, pu.mv_x, pu.mv_y, unsigned(pu.cost),
                pu.evaluated, pu.charged);
  return text;
}

int z_index(int x8, int y8) {
  int z = 0;
  for (int bit = 0; bit < 3; ++bit) {
    z |= ((x8 >> bit) & 1) << (2 * bit);
    z |= ((y8 >> bit) & 1) << (2 * bit + 1);
  }
  return z;
}

}  // namespace

CtuRecord record_of(const altme::CtuResult& result) {
  CtuRecord record;
  record.tag = result.tag;
  record.ctu_x = result.ctu_x;
  record.ctu_y = result.ctu_y;
  record.bad = result.bad;
  record.read_error = result.read_error;
  record.pu_count = unsigned(result.pus.size());
  record.total_evaluated = result.total_evaluated;
  for (const auto& pu : result.pus) {
    PuRecord record_pu;
    record_pu.size = pu.size;
    record_pu.x8 = pu.x8;
    record_pu.y8 = pu.y8;
    record_pu.mv_x = pu.mv_x;
    record_pu.mv_y = pu.mv_y;
    record_pu.cost = pu.cost;
    record_pu.evaluated = pu.evaluated;
    record_pu.charged = pu.charged;
    record.pus.push_back(record_pu);
  }
  return record;
}

void Scoreboard::print(const ExpectedCtu& expected, const CtuRecord& record) const {
  std::printf("%s%s%s, %u PUs, %u evaluated, last beat at %llu\n", describe(expected).c_str(),
              record.bad ? " bad" : "", record.read_error ? " read error" : "", record.pu_count,
              record.total_evaluated, static_cast<unsigned long long>(record.last_cycle));
  for (const auto& pu : record.pus) std::printf("  %s\n", describe(pu).c_str());
}

void Scoreboard::fail(const std::string& text) {
  ++failure_count_;
  if (failures.size() < 60) failures.push_back(text);
}

void Scoreboard::compare(const CtuRecord& seen) {
  if (pending_.empty()) {
    char text[96];
    std::snprintf(text, sizeof text, "unexpected ctu (%d,%d) tag %u streamed", seen.ctu_x,
                  seen.ctu_y, unsigned(seen.tag));
    fail(text);
    ++mismatched;
    return;
  }
  const ExpectedCtu expected = pending_.front();
  pending_.pop_front();
  ++compared;
  last_cycles.push_back(seen.last_cycle);
  const CtuRecord want = record_of(expected.result);
  const std::string name = describe(expected);
  const size_t before = failure_count_;
  if (verbose) print(expected, seen);

  // header
  auto header = [&](const char* what, long want_value, long seen_value) {
    if (want_value == seen_value) return;
    fail(name + ": header " + what + " expected " + std::to_string(want_value) + ", seen " +
         std::to_string(seen_value));
  };
  header("tag", expected.desc.tag, seen.tag);
  header("ctu_x", expected.desc.ctu_x & 0x7F, seen.ctu_x);
  header("ctu_y", expected.desc.ctu_y & 0x7F, seen.ctu_y);
  header("bad-descriptor flag", expected.desc.bad, seen.bad);
  header("read-error flag", expected.read_error, seen.read_error);
  header("PU count", long(want.pus.size()), long(seen.pu_count));
  header("total evaluated", want.total_evaluated & 0xFFFF, seen.total_evaluated);
  if (seen.read_error) ++flagged;
  if (expected.desc.bad) ++bad_seen;

  // pu records
  const size_t count = std::min(want.pus.size(), seen.pus.size());
  int reported = 0;
  for (size_t i = 0; i < count; ++i) {
    const PuRecord& a = want.pus[i];
    const PuRecord& b = seen.pus[i];
    ++pus_compared;
    const bool same = a.size == b.size && a.x8 == b.x8 && a.y8 == b.y8 && a.mv_x == b.mv_x &&
                      a.mv_y == b.mv_y && a.cost == b.cost && a.evaluated == b.evaluated &&
                      a.charged == b.charged;
    if (same) continue;
    if (reported++ < 4) {
      fail(name + ": PU " + std::to_string(i) + " expected " + describe(a) + ", seen " +
           describe(b));
    }
  }
  if (reported > 4) fail(name + ": " + std::to_string(reported) + " PU records differ");

  check_invariants(expected, seen);
  if (failure_count_ != before) ++mismatched;
}

void Scoreboard::check_invariants(const ExpectedCtu& expected, const CtuRecord& seen) {
  const std::string name = describe(expected);
  if (seen.bad || !expected.pictures) {
    if (!seen.pus.empty()) fail(name + ": PU records after a bad-descriptor header");
    return;
  }

  const PictureSet& pictures = *expected.pictures;
  const altme::Descriptor& desc = expected.desc;
  const int bitdepth = desc.mode.bitdepth10 ? 10 : 8;
  const int ctu_left = 64 * desc.ctu_x;
  const int ctu_top = 64 * desc.ctu_y;
  int covered[8][8] = {};
  int last_z = -1;
  unsigned evaluated_sum = 0;
  std::vector<uint16_t> prediction(64 * 64);

  for (size_t i = 0; i < seen.pus.size(); ++i) {
    const PuRecord& pu = seen.pus[i];
    const int n = 8 << pu.size;
    const int span = n / 8;
    const std::string where = name + ": PU " + std::to_string(i) + " " + describe(pu);
    evaluated_sum += pu.evaluated;

    if (std::abs(pu.mv_x) > 256 || std::abs(pu.mv_y) > 256) fail(where + " lies outside +-256");
    if (pu.evaluated > pu.charged || pu.charged > desc.mode.cap) {
      fail(where + " breaks evaluated <= charged <= cap " + std::to_string(desc.mode.cap));
    }
    if (desc.mode.nostop && pu.charged != desc.mode.cap) fail(where + " is not charged the cap");

    // a size that is not enabled appears only as a forced block under a crossing parent
    if (!((desc.mode.sizes >> pu.size) & 1)) {
      const int parent_left = ctu_left + (8 * pu.x8 / (2 * n)) * 2 * n;
      const int parent_top = ctu_top + (8 * pu.y8 / (2 * n)) * 2 * n;
      const bool parent_crossing = pu.size < altme::kSize64 && parent_left < pictures.width &&
                                   parent_top < pictures.height &&
                                   (parent_left + 2 * n > pictures.width ||
                                    parent_top + 2 * n > pictures.height);
      const bool smaller_enabled = (desc.mode.sizes & ((1u << pu.size) - 1)) != 0;
      if (!parent_crossing || smaller_enabled) fail(where + " has a size that is not enabled");
    }

    // placement
    if (pu.x8 % span || pu.y8 % span || pu.x8 + span > 8 || pu.y8 + span > 8) {
      fail(where + " is misaligned");
      continue;
    }
    const int z = z_index(pu.x8, pu.y8);
    if (z <= last_z) fail(where + " is out of z-order");
    last_z = z;
    const int left = ctu_left + 8 * pu.x8;
    const int top = ctu_top + 8 * pu.y8;
    if (left + n > pictures.width || top + n > pictures.height) {
      fail(where + " reaches outside the picture");
      continue;
    }
    for (int y = 0; y < span; ++y) {
      for (int x = 0; x < span; ++x) ++covered[pu.y8 + y][pu.x8 + x];
    }

    // cost of the reported vector
    altme::predict(pictures.ref, bitdepth, left, top, n, pu.mv_x, pu.mv_y, prediction.data());
    const uint32_t distortion = desc.mode.satd
                                    ? altme::satd(pictures.cur, left, top, n, prediction.data())
                                    : altme::sad(pictures.cur, left, top, n, prediction.data());
    const uint32_t cost =
        distortion + altme::rate_cost(desc.lambda, pu.mv_x, pu.mv_y, desc.mvp_x, desc.mvp_y);
    if (cost != pu.cost) fail(where + " but its vector costs " + std::to_string(cost));
  }

  // partition covers the inside area once
  for (int y = 0; y < 8; ++y) {
    for (int x = 0; x < 8; ++x) {
      const bool inside = ctu_left + 8 * x < pictures.width && ctu_top + 8 * y < pictures.height;
      if (covered[y][x] != (inside ? 1 : 0)) {
        fail(name + ": 8x8 cell (" + std::to_string(x) + "," + std::to_string(y) +
             ") covered " + std::to_string(covered[y][x]) + " times");
        return;
      }
    }
  }
  if (evaluated_sum > seen.total_evaluated) {
    fail(name + ": records evaluate more candidates than the header total");
  }
  check_edge48(expected, seen);
}

// Sizes 32 and 64 on a CTU with 48 rows inside: the upper 32x32 blocks stay whole, the four
// 16x16 blocks of rows 32 to 47 are forced, and nothing else is searched.
void Scoreboard::check_edge48(const ExpectedCtu& expected, const CtuRecord& seen) {
  const PictureSet& pictures = *expected.pictures;
  const altme::Descriptor& desc = expected.desc;
  const int columns = pictures.width - 64 * desc.ctu_x;
  const int rows = pictures.height - 64 * desc.ctu_y;
  if (desc.mode.sizes != 0xC || rows != 48 || columns < 64) return;
  ++edge48_checked;

  const std::string name = describe(expected) + ": sizes 32 and 64 over 48 rows";
  for (const auto& pu : seen.pus) {
    if (pu.size == altme::kSize16 && pu.y8 < 4) fail(name + " has a 16x16 PU in the upper half");
  }

  static const int kShape[6][3] = {{2, 0, 0}, {2, 4, 0}, {1, 0, 4},
                                   {1, 2, 4}, {1, 4, 4}, {1, 6, 4}};
  bool same = seen.pus.size() == 6;
  unsigned evaluated = 0;
  for (size_t i = 0; same && i < 6; ++i) {
    const PuRecord& pu = seen.pus[i];
    same = pu.size == kShape[i][0] && pu.x8 == kShape[i][1] && pu.y8 == kShape[i][2];
    evaluated += pu.evaluated;
  }
  if (!same) {
    std::string shape;
    for (const auto& pu : seen.pus) {
      shape += " " + std::to_string(8 << pu.size) + "@(" + std::to_string(8 * pu.x8) + "," +
               std::to_string(8 * pu.y8) + ")";
    }
    fail(name + " expected 32@(0,0) 32@(32,0) 16@(0,32) 16@(16,32) 16@(32,32) 16@(48,32), seen" +
         shape);
    return;
  }
  if (evaluated != seen.total_evaluated) {
    fail(name + " evaluated " + std::to_string(seen.total_evaluated) +
         " candidates, but its six PUs account for " + std::to_string(evaluated));
  }
}
