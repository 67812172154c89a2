#include "cabac_harness.h"

#include <algorithm>
#include <cstdio>

using cabac::Word;

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string describe(const cabac::Word& word);

void put_word(VlWide<10>& port, const Word& word) {
  for (int i = 0; i < cabac::kRecordWords; ++i) port[i] = word.bits[size_t(i)];
}

}  // namespace

// APB

void ApbDriver::start(const ApbRequest& request, int gap) {
  request_ = request;
  response_ = ApbResponse();
  gap_ = gap >= 0 ? gap : (gap_max_ > 0 ? int(random_() % uint64_t(gap_max_ + 1)) : 0);
  state_ = State::kGap;
}

bool ApbDriver::observe(const Valt_cabac_top& dut, uint64_t cycle,
                        std::vector<std::string>* faults) {
  if (state_ != State::kAccess) return false;
  if (!dut.apb_pready) {
    ++response_.wait_cycles;
    if (cycle > wait_allowed_until && faults->size() < 20) {
      faults->push_back("cycle " + std::to_string(cycle) + ": PREADY low in an access phase");
    }
    return false;
  }
  response_.data = dut.apb_prdata;
  response_.slverr = dut.apb_pslverr;
  state_ = State::kDone;
  return true;
}

void ApbDriver::drive(Valt_cabac_top& dut) {
  switch (state_) {
    case State::kGap:
      if (gap_ > 0) {
        --gap_;
        break;
      }
      state_ = State::kSetup;
      dut.apb_psel = 1;
      dut.apb_penable = 0;
      dut.apb_pwrite = request_.write;
      dut.apb_paddr = uint16_t(request_.address & 0xFFF);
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

bool ReadyPattern::next() {
  if (stall_ > 0) {
    --stall_;
    return false;
  }
  if (stall_permille_ > 0 && int(random_() % 1000) < stall_permille_) {
    stall_ = 100 + int(random_() % 1900);
    return false;
  }
  return int(random_() % 100) < percent_;
}

// harness

Harness::Harness(const Options& options, VerilatedContext* context)
    : options_(options),
      random_(options.seed),
      generator_(options.seed * 11 + 5),
      context_(context),
      apb_(options.apb_gap, options.seed * 7 + 1),
      out_pattern_(options.out_ready, options.out_stall, options.seed * 7 + 2),
      rep_pattern_(options.rep_ready, options.rep_stall, options.seed * 7 + 3),
      res_pattern_(options.res_ready, options.res_stall, options.seed * 7 + 4),
      rec_idle_(options.rec_idle),
      est_idle_(options.est_idle) {
  dut_.reset(new Valt_cabac_top(context_));
  reset_expectations();
}

Harness::~Harness() {
  if (dut_) dut_->final();
}

void Harness::fail(const std::string& text) {
  if (failures_.size() < 60) failures_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

bool Harness::finish() {
  std::map<std::string, uint64_t> cover = cover_;
  for (const auto& point : model_.cover) cover[point.first] += point.second;
  for (const auto& point : cover) {
    std::printf("cover %s: %llu\n", point.first.c_str(), (unsigned long long)point.second);
  }
  if (options_.dump > 0) {
    const size_t n = std::min(model_.history.size(), size_t(options_.dump));
    for (size_t i = 0; i < n; ++i) std::printf("    record %zu: %s\n", i + 1, describe(model_.history[i]).c_str());
  }
  for (const std::string& failure : failures_) std::printf("error: %s\n", failure.c_str());
  return failures_.empty();
}

void Harness::reset_expectations() {
  for (const auto& point : model_.cover) cover_[point.first] += point.second;
  model_.reset();
  model_.tracing = true;
  parser_ = cabac::EstimateParser();
  seen_.clear();
  open_ = SubstreamSeen();
  reports_.clear();
  results_compared_ = 0;
  version_ = 0;
  snapshots_used_ = 0;
  tables_.clear();
  tables_[0] = cabac::init_table(0, 26);
  bins_base_ = 0;
  ctus_base_ = 0;
  substreams_base_ = 0;
  results_base_ = 0;
  errors_at_clear_ = 0;
  errors_racing_ = 0;
  write_pending_ = false;
  error_edges_.clear();
  ctu_edges_.clear();
  ctus_late_ = 0;
  counter_clear_covers_.clear();
  error_clear_covers_.clear();
  counter_base_bytes = bytes_seen;
  records_.clear();
  requests_.clear();
  rec_valid_ = false;
  est_valid_ = false;
  out_beat_ = Beat();
  rep_beat_ = Beat();
  res_beat_ = Beat();
}

// clock and reset

void Harness::cycle() {
  dut_->eval();
  observe();
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
  drive();
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  if (context_->gotError()) throw TestFailure("assertion failed in the design");
  if (context_->gotFinish()) throw TestFailure("the design called $finish");
  if (cycle_ > options_.max_cycles) {
    throw TestFailure("watchdog: test exceeded " + std::to_string(options_.max_cycles) +
                      " cycles");
  }
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) cycle();
}

void Harness::check_reset_outputs() {
  std::string high;
  if (dut_->apb_pready) high += " apb_pready";
  if (dut_->rec_ready) high += " rec_ready";
  if (dut_->est_req_ready) high += " est_req_ready";
  if (dut_->out_valid) high += " out_valid";
  if (dut_->rep_valid) high += " rep_valid";
  if (dut_->est_res_valid) high += " est_res_valid";
  if (!high.empty()) fail("high in reset:" + high);
}

void Harness::assert_reset() {
  dut_->rst_n = 0;
  reset_low_ = true;
  dut_->apb_psel = 0;
  dut_->apb_penable = 0;
  dut_->rec_valid = 0;
  dut_->est_req_valid = 0;
  dut_->out_ready = 0;
  dut_->rep_ready = 0;
  dut_->est_res_ready = 0;
  dut_->eval();
  apb_.reset();
  reset_expectations();
}

void Harness::release_reset(const ApbRequest* first_access) {
  dut_->rst_n = 1;
  reset_low_ = false;
  reset_seen_ = true;
  reset_rise_ = cycle_;
  apb_.wait_allowed_until = cycle_ + 4;
  if (first_access) apb_.start(*first_access, 0);
  drive();
  dut_->eval();
}

void Harness::power_on_reset() {
  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->eval();
  assert_reset();
  run(8);
  release_reset();
  run(4);
  last_progress_ = cycle_;
}

// every output is sampled before the edge, and a transfer takes place where valid and ready
// are both high
void Harness::observe() {
  // the synchronizer holds the internal reset for two edges after rst_n rises
  const bool internal_reset = reset_low_ || (reset_seen_ && cycle_ < reset_rise_ + 2);
  if (internal_reset && cycle_ >= 2) check_reset_outputs();
  if (reset_low_) return;
  const size_t substreams_before = seen_.size();

  std::vector<std::string> apb_faults;
  const bool apb_completed = apb_.observe(*dut_, cycle_, &apb_faults);
  for (const std::string& fault : apb_faults) fail(fault);

  // syntax records
  if (dut_->rec_valid && dut_->rec_ready) {
    if (records_.empty()) {
      fail("record accepted with none offered");
    } else {
      const cabac::Word word = records_.front();
      records_.pop_front();
      if (!records_accepted++) first_record_cycle = cycle_;
      last_record_cycle = cycle_;
      const uint64_t ctus_before = model_.ctus;
      model_.accept(word);
      const bool cu_record = cabac::kind_of(word) == cabac::kKindCu;
      if (model_.ctus != ctus_before)
        ctu_edges_.push_back({cycle_, cycle_ + (cu_record ? kCuCtuCountDelay : kCtuCountDelay)});
      while (ctu_edges_.size() > 64) ctu_edges_.pop_front();
      const uint64_t captured = cycle_ + (cu_record ? kCuErrorDelay : kErrorDelay);
      error_edges_.resize(model_.errors.size(), {captured, captured});
      last_progress_ = cycle_;
    }
    rec_valid_ = false;
  }

  // estimate requests
  if (dut_->est_req_valid && dut_->est_req_ready) {
    if (requests_.empty()) {
      fail("request accepted with none offered");
    } else {
      if (!requests_accepted++) first_request_cycle = cycle_;
      last_request_cycle = cycle_;
      parser_.push(requests_.front());
      requests_.pop_front();
      last_progress_ = cycle_;
    }
    est_valid_ = false;
  }

  // output words
  const uint64_t out_a = uint64_t(dut_->out_data) | (uint64_t(dut_->out_bytes) << 32) |
                         (uint64_t(dut_->out_end_substream) << 35) |
                         (uint64_t(dut_->out_end_slice) << 36);
  if (out_beat_.stalled && (!dut_->out_valid || out_beat_.a != out_a)) {
    fail("output word changed while stalled: " + hex(out_beat_.a) + " then " +
         (dut_->out_valid ? hex(out_a) : std::string("valid low")));
  }
  out_beat_.stalled = dut_->out_valid && !dut_->out_ready;
  out_beat_.a = out_a;
  if (dut_->out_valid && dut_->out_ready) {
    const int count = dut_->out_bytes;
    if (count < 1 || count > 4) fail("out_bytes " + std::to_string(count));
    if (!dut_->out_end_substream && count != 4) fail("a word inside a substream holds " + std::to_string(count) + " bytes");
    if (dut_->out_end_slice && !dut_->out_end_substream) fail("out_end_slice without out_end_substream");
    if (count >= 1 && count < 4 && (dut_->out_data >> (8 * count)) != 0) {
      fail("unused bytes of the last word are not zero: " + hex(dut_->out_data) + " with " +
           std::to_string(count) + " bytes");
    }
    for (int i = 0; i < count && i < 4; ++i) open_.bytes.push_back(uint8_t(dut_->out_data >> (8 * i)));
    bytes_seen += uint64_t(count);
    last_output_cycle = cycle_;
    last_progress_ = cycle_;
    if (dut_->out_end_substream) {
      open_.end_slice = dut_->out_end_slice;
      open_.last_cycle = cycle_;
      seen_.push_back(open_);
      open_ = SubstreamSeen();
      compare_substream(seen_.size() - 1);
    }
  }

  // substream reports
  const uint64_t rep_a = uint64_t(dut_->rep_bytes) | (uint64_t(dut_->rep_error) << 32) |
                         (uint64_t(dut_->rep_end_slice) << 33);
  if (rep_beat_.stalled && (!dut_->rep_valid || rep_beat_.a != rep_a)) {
    fail("report changed while stalled");
  }
  rep_beat_.stalled = dut_->rep_valid && !dut_->rep_ready;
  rep_beat_.a = rep_a;
  if (dut_->rep_valid && reports_.size() >= substreams_before) {
    fail("report " + std::to_string(reports_.size()) + " offered before its last word");
  }
  if (dut_->rep_valid && dut_->rep_ready) {
    ReportSeen report;
    report.bytes = dut_->rep_bytes;
    report.error = dut_->rep_error;
    report.end_slice = dut_->rep_end_slice;
    const size_t index = reports_.size();
    reports_.push_back(report);
    last_progress_ = cycle_;
    if (index < seen_.size()) {
      if (report.bytes != seen_[index].bytes.size()) {
        fail("report " + std::to_string(index) + " gives " + std::to_string(report.bytes) +
             " bytes, the output stream carried " + std::to_string(seen_[index].bytes.size()));
      }
      if (report.end_slice != seen_[index].end_slice) {
        fail("report " + std::to_string(index) + " end_slice differs from the output stream");
      }
    }
    if (index < model_.substreams.size()) {
      const cabac::SubstreamResult& expected = model_.substreams[index];
      if (report.error && !expected.error) unexpected_error_ = true;
      if (report.error != expected.error || report.end_slice != expected.end_slice) {
        fail("report " + std::to_string(index) + " error " + std::to_string(report.error) +
             " end_slice " + std::to_string(report.end_slice) + ", expected error " +
             std::to_string(expected.error) + " end_slice " +
             std::to_string(expected.end_slice));
      }
    } else {
      fail("report " + std::to_string(index) + " that the model does not expect");
    }
  }

  // estimate results
  const uint64_t res_a = uint64_t(dut_->est_res_bits) | (uint64_t(dut_->est_res_tag) << 32) |
                         (uint64_t(dut_->est_res_version) << 40) |
                         (uint64_t(dut_->est_res_error) << 48);
  if (res_beat_.stalled && (!dut_->est_res_valid || res_beat_.a != res_a)) {
    fail("estimate result changed while stalled");
  }
  res_beat_.stalled = dut_->est_res_valid && !dut_->est_res_ready;
  res_beat_.a = res_a;
  if (dut_->est_res_valid && dut_->est_res_ready) {
    last_result_cycle = cycle_;
    last_progress_ = cycle_;
    if (parser_.requests.empty()) {
      fail("estimate result with no request taken");
    } else {
      const cabac::EstimateParser::Request request = parser_.requests.front();
      parser_.requests.pop_front();
      compare_result(request, dut_->est_res_bits, dut_->est_res_version, dut_->est_res_error,
                     dut_->est_res_tag);
    }
  }

  // clears take effect at this edge, after the transfers above
  if (apb_completed && write_pending_) {
    write_pending_ = false;
    if (!apb_.response().slverr) note_write(pending_write_);
  }
}

void Harness::drive() {
  if (reset_low_) {
    dut_->rst_n = 0;
    dut_->apb_psel = 0;
    dut_->apb_penable = 0;
    dut_->rec_valid = 0;
    dut_->est_req_valid = 0;
    dut_->out_ready = 0;
    dut_->rep_ready = 0;
    dut_->est_res_ready = 0;
    return;
  }
  apb_.drive(*dut_);

  // a valid stays up with its record until the transfer
  if (!rec_valid_ && !records_.empty() && !hold_records_ &&
      int(random_() % 100) >= rec_idle_) {
    rec_valid_ = true;
  }
  dut_->rec_valid = rec_valid_;
  if (rec_valid_) put_word(dut_->rec_data, records_.front());
  else put_word(dut_->rec_data, Word());

  if (!est_valid_ && !requests_.empty() && int(random_() % 100) >= est_idle_) est_valid_ = true;
  dut_->est_req_valid = est_valid_;
  if (est_valid_) put_word(dut_->est_req_data, requests_.front());
  else put_word(dut_->est_req_data, Word());

  dut_->out_ready = out_pattern_.next();
  dut_->rep_ready = rep_pattern_.next();
  dut_->est_res_ready = res_pattern_.next();
}

// registers

ApbResponse Harness::access(const ApbRequest& request) {
  write_pending_ = request.write;
  pending_write_ = request;
  apb_.start(request);
  for (int i = 0; !apb_.done(); ++i) {
    if (i > 1000) throw TestFailure("APB access to " + hex(request.address) + " never completed");
    cycle();
  }
  return apb_.response();
}

ApbResponse Harness::raw(bool write, uint32_t address, uint32_t data, uint8_t strobe) {
  ApbRequest request;
  request.write = write;
  request.address = address;
  request.data = data;
  request.strobe = strobe;
  return access(request);
}

uint32_t Harness::read(uint32_t address) {
  const ApbResponse response = raw(false, address);
  if (response.slverr) fail("PSLVERR on a read of " + hex(address));
  return response.data;
}

void Harness::write(uint32_t address, uint32_t data, uint8_t strobe) {
  if (raw(true, address, data, strobe).slverr) {
    fail("PSLVERR on a write of " + hex(data) + " to " + hex(address));
  }
}

void Harness::start_write(uint32_t address, uint32_t data, int gap) {
  ApbRequest request;
  request.write = true;
  request.address = address;
  request.data = data;
  write_pending_ = true;
  pending_write_ = request;
  apb_.start(request, gap);
}

void Harness::start_read(uint32_t address, int gap) {
  ApbRequest request;
  request.address = address;
  write_pending_ = false;
  apb_.start(request, gap);
}

void Harness::note_write(const ApbRequest& request) {
  const uint64_t edge = cycle_;
  if (request.address == reg::kIrqStatus && (request.data & reg::kIrqError) && (request.strobe & 1)) {
    error_clear_covers_.clear();
    errors_at_clear_ = 0;
    errors_racing_ = 0;
    for (const auto& captured : error_edges_) {
      if (captured.second < edge) ++errors_at_clear_;
      else if (captured.first < edge) ++errors_racing_;
      if (captured.first != captured.second) continue;
      if (edge + 1 == captured.first) error_clear_covers_.push_back("error clear one cycle before its capture");
      if (edge == captured.first) error_clear_covers_.push_back("error clear at its capture");
      if (edge == captured.first + 1) error_clear_covers_.push_back("error clear one cycle after its capture");
    }
  }
  if (request.address == reg::kCounterClear) {
    bins_base_ = model_.bins.total();
    ctus_base_ = model_.ctus;
    ctus_late_ = size_t(std::count_if(ctu_edges_.begin(), ctu_edges_.end(), [&](const auto& ctu) {
      return ctu.first <= edge && ctu.second > edge;
    }));
    counter_clear_covers_.clear();
    for (const auto& ctu : ctu_edges_) {
      const uint64_t counted = ctu.second;
      if (edge + 1 == counted) counter_clear_covers_.push_back("counter clear one cycle before a CTU count");
      if (edge == counted) counter_clear_covers_.push_back("counter clear at a CTU count");
      if (edge == counted + 1) counter_clear_covers_.push_back("counter clear one cycle after a CTU count");
    }
    substreams_base_ = reports_.size();
    results_base_ = results_compared_;
    counter_base_bytes = bytes_seen;
  }
}

// streams

void Harness::send(const std::vector<Word>& records) {
  records_.insert(records_.end(), records.begin(), records.end());
}

void Harness::request(const std::vector<Word>& records) {
  requests_.insert(requests_.end(), records.begin(), records.end());
}

// The abort is written while the record stream is held and every accepted record has been
// coded, so the model can apply it at the same record boundary as the design.
void Harness::abort() {
  const uint32_t control = read(reg::kControl);
  write(reg::kControl, control | reg::kAbort);
  note_abort(cycle_ - 1);
}

void Harness::note_abort(uint64_t written) {
  model_.abort();
  error_edges_.resize(model_.errors.size(), {written + 1, written + kAbortWindow});
  last_abort_edge = written;
}

void Harness::quiet(uint64_t cycles) { run(cycles); }

void Harness::drain(uint64_t limit) {
  const uint64_t start = cycle_;
  last_progress_ = cycle_;
  for (;;) {
    const bool inputs_done = (records_.empty() || hold_records_) && requests_.empty() &&
                             !rec_valid_ && !est_valid_;
    const bool outputs_done = seen_.size() == model_.substreams.size() &&
                              reports_.size() == model_.substreams.size() &&
                              parser_.requests.empty() && open_.bytes.empty();
    if (inputs_done && outputs_done) break;
    if (limit && cycle_ - start > limit) throw TestFailure("drain did not finish in time");
    if (cycle_ - last_progress_ > options_.idle_limit) {
      throw TestFailure("watchdog: no transfer for " + std::to_string(options_.idle_limit) +
                        " cycles with " + std::to_string(records_.size()) + " records, " +
                        std::to_string(requests_.size()) + " requests, " +
                        std::to_string(model_.substreams.size() - seen_.size()) +
                        " substreams and " + std::to_string(parser_.requests.size()) +
                        " results outstanding");
    }
    cycle();
  }
  run(20);
  if (seen_.size() > model_.substreams.size()) fail("more substreams than the model expects");
  if (unexpected_error_) {
    unexpected_error_ = false;
    const uint32_t info = read(reg::kErrorInfo);
    fail("the design cut a substream with an error that the model does not raise; ERROR_INFO " +
         hex(info) + " (" + cabac::error_name(int(info & 15)) + " at " +
         std::to_string((info >> 4) & 511) + "," + std::to_string((info >> 16) & 511) + ")");
  }
}

// comparisons

namespace {

const char* element_of(int index) {
  static const std::pair<int, const char*> kElements[] = {
      {cabac::kCtxGreater2, "coeff_abs_level_greater2_flag"},
      {cabac::kCtxGreater1, "coeff_abs_level_greater1_flag"},
      {cabac::kCtxSig, "sig_coeff_flag"},
      {cabac::kCtxCodedSubBlock, "coded_sub_block_flag"},
      {cabac::kCtxLastY, "last_sig_coeff_y_prefix"},
      {cabac::kCtxLastX, "last_sig_coeff_x_prefix"},
      {cabac::kCtxTransformSkip, "transform_skip_flag"},
      {cabac::kCtxCuQpDelta, "cu_qp_delta_abs"},
      {cabac::kCtxCbfChroma, "cbf_cb or cbf_cr"},
      {cabac::kCtxCbfLuma, "cbf_luma"},
      {cabac::kCtxSplitTransform, "split_transform_flag"},
      {cabac::kCtxMvdGreater1, "abs_mvd_greater1_flag"},
      {cabac::kCtxMvdGreater0, "abs_mvd_greater0_flag"},
      {cabac::kCtxMvpFlag, "mvp_flag"},
      {cabac::kCtxRefIdx, "ref_idx"},
      {cabac::kCtxInterPredIdc, "inter_pred_idc"},
      {cabac::kCtxRqtRootCbf, "rqt_root_cbf"},
      {cabac::kCtxIntraChroma, "intra_chroma_pred_mode"},
      {cabac::kCtxPrevIntraLuma, "prev_intra_luma_pred_flag"},
      {cabac::kCtxPartMode, "part_mode"},
      {cabac::kCtxPredMode, "pred_mode_flag"},
      {cabac::kCtxMergeIdx, "merge_idx"},
      {cabac::kCtxMergeFlag, "merge_flag"},
      {cabac::kCtxCuSkip, "cu_skip_flag"},
      {cabac::kCtxTransquantBypass, "cu_transquant_bypass_flag"},
      {cabac::kCtxSplitCu, "split_cu_flag"},
      {cabac::kCtxSaoType, "sao_type_idx"},
      {cabac::kCtxSaoMerge, "sao_merge_flag"},
  };
  for (const auto& element : kElements) {
    if (index >= element.first) return element.second;
  }
  return "?";
}

std::string describe(const cabac::Word& word) {
  char text[400];
  switch (cabac::kind_of(word)) {
    case cabac::kKindSlice: {
      const cabac::SliceRecord s = cabac::SliceRecord::unpack(word);
      std::snprintf(text, sizeof text, "slice type %d qp %d init %d ctb %d mincb %d tb %d-%d depth inter %d intra %d amp %d sao %d%d qpd %d/%d tqb %d sdh %d ts %d pcm %d merge %d refs %d %d mvdl1z %d wpp %d tiles %d %dx%d",
                    s.slice_type, s.slice_qp, s.cabac_init_flag, s.log2_ctb_size, s.log2_min_cb_size, s.log2_min_tb_size, s.log2_max_tb_size,
                    s.max_transform_depth_inter, s.max_transform_depth_intra, s.amp_enabled, s.sao_luma, s.sao_chroma, s.cu_qp_delta_enabled,
                    s.log2_min_cu_qp_delta_size, s.transquant_bypass_enabled, s.sign_data_hiding, s.transform_skip_enabled, s.pcm_enabled,
                    s.max_num_merge_cand, s.num_ref_idx_l0_active, s.num_ref_idx_l1_active, s.mvd_l1_zero, s.entropy_coding_sync, s.tiles_enabled, s.pic_width, s.pic_height);
      break;
    }
    case cabac::kKindCtu: {
      const cabac::CtuRecord c = cabac::CtuRecord::unpack(word);
      std::snprintf(text, sizeof text, "CTU %d,%d avail %d%d action %d wpp %d dep %d end %d snap %d merge %d%d", c.ctb_x, c.ctb_y,
                    c.left_available, c.above_available, c.action, c.store_wpp, c.store_dependent, c.end_kind, c.snapshot,
                    c.sao_merge_left, c.sao_merge_up);
      break;
    }
    case cabac::kKindCu: {
      const cabac::CuRecord c = cabac::CuRecord::unpack(word);
      std::snprintf(text, sizeof text, "CU %d,%d log2 %d tqb %d skip %d intra %d part %d pcm %d root %d pu0 merge %d idx %d idc %d ref %d %d mvd %d %d %d %d mvp %d%d pu1 merge %d idx %d idc %d ref %d %d mvd %d %d %d %d",
                    c.x * 8, c.y * 8, c.log2_cb_size, c.transquant_bypass, c.cu_skip, c.pred_mode_intra, c.part_mode, c.pcm_flag, c.rqt_root_cbf,
                    c.pu[0].merge_flag, c.pu[0].merge_idx, c.pu[0].inter_pred_idc, c.pu[0].ref_idx_l0, c.pu[0].ref_idx_l1,
                    c.pu[0].mvd_l0_x, c.pu[0].mvd_l0_y, c.pu[0].mvd_l1_x, c.pu[0].mvd_l1_y, c.pu[0].mvp_l0_flag, c.pu[0].mvp_l1_flag,
                    c.pu[1].merge_flag, c.pu[1].merge_idx, c.pu[1].inter_pred_idc, c.pu[1].ref_idx_l0, c.pu[1].ref_idx_l1,
                    c.pu[1].mvd_l0_x, c.pu[1].mvd_l0_y, c.pu[1].mvd_l1_x, c.pu[1].mvd_l1_y);
      break;
    }
    case cabac::kKindTu: {
      const cabac::TuRecord t = cabac::TuRecord::unpack(word);
      std::snprintf(text, sizeof text, "TU %d,%d log2 %d depth %d cbf %d%d%d node %x %x ts %d qpd %d", t.x * 4, t.y * 4,
                    t.log2_trafo_size, t.trafo_depth, t.cbf_luma, t.cbf_cb, t.cbf_cr, t.node_cbf_cb, t.node_cbf_cr, t.transform_skip, t.cu_qp_delta);
      break;
    }
    case cabac::kKindGroup: {
      const cabac::GroupRecord g = cabac::GroupRecord::unpack(word);
      std::string levels;
      for (int v : g.level) levels += " " + std::to_string(v);
      std::snprintf(text, sizeof text, "group %d,%d:%s", g.xs, g.ys, levels.c_str());
      break;
    }
    default:
      std::snprintf(text, sizeof text, "kind %d", cabac::kind_of(word));
  }
  return text;
}

// decodes the design's bytes along the model's bins and names the first bin that differs
std::string locate(const cabac::SubstreamResult& expected, const std::vector<uint8_t>& seen) {
  if (expected.trace.empty()) return "";
  cabac::ArithmeticDecoder decoder(seen);
  bool running = false;
  for (size_t i = 0; i < expected.trace.size(); ++i) {
    const cabac::TraceBin& bin = expected.trace[i];
    int value = bin.value;
    if (bin.kind == 4) {
      decoder.start();
      running = true;
      continue;
    }
    if (!running) continue;
    if (bin.kind == 0) {
      cabac::Context state = bin.state;
      value = decoder.context(&state);
    } else if (bin.kind == 1) {
      value = decoder.bypass();
    } else if (bin.kind == 2) {
      value = decoder.terminate();
      if (value == 1 && bin.value == 1 && i + 1 < expected.trace.size()) {
        decoder.skip_alignment();
        running = false;
      }
    } else if (bin.kind == 3) {
      value = int(decoder.read_bits(bin.index));
    }
    if (value != bin.value) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "; first bin that differs is bin %zu of the substream, record %llu: %s %s "
                    "(context %d, state %d mps %d), expected %d",
                    i, (unsigned long long)bin.record,
                    bin.kind == 0 ? "context bin" : (bin.kind == 1 ? "bypass bin" : (bin.kind == 2 ? "terminate bin" : "raw bits")),
                    bin.kind == 0 ? element_of(bin.index) : "", bin.index, bin.state.state,
                    bin.state.mps, bin.value);
      return text;
    }
  }
  return "; every bin decodes as expected";
}

}  // namespace

