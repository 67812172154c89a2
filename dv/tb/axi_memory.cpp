#include "axi_memory.h"

#include <cstdio>

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

AxiMemory::AxiMemory(const AxiConfig& config, uint64_t seed) : config_(config), random_(seed) {}

void AxiMemory::add_region(AxiRegion region) { regions_.push_back(std::move(region)); }

const AxiRegion* AxiMemory::region(const std::string& name) const {
  for (const auto& region : regions_) {
    if (region.name == name) return &region;
  }
  return nullptr;
}

void AxiMemory::add_error(const AxiErrorTarget& target) { targets_.push_back(target); }

void AxiMemory::reset() {
  bursts_.clear();
  presenting_ = false;
  arready_ = false;
  ar_pending_ = false;
}

bool AxiMemory::chance(int percent) {
  return percent >= 100 || int(random_() % 100) < percent;
}

void AxiMemory::fault(uint64_t cycle, const std::string& text) {
  if (faults.size() < 50) faults.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void AxiMemory::observe(const Valt_me_top& dut, uint64_t cycle) {
  // read data
  if (presenting_ && dut.axi_rready) {
    Burst& burst = bursts_.front();
    ++burst.sent;
    ++beats_sent;
    presenting_ = false;
    last_activity = cycle;
    if (burst.sent == burst.beats) bursts_.pop_front();
  }

  // address
  if (ar_pending_) {
    if (!dut.axi_arvalid) {
      fault(cycle, "ARVALID dropped before ARREADY");
    } else if (dut.axi_araddr != pending_address_ || dut.axi_arlen != pending_len_) {
      fault(cycle, "AR payload changed while waiting for ARREADY");
    }
  }
  if (!dut.axi_arvalid) {
    ar_pending_ = false;
    return;
  }

  if (dut.axi_arid != 0) fault(cycle, "ARID is not 0");
  if (dut.axi_arsize != 5) fault(cycle, "ARSIZE is " + std::to_string(dut.axi_arsize));
  if (dut.axi_arburst != 1) fault(cycle, "ARBURST is not INCR");
  if (dut.axi_arlock != 0) fault(cycle, "ARLOCK is not 0");
  if (dut.axi_arcache != 3) fault(cycle, "ARCACHE is not 0011");
  if (dut.axi_arprot != 0) fault(cycle, "ARPROT is not 0");
  if (dut.axi_arqos != 0) fault(cycle, "ARQOS is not 0");

  if (arready_) {
    ar_pending_ = false;
    accept(dut, cycle);
  } else {
    ar_pending_ = true;
    pending_address_ = dut.axi_araddr;
    pending_len_ = dut.axi_arlen;
  }
}

void AxiMemory::accept(const Valt_me_top& dut, uint64_t cycle) {
  Burst burst;
  burst.address = dut.axi_araddr;
  burst.beats = int(dut.axi_arlen) + 1;
  const uint64_t end = burst.address + uint64_t(burst.beats) * 32;
  ++bursts_accepted;
  last_activity = cycle;

  if (dut.axi_arlen > 15) fault(cycle, "ARLEN " + std::to_string(dut.axi_arlen) + " above 15");
  if (burst.address % 32) fault(cycle, "burst start " + hex(burst.address) + " not aligned");
  if ((burst.address >> 12) != ((end - 1) >> 12)) {
    fault(cycle, "burst " + hex(burst.address) + " of " + std::to_string(burst.beats) +
                     " beats crosses 4 KB");
  }
  if (bursts_.size() >= 8) fault(cycle, "ninth burst outstanding at " + hex(burst.address));

  for (const auto& region : regions_) {
    if (burst.address >= region.base && end <= region.base + region.bytes.size()) {
      burst.region = &region;
      const uint64_t offset = burst.address - region.base;
      const uint64_t stripe_end = (offset / region.pitch) * region.pitch +
                                  ((region.row_bytes * region.rows + 31) & ~uint64_t(31));
      if (offset + uint64_t(burst.beats) * 32 > stripe_end) ++gap_reads;
    }
  }
  if (!burst.region) fault(cycle, "burst " + hex(burst.address) + " reads outside the pictures");

  // error injection
  for (auto& target : targets_) {
    if (target.fired || burst.address >= target.last || end <= target.first) continue;
    target.fired = 1;
    target.fired_address = burst.address;
    burst.resp = target.resp;
    if (target.all_beats) {
      burst.error_beat_first = 0;
      burst.error_beat_last = burst.beats - 1;
    } else {
      const uint64_t first = target.first > burst.address ? target.first : burst.address;
      burst.error_beat_first = burst.error_beat_last = int((first - burst.address) / 32);
    }
    ++error_bursts;
    break;
  }

  const int spread = config_.latency_max - config_.latency_min + 1;
  burst.ready_cycle = cycle + config_.latency_min + (spread > 1 ? random_() % spread : 0);
  bursts_.push_back(burst);
  if (int(bursts_.size()) > max_outstanding) max_outstanding = int(bursts_.size());
}

void AxiMemory::drive(Valt_me_top& dut, uint64_t cycle) {
  dut.axi_rid = 0;
  arready_ = chance(config_.arready_percent);
  dut.axi_arready = arready_;

  if (presenting_) return;

  if (!bursts_.empty() && cycle >= bursts_.front().ready_cycle && chance(config_.rvalid_percent)) {
    const Burst& burst = bursts_.front();
    const uint64_t address = burst.address + uint64_t(burst.sent) * 32;
    for (int word = 0; word < 8; ++word) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; ++byte) {
        uint8_t data = 0;
        if (burst.region) data = burst.region->bytes[address - burst.region->base + 4 * word + byte];
        value |= uint32_t(data) << (8 * byte);
      }
      dut.axi_rdata[word] = value;
    }
    const bool error = burst.sent >= burst.error_beat_first && burst.sent <= burst.error_beat_last;
    dut.axi_rresp = error ? burst.resp : (burst.region ? 0 : 3);
    dut.axi_rlast = burst.sent + 1 == burst.beats;
    dut.axi_rvalid = 1;
    presenting_ = true;
    return;
  }

  // idle data lines carry noise
  for (int word = 0; word < 8; ++word) dut.axi_rdata[word] = uint32_t(random_());
  dut.axi_rresp = uint8_t(random_() & 3);
  dut.axi_rlast = uint8_t(random_() & 1);
  dut.axi_rvalid = 0;
}
