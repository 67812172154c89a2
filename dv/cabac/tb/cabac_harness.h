#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Valt_cabac_top.h"
#include "cabac_model.h"
#include "cabac_stimulus.h"
#include "verilated.h"

namespace reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kControl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kErrorInfo = 0x010;
constexpr uint32_t kIrqStatus = 0x014;
constexpr uint32_t kIrqEnable = 0x018;
constexpr uint32_t kCtuCount = 0x020;
constexpr uint32_t kBinCount = 0x024;
constexpr uint32_t kByteCount = 0x028;
constexpr uint32_t kSubstreamCount = 0x02C;
constexpr uint32_t kEstimateCount = 0x030;
constexpr uint32_t kCounterClear = 0x034;

constexpr uint32_t kIdValue = 0x43414241;
constexpr uint32_t kVersionValue = 0x00010000;
constexpr uint32_t kCoderEnable = 1u << 0;
constexpr uint32_t kEstimatorEnable = 1u << 1;
constexpr uint32_t kAbort = 1u << 2;
constexpr uint32_t kIdle = 1u << 0;
constexpr uint32_t kDropping = 1u << 1;
constexpr uint32_t kIrqError = 1u << 0;
constexpr uint32_t kIrqSliceDone = 1u << 1;
constexpr uint32_t kIrqEstimateError = 1u << 2;

}  // namespace reg

// Edges from the acceptance of a record to its CTU count and to the capture of its error, as the
// interface gives them. A counter event at the edge of a clear is lost, and an error captured at
// the edge of a clear of IRQ_STATUS.ERROR is kept as the first error after it.
constexpr uint64_t kCtuCountDelay = 2;
constexpr uint64_t kCuCtuCountDelay = 3;
constexpr uint64_t kErrorDelay = 2;
constexpr uint64_t kCuErrorDelay = 3;

// An abort is captured at one of the edges up to this many after its write, so only a clear
// within them may miss it.
constexpr uint64_t kAbortWindow = 4;

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct Options {
  std::string test = "random";
  std::string name;
  uint64_t seed = 1;
  std::string records;
  std::string write;

  // stimulus
  int slice_type = -1;
  int log2_ctb = 0;
  int width = 0;
  int height = 0;
  int slices = 3;
  int requests = 0;

  // traffic
  int rec_idle = 30;       // percent of record slots left idle
  int out_ready = 70;      // percent of cycles with out_ready high
  int out_stall = 2;       // permille of cycles that start a long stall
  int rep_ready = 60;
  int rep_stall = 2;
  int est_idle = 30;
  int res_ready = 70;
  int res_stall = 2;
  int apb_gap = 3;

  uint64_t max_cycles = 4000000;
  uint64_t idle_limit = 200000;
  double target = 0;
  bool verbose = false;
  int dump = 0;
  std::string output;
};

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
};

class ApbDriver {
 public:
  ApbDriver(int gap_max, uint64_t seed) : gap_max_(gap_max), random_(seed) {}
  void start(const ApbRequest& request, int gap = -1);
  bool done() const { return state_ == State::kIdle || state_ == State::kDone; }
  const ApbResponse& response() const { return response_; }
  void reset() { state_ = State::kIdle; }
  // returns true at the edge that completes the access
  bool observe(const Valt_cabac_top& dut, uint64_t cycle, std::vector<std::string>* faults);
  void drive(Valt_cabac_top& dut);
  uint64_t wait_allowed_until = 0;

 private:
  enum class State { kIdle, kGap, kSetup, kAccess, kDone };
  State state_ = State::kIdle;
  int gap_max_;
  int gap_ = 0;
  ApbRequest request_;
  ApbResponse response_;
  std::mt19937_64 random_;
};

// ready with random backpressure and long stalls
class ReadyPattern {
 public:
  ReadyPattern(int percent, int stall_permille, uint64_t seed)
      : percent_(percent), stall_permille_(stall_permille), random_(seed) {}
  bool next();
  void set(int percent, int stall_permille) {
    percent_ = percent;
    stall_permille_ = stall_permille;
    stall_ = 0;
  }

 private:
  int percent_;
  int stall_permille_;
  int stall_ = 0;
  std::mt19937_64 random_;
};

struct SubstreamSeen {
  std::vector<uint8_t> bytes;
  bool end_slice = false;
  uint64_t last_cycle = 0;
};

struct ReportSeen {
  uint32_t bytes = 0;
  bool error = false;
  bool end_slice = false;
};

class Harness {
 public:
  Harness(const Options& options, VerilatedContext* context);
  ~Harness();

  const Options& options() const { return options_; }
  cabac::Generator& generator() { return generator_; }
  std::mt19937_64& random() { return random_; }
  Valt_cabac_top& dut() { return *dut_; }
  uint64_t now() const { return cycle_; }

  // clock and reset
  void cycle();
  void run(uint64_t cycles);
  void power_on_reset();
  void assert_reset();
  void release_reset(const ApbRequest* first_access = nullptr);

  // registers
  ApbResponse access(const ApbRequest& request);
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  ApbResponse raw(bool write, uint32_t address, uint32_t data = 0, uint8_t strobe = 0xF);
  // starts a write after gap idle cycles and returns, apb_done() tells when it completed
  void start_write(uint32_t address, uint32_t data, int gap);
  // started after edge E, the read completes at edge E + 3 + gap
  void start_read(uint32_t address, int gap);
  bool apb_done() const { return apb_.done(); }
  const ApbResponse& apb_response() const { return apb_.response(); }