void Harness::describe_around(const cabac::SubstreamResult& expected,
                              const std::vector<uint8_t>& seen) {
  const std::string where = locate(expected, seen);
  const size_t at = where.find("record ");
  if (at == std::string::npos) return;
  const uint64_t record = std::strtoull(where.c_str() + at + 7, nullptr, 10);
  const uint64_t first = record > 6 ? record - 6 : 1;
  for (uint64_t r = first; r <= record && r <= model_.history.size(); ++r) {
    std::printf("    record %llu: %s\n", (unsigned long long)r, describe(model_.history[r - 1]).c_str());
  }
  // the slice record in force
  for (uint64_t r = record; r >= 1; --r) {
    if (cabac::kind_of(model_.history[r - 1]) == cabac::kKindSlice) {
      std::printf("    record %llu: %s\n", (unsigned long long)r, describe(model_.history[r - 1]).c_str());
      break;
    }
  }
  for (size_t i = 0; i < expected.trace.size(); ++i) {
    const cabac::TraceBin& bin = expected.trace[i];
    if (bin.record + 1 < record) continue;
    if (bin.record > record) break;
    std::printf("      bin %zu r%llu k%d ctx %d (%s) v%d s%d m%d\n", i, (unsigned long long)bin.record, bin.kind, bin.index,
                bin.kind == 0 ? element_of(bin.index) : "", bin.value, bin.state.state, bin.state.mps);
  }
}

