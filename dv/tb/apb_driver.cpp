#include "apb_driver.h"

ApbDriver::ApbDriver(int gap_max, uint64_t seed) : gap_max_(gap_max), random_(seed) {}

void ApbDriver::start(const ApbRequest& request, int gap) {
  request_ = request;
  response_ = ApbResponse();
  gap_ = gap >= 0 ? gap : (gap_max_ > 0 ? int(random_() % (gap_max_ + 1)) : 0);
  state_ = State::kGap;
}

void ApbDriver::reset() { state_ = State::kIdle; }

void ApbDriver::observe(const Valt_me_top& dut, uint64_t cycle) {
  if (state_ != State::kAccess) return;
  if (!dut.apb_pready) {
    ++response_.wait_cycles;
    if (cycle > wait_allowed_until && faults.size() < 20) {
      faults.push_back("cycle " + std::to_string(cycle) + ": PREADY low in an access phase");
    }
    return;
  }
  response_.data = dut.apb_prdata;
  response_.slverr = dut.apb_pslverr;
  response_.done_cycle = cycle;
  state_ = State::kDone;
  ++accesses;
}

void ApbDriver::drive(Valt_me_top& dut, uint64_t cycle) {
  switch (state_) {
    case State::kGap:
      if (gap_ > 0) {
        --gap_;
        break;
      }
      state_ = State::kSetup;
      response_.setup_cycle = cycle;
      dut.apb_psel = 1;
      dut.apb_penable = 0;
      dut.apb_pwrite = request_.write;
      dut.apb_paddr = request_.address & 0xFFF;
      dut.apb_pwdata = request_.write ? request_.data : uint32_t(random_());
      dut.apb_pstrb = request_.write ? request_.strobe : 0;
      dut.apb_pprot = uint8_t(random_() & 7);
      return;
    case State::kSetup:
      state_ = State::kAccess;
      dut.apb_penable = 1;
      return;
    case State::kAccess:
      return;
    default:
      break;
  }

  // idle bus with noise on the unselected lines
  dut.apb_psel = 0;
  dut.apb_penable = 0;
  dut.apb_pwrite = uint8_t(random_() & 1);
  dut.apb_paddr = uint16_t(random_() & 0xFFF);
  dut.apb_pwdata = uint32_t(random_());
  dut.apb_pstrb = uint8_t(random_() & 0xF);
  dut.apb_pprot = uint8_t(random_() & 7);
}
