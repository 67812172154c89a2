#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Valt_me_top.h"

struct AxiConfig {
  int latency_min = 10;
  int latency_max = 200;
  int arready_percent = 75;
  int rvalid_percent = 85;
};

// one picture in the stripe format
struct AxiRegion {
  std::string name;
  uint64_t base = 0;
  uint64_t pitch = 0;
  uint64_t row_bytes = 0;
  int stripes = 0;
  int rows = 0;
  std::vector<uint8_t> bytes;
};

// the first burst that reads any byte of [first, last) answers with resp
struct AxiErrorTarget {
  std::string label;
  std::string region;
  int stripe = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  uint8_t resp = 2;
  bool all_beats = true;
  int fired = 0;
  uint64_t fired_address = 0;
};

class AxiMemory {
 public:
  AxiMemory(const AxiConfig& config, uint64_t seed);

  void add_region(AxiRegion region);
  const AxiRegion* region(const std::string& name) const;
  void add_error(const AxiErrorTarget& target);
  const std::vector<AxiErrorTarget>& error_targets() const { return targets_; }

  void reset();
  void observe(const Valt_me_top& dut, uint64_t cycle);
  void drive(Valt_me_top& dut, uint64_t cycle);

  int outstanding() const { return int(bursts_.size()); }
  const AxiConfig& config() const { return config_; }
  void set_config(const AxiConfig& config) { config_ = config; }

  std::vector<std::string> faults;
  uint64_t bursts_accepted = 0;
  uint64_t beats_sent = 0;
  uint64_t error_bursts = 0;
  uint64_t gap_reads = 0;
  int max_outstanding = 0;
  uint64_t last_activity = 0;

 private:
  struct Burst {
    uint64_t address = 0;
    int beats = 0;
    int sent = 0;
    uint64_t ready_cycle = 0;
    const AxiRegion* region = nullptr;
    int error_beat_first = -1;
    int error_beat_last = -1;
    uint8_t resp = 0;
  };

  void accept(const Valt_me_top& dut, uint64_t cycle);
  void fault(uint64_t cycle, const std::string& text);
  bool chance(int percent);

  AxiConfig config_;
  std::mt19937_64 random_;
  std::deque<AxiRegion> regions_;
  std::vector<AxiErrorTarget> targets_;
  std::deque<Burst> bursts_;

  bool arready_ = false;
  bool presenting_ = false;
  bool ar_pending_ = false;
  uint64_t pending_address_ = 0;
  unsigned pending_len_ = 0;
};