namespace {

// contexts that the CI reference streams leave unused, counted where the random tests code them
void count_rare_contexts(const cabac::SubstreamResult& substream,
                         std::map<std::string, uint64_t>* cover) {
  struct Rare {
    int index;
    const char* name;
  };
  static const Rare kRare[] = {
      {cabac::kCtxTransquantBypass, "cu_transquant_bypass_flag"},
      {cabac::kCtxPartMode + 2, "part_mode bin 2"},
      {cabac::kCtxInterPredIdc + 3, "inter_pred_idc at CtDepth 3"},
      {cabac::kCtxRefIdx, "ref_idx bin 0"},
      {cabac::kCtxRefIdx + 1, "ref_idx bin 1"},
      {cabac::kCtxCbfChroma + 3, "cbf_cb or cbf_cr at trafoDepth 3"},
  };
  for (const cabac::TraceBin& bin : substream.trace) {
    if (bin.kind != 0) continue;
    for (const Rare& rare : kRare) {
      if (bin.index == rare.index) {
        ++(*cover)["initType " + std::to_string(substream.init_type) + " " + rare.name];
      }
    }
  }
}

}  // namespace

void Harness::compare_substream(size_t index) {
  if (index >= model_.substreams.size()) {
    fail("substream " + std::to_string(index) + " that the model does not expect");
    return;
  }
  const cabac::SubstreamResult& expected = model_.substreams[index];
  const SubstreamSeen& seen = seen_[index];
  count_rare_contexts(expected, &cover_);
  if (seen.end_slice != expected.end_slice) {
    fail("substream " + std::to_string(index) + " end_slice " + std::to_string(seen.end_slice) +
         ", expected " + std::to_string(expected.end_slice));
  }
  if (expected.aborted) return;
  if (seen.bytes != expected.bytes) {
    size_t at = 0;
    while (at < seen.bytes.size() && at < expected.bytes.size() &&
           seen.bytes[at] == expected.bytes[at]) {
      ++at;
    }
    char text[200];
    std::snprintf(text, sizeof text,
                  "substream %zu (slice %d%s): %zu bytes, expected %zu; first difference at "
                  "byte %zu: %02x, expected %02x",
                  index, expected.slice_index, expected.error ? ", cut by an error" : "",
                  seen.bytes.size(), expected.bytes.size(), at,
                  at < seen.bytes.size() ? seen.bytes[at] : 0,
                  at < expected.bytes.size() ? expected.bytes[at] : 0);
    std::string tail;
    if (seen.bytes.size() <= 16 && expected.bytes.size() <= 16) {
      tail = "; bytes";
      for (uint8_t byte : seen.bytes) tail += " " + hex(byte).substr(2);
      tail += ", expected";
      for (uint8_t byte : expected.bytes) tail += " " + hex(byte).substr(2);
    }
    fail(text + locate(expected, seen.bytes) + tail);
    if (options_.verbose) describe_around(expected, seen.bytes);
  } else if (options_.verbose) {
    std::printf("substream %zu: %zu bytes match\n", index, seen.bytes.size());
  }
}