  // streams
  void send(const std::vector<cabac::Word>& records);
  void request(const std::vector<cabac::Word>& records);
  void hold_records(bool hold) { hold_records_ = hold; }
  size_t records_pending() const { return records_.size(); }
  size_t requests_pending() const { return requests_.size(); }
  void abort();
  // applies to the model an abort whose write completed at the given edge
  void note_abort(uint64_t written);
  // edge at which the last write of ABORT completed
  uint64_t last_abort_edge = 0;
  // runs until every record and request is taken and every expected output has left
  void drain(uint64_t limit = 0);
  void quiet(uint64_t cycles);
  void set_output(int percent, int stall) { out_pattern_.set(percent, stall); }
  void set_report(int percent, int stall) { rep_pattern_.set(percent, stall); }
  void set_result(int percent, int stall) { res_pattern_.set(percent, stall); }
  void set_record_idle(int percent) { rec_idle_ = percent; }
  void set_request_idle(int percent) { est_idle_ = percent; }

  // expectations
  cabac::CoderModel& model() { return model_; }
  size_t substreams_seen() const { return seen_.size(); }
  // writes the design's substreams and reports as record file lines
  void write_output(const std::string& path);
  size_t reports_seen() const { return reports_.size(); }
  size_t results_seen() const { return results_compared_; }
  uint64_t errors_expected() const { return model_.errors.size(); }
  // BIN_COUNT is left out after a clear in traffic, because the model counts bins as their
  // records are accepted and the design as they are coded
  void check_counters(bool with_bins = true);
  void check_error_info(int kind, int ctb_x, int ctb_y);
  // IRQ_STATUS.ERROR and ERROR_INFO against the model's errors since the last clear
  void check_errors();

  // throughput
  uint64_t first_record_cycle = 0;
  uint64_t last_record_cycle = 0;
  uint64_t last_output_cycle = 0;
  uint64_t first_request_cycle = 0;
  uint64_t last_request_cycle = 0;
  uint64_t last_result_cycle = 0;
  uint64_t records_accepted = 0;
  uint64_t requests_accepted = 0;
  uint64_t bytes_seen = 0;
  uint64_t counter_base_bytes = 0;

  void fail(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  bool finish();
  size_t failure_count() const { return failures_.size(); }

 private:
  void observe();
  void drive();
  void check_reset_outputs();
  void note_write(const ApbRequest& request);
  void compare_substream(size_t index);
  void describe_around(const cabac::SubstreamResult& expected, const std::vector<uint8_t>& seen);
  void compare_result(const cabac::EstimateParser::Request& request, uint32_t bits, int version,
                      bool error, int tag);
  void reset_expectations();
  const cabac::ContextTable& table_for(uint64_t version);

  Options options_;
  std::mt19937_64 random_;
  cabac::Generator generator_;
  VerilatedContext* context_;
  std::unique_ptr<Valt_cabac_top> dut_;
  ApbDriver apb_;
  ReadyPattern out_pattern_;
  ReadyPattern rep_pattern_;
  ReadyPattern res_pattern_;
  int rec_idle_;
  int est_idle_;

  uint64_t cycle_ = 0;
  bool reset_low_ = false;
  bool reset_seen_ = false;
  uint64_t reset_rise_ = 0;
  uint64_t last_progress_ = 0;

  // record and request drivers
  std::deque<cabac::Word> records_;
  std::deque<cabac::Word> requests_;
  bool rec_valid_ = false;
  bool est_valid_ = false;
  bool hold_records_ = false;

  // held beats of the output streams
  struct Beat {
    bool stalled = false;
    uint64_t a = 0;
    uint64_t b = 0;
  };
  Beat out_beat_;
  Beat rep_beat_;
  Beat res_beat_;

  // expectations
  cabac::CoderModel model_;
  cabac::EstimateParser parser_;
  std::vector<SubstreamSeen> seen_;
  SubstreamSeen open_;
  std::vector<ReportSeen> reports_;
  size_t results_compared_ = 0;
  uint64_t version_ = 0;
  size_t snapshots_used_ = 0;
  std::map<uint64_t, cabac::ContextTable> tables_;
  uint64_t bins_base_ = 0;
  uint64_t ctus_base_ = 0;
  uint64_t substreams_base_ = 0;
  uint64_t results_base_ = 0;
  size_t errors_at_clear_ = 0;
  size_t errors_racing_ = 0;
  // first and last edge at which each error of the model can be captured
  std::vector<std::pair<uint64_t, uint64_t>> error_edges_;
  // acceptance and count edges of the last CTUs
  std::deque<std::pair<uint64_t, uint64_t>> ctu_edges_;
  size_t ctus_late_ = 0;
  // boundary cases of the last clear, counted once a check reads the registers after it
  std::vector<std::string> counter_clear_covers_;
  std::vector<std::string> error_clear_covers_;
  bool write_pending_ = false;
  ApbRequest pending_write_;
  bool unexpected_error_ = false;
  std::map<std::string, uint64_t> cover_;

  std::vector<std::string> failures_;
};

using TestFunction = void (*)(Harness&);
TestFunction find_test(const std::string& name);
