#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "Valt_me_top.h"

struct ApbRequest {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
};

struct ApbResponse {
  uint32_t data = 0;
  bool slverr = false;
  int wait_cycles = 0;
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;
};

class ApbDriver {
 public:
  ApbDriver(int gap_max, uint64_t seed);

  // gap < 0 draws a random idle gap
  void start(const ApbRequest& request, int gap = -1);
  bool done() const { return state_ == State::kDone || state_ == State::kIdle; }
  const ApbResponse& response() const { return response_; }

  void reset();
  void observe(const Valt_me_top& dut, uint64_t cycle);
  void drive(Valt_me_top& dut, uint64_t cycle);

  // pready may be low in an access phase only up to this cycle
  uint64_t wait_allowed_until = 0;
  std::vector<std::string> faults;
  uint64_t accesses = 0;

 private:
  enum class State { kIdle, kGap, kSetup, kAccess, kDone };

  State state_ = State::kIdle;
  int gap_max_;
  int gap_ = 0;
  ApbRequest request_;
  ApbResponse response_;
  std::mt19937_64 random_;
};