const cabac::ContextTable& Harness::table_for(uint64_t version) {
  const auto found = tables_.find(version);
  if (found != tables_.end()) return found->second;
  throw TestFailure("no table known for version " + std::to_string(version));
}

// The version of a result says which load it used. Loads that no table_init request made are
// snapshots, taken in CTU order, and a snapshot that lands before the previous one was applied
// replaces it, so a load may stand for several snapshots. Such a load takes the earliest
// snapshot that reproduces the result.
void Harness::compare_result(const cabac::EstimateParser::Request& request, uint32_t bits,
                             int version, bool error, int tag) {
  const size_t index = results_compared_++;
  const uint64_t absolute = version_ + uint64_t((version - int(version_ & 255)) & 255);
  const bool loads = request.table.init && !request.error && error == request.error;
  if (loads && absolute <= version_) {
    fail("result " + std::to_string(index) + " of a table_init request kept version " +
         std::to_string(version));
  }
  const uint64_t last_snapshot = loads ? absolute - 1 : absolute;
  const bool after_snapshot = last_snapshot > version_ && !loads;
  if (last_snapshot > version_) {
    const size_t needed = snapshots_used_ + size_t(last_snapshot - version_);
    if (needed > model_.snapshots.size()) {
      fail("result " + std::to_string(index) + " version " + std::to_string(version) +
           " with no snapshot left to account for it");
      for (uint64_t v = version_ + 1; v <= last_snapshot; ++v) tables_[v] = cabac::init_table(0, 26);
    } else {
      size_t chosen = needed;
      const bool checkable = !loads && !request.error && !error;
      if (checkable) {
        for (size_t j = needed; j <= model_.snapshots.size(); ++j) {
          const cabac::ContextTable& table = model_.snapshots[j - 1];
          const uint64_t cost =
              request.syntax
                  ? cabac::syntax_cost(cabac::EstSyntaxRecord::unpack(request.records.front()), table)
                  : cabac::residual_cost(request, table);
          if (cost == bits) {
            chosen = j;
            break;
          }
        }
      }
      size_t next = snapshots_used_;
      for (uint64_t v = version_ + 1; v < last_snapshot; ++v) tables_[v] = model_.snapshots[next++];
      tables_[last_snapshot] = model_.snapshots[chosen - 1];
      snapshots_used_ = chosen;
    }
  }
  if (loads) tables_[absolute] = cabac::init_table(request.table.init_type, request.table.qp);
  if (absolute < version_) {
    fail("result " + std::to_string(index) + " version " + std::to_string(version) +
         " goes back from " + std::to_string(version_ & 255));
  }
  version_ = absolute > version_ ? absolute : version_;

  if (tag != request.tag) {
    fail("result " + std::to_string(index) + " tag " + std::to_string(tag) + ", expected " +
         std::to_string(request.tag));
  }
  if (error != request.error) {
    fail("result " + std::to_string(index) + " (tag " + std::to_string(request.tag) +
         (request.syntax ? ", syntax" : ", residual") + ") error " + std::to_string(error) +
         ", expected " + std::to_string(request.error));
    return;
  }
  if (request.error) {
    ++cover_["estimate error"];
  } else if (request.syntax) {
    ++cover_["estimate syntax"];
  } else {
    const cabac::EstGroupRecord head = cabac::EstGroupRecord::unpack(request.records.front());
    ++cover_["estimate residual " + std::to_string(1 << head.header.log2_trafo_size) +
             (head.header.c_idx ? " chroma" : " luma")];
  }
  if (loads) ++cover_["estimate table initialization"];
  if (after_snapshot) ++cover_["estimate after a snapshot load"];
  uint64_t expected = 0;
  if (!request.error) {
    const cabac::ContextTable& table = table_for(absolute);
    if (request.syntax) {
      expected = cabac::syntax_cost(cabac::EstSyntaxRecord::unpack(request.records.front()), table);
    } else {
      expected = cabac::residual_cost(request, table);
    }
  }
  if (bits != expected) {
    fail("result " + std::to_string(index) + " (tag " + std::to_string(request.tag) +
         (request.syntax ? ", syntax" : ", residual") + ", version " + std::to_string(version) +
         ") bits " + std::to_string(bits) + ", expected " + std::to_string(expected));
  }
}

