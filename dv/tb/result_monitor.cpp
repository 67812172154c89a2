#include "result_monitor.h"

namespace {

uint64_t field(const uint32_t* data, int low, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = low + bit;
    value |= uint64_t((data[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

int signed_field(const uint32_t* data, int low, int width) {
  const uint64_t value = field(data, low, width);
  return (value >> (width - 1)) ? int(value) - (1 << width) : int(value);
}

}  // namespace

ResultMonitor::ResultMonitor(const ResultConfig& config, uint64_t seed)
    : config_(config), random_(seed) {}

void ResultMonitor::reset() {
  ready_ = false;
  stall_ = 0;
  stalled_valid_ = false;
  in_ctu_ = false;
  current_ = CtuRecord();
}

void ResultMonitor::fault(uint64_t cycle, const std::string& text) {
  if (faults.size() < 50) faults.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void ResultMonitor::observe(const Valt_me_top& dut, uint64_t cycle) {
  uint32_t data[4];
  for (int word = 0; word < 4; ++word) data[word] = dut.res_data[word];

  // stability under backpressure
  if (stalled_valid_) {
    if (!dut.res_valid) {
      fault(cycle, "res_valid dropped before the beat was taken");
    } else {
      bool same = dut.res_last == stalled_last_;
      for (int word = 0; word < 4; ++word) same = same && data[word] == stalled_data_[word];
      if (!same) fault(cycle, "res_data or res_last changed while stalled");
    }
  }
  stalled_valid_ = dut.res_valid && !ready_;
  if (stalled_valid_) {
    for (int word = 0; word < 4; ++word) stalled_data_[word] = data[word];
    stalled_last_ = dut.res_last;
  }

  if (dut.res_valid && ready_) take(data, dut.res_last, cycle);
}

void ResultMonitor::take(const uint32_t* data, bool last, uint64_t cycle) {
  ++beats;
  last_activity = cycle;
  const bool header = field(data, 127, 1);

  if (!in_ctu_) {
    if (!header) {
      fault(cycle, "PU record where a header was due");
      return;
    }
    current_ = CtuRecord();
    current_.tag = uint16_t(field(data, 0, 16));
    current_.ctu_x = int(field(data, 16, 8));
    current_.ctu_y = int(field(data, 24, 8));
    current_.bad = field(data, 32, 1);
    current_.read_error = field(data, 33, 1);
    current_.pu_count = unsigned(field(data, 40, 8));
    current_.total_evaluated = unsigned(field(data, 48, 16));
    current_.header_cycle = cycle;
    if (field(data, 34, 6) || field(data, 64, 32) || field(data, 96, 31)) {
      fault(cycle, "reserved header bits set");
    }
    if (current_.bad && current_.pu_count) fault(cycle, "bad-descriptor header with PU records");
    if (last != (current_.pu_count == 0)) {
      fault(cycle, "res_last on the header disagrees with the PU count " +
                       std::to_string(current_.pu_count));
    }
    in_ctu_ = true;
  } else {
    if (header) {
      fault(cycle, "header where a PU record was due");
      in_ctu_ = false;
      return;
    }
    PuRecord pu;
    pu.size = int(field(data, 0, 2));
    pu.x8 = int(field(data, 2, 3));
    pu.y8 = int(field(data, 5, 3));
    pu.mv_x = signed_field(data, 8, 10);
    pu.mv_y = signed_field(data, 18, 10);
    pu.cost = uint32_t(field(data, 28, 32));
    pu.evaluated = unsigned(field(data, 60, 8));
    pu.charged = unsigned(field(data, 68, 8));
    if (field(data, 76, 32) || field(data, 108, 19)) fault(cycle, "reserved PU record bits set");
    current_.pus.push_back(pu);
    const bool final_record = current_.pus.size() == current_.pu_count;
    if (last != final_record) fault(cycle, "res_last misplaced in the PU records");
  }

  if (current_.pus.size() == current_.pu_count || last) {
    current_.last_cycle = cycle;
    completed.push_back(current_);
    in_ctu_ = false;
  }
}

void ResultMonitor::drive(Valt_me_top& dut, uint64_t cycle) {
  (void)cycle;
  if (stall_ > 0) {
    --stall_;
    ready_ = false;
  } else if (int(random_() % 1000) < config_.stall_permille) {
    stall_ = int(random_() % (config_.stall_max + 1));
    ready_ = false;
  } else {
    ready_ = config_.ready_percent >= 100 || int(random_() % 100) < config_.ready_percent;
  }
  if (hold_) ready_ = false;
  dut.res_ready = ready_;
}
