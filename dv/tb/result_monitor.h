#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Valt_me_top.h"

struct ResultConfig {
  int ready_percent = 70;
  int stall_permille = 2;  // chance per cycle of a long stall
  int stall_max = 300;
};

struct PuRecord {
  int size = 0;
  int x8 = 0;
  int y8 = 0;
  int mv_x = 0;
  int mv_y = 0;
  uint32_t cost = 0;
  unsigned evaluated = 0;
  unsigned charged = 0;
};

struct CtuRecord {
  uint16_t tag = 0;
  int ctu_x = 0;
  int ctu_y = 0;
  bool bad = false;
  bool read_error = false;
  unsigned pu_count = 0;
  unsigned total_evaluated = 0;
  std::vector<PuRecord> pus;
  uint64_t header_cycle = 0;
  uint64_t last_cycle = 0;
};

class ResultMonitor {
 public:
  ResultMonitor(const ResultConfig& config, uint64_t seed);

  void reset();
  void observe(const Valt_me_top& dut, uint64_t cycle);
  void drive(Valt_me_top& dut, uint64_t cycle);

  void set_config(const ResultConfig& config) { config_ = config; }
  // hold res_ready low until released
  void hold(bool on) { hold_ = on; }
  bool in_ctu() const { return in_ctu_; }

  std::deque<CtuRecord> completed;
  std::vector<std::string> faults;
  uint64_t beats = 0;
  uint64_t last_activity = 0;

 private:
  void take(const uint32_t* data, bool last, uint64_t cycle);
  void fault(uint64_t cycle, const std::string& text);

  ResultConfig config_;
  std::mt19937_64 random_;
  bool hold_ = false;
  bool ready_ = false;
  int stall_ = 0;

  bool stalled_valid_ = false;
  uint32_t stalled_data_[4] = {0, 0, 0, 0};
  bool stalled_last_ = false;

  bool in_ctu_ = false;
  CtuRecord current_;
};