void Harness::write_output(const std::string& path) {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) throw TestFailure("cannot write " + path);
  std::fprintf(file, "# substreams of the design\n");
  for (size_t i = 0; i < seen_.size(); ++i) {
    const bool error = i < reports_.size() && reports_[i].error;
    std::fprintf(file, "s %d %d ", seen_[i].end_slice ? 1 : 0, error ? 1 : 0);
    for (uint8_t byte : seen_[i].bytes) std::fprintf(file, "%02x", byte);
    std::fprintf(file, "\n");
  }
  std::fclose(file);
}

void Harness::check_counters(bool with_bins) {
  const uint32_t ctus = read(reg::kCtuCount);
  const uint32_t bins = read(reg::kBinCount);
  const uint32_t bytes = read(reg::kByteCount);
  const uint32_t substreams = read(reg::kSubstreamCount);
  const uint32_t estimates = read(reg::kEstimateCount);
  auto expect = [&](const char* name, uint32_t seen, uint64_t want) {
    if (seen != uint32_t(want)) {
      fail(std::string(name) + " reads " + std::to_string(seen) + ", expected " +
           std::to_string(uint32_t(want)));
    }
  };
  expect("CTU_COUNT", ctus, model_.ctus - ctus_base_ + ctus_late_);
  for (const std::string& name : counter_clear_covers_) ++cover_[name];
  counter_clear_covers_.clear();
  if (with_bins) expect("BIN_COUNT", bins, model_.bins.total() - bins_base_);
  expect("BYTE_COUNT", bytes, bytes_seen - counter_base_bytes);
  expect("SUBSTREAM_COUNT", substreams, reports_.size() - substreams_base_);
  expect("ESTIMATE_COUNT", estimates, results_compared_ - results_base_);
}

void Harness::check_errors() {
  const uint32_t irq = read(reg::kIrqStatus);
  const uint32_t info = read(reg::kErrorInfo);
  const bool set = irq & reg::kIrqError;
  const size_t first = errors_at_clear_;
  const size_t sure = first + errors_racing_;
  const size_t raised = model_.errors.size();
  for (const std::string& name : error_clear_covers_) ++cover_[name];
  error_clear_covers_.clear();
  const bool must = raised > sure;
  const bool may = raised > first;
  if (set != must && !(may && set)) {
    fail(std::string("IRQ_STATUS.ERROR is ") + (set ? "set" : "clear") +
         (may ? ", the model raised " : ", the model raised no error") +
         (may ? cabac::error_name(model_.errors[first].kind) : "") + "; ERROR_INFO " + hex(info));
    return;
  }
  if (!set) {
    if (info != 0) fail("ERROR_INFO reads " + hex(info) + " with IRQ_STATUS.ERROR clear");
    return;
  }

  // with an abort racing the clear, ERROR_INFO may hold it or the first error after it
  const size_t last = std::min(sure, raised - 1);
  for (size_t i = first; i <= last; ++i) {
    const cabac::ErrorEvent& event = model_.errors[i];
    if (info == (uint32_t(event.kind) | (uint32_t(event.ctb_x) << 4) | (uint32_t(event.ctb_y) << 16))) {
      return;
    }
  }
  const cabac::ErrorEvent& event = model_.errors[first];
  check_error_info(event.kind, event.ctb_x, event.ctb_y);
}

void Harness::check_error_info(int kind, int ctb_x, int ctb_y) {
  const uint32_t info = read(reg::kErrorInfo);
  const uint32_t want = uint32_t(kind) | (uint32_t(ctb_x) << 4) | (uint32_t(ctb_y) << 16);
  if (info != want) {
    fail("ERROR_INFO reads " + hex(info) + ", expected " + hex(want) + " (" +
         cabac::error_name(kind) + " at " + std::to_string(ctb_x) + "," +
         std::to_string(ctb_y) + ")");
  }
}
