#include "tests.h"

#include <cstdio>

#include "registers.h"

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

struct RegisterInfo {
  uint32_t address;
  const char* name;
  bool writable;
  uint32_t reset;
  uint32_t mask;
};

// every mapped register but PUSH
const RegisterInfo kRegisters[] = {
    {reg::kId, "ID", false, reg::kIdValue, 0},
    {reg::kVersion, "VERSION", false, reg::kVersionValue, 0},
    {reg::kCtrl, "CTRL", true, 0, 0x1},
    {reg::kStatus, "STATUS", false, reg::kStatusReset, 0},
    {reg::kIrqStatus, "IRQ_STATUS", true, 0, 0},
    {reg::kIrqEnable, "IRQ_ENABLE", true, 0, 0xF},
    {reg::kQueueWatermark, "QUEUE_WATERMARK", true, 2, 0xF},
    {reg::kDebug, "DEBUG", true, 0, 0x1},
    {reg::kOpC0, "OP_C0", true, 0xF, 0xF},
    {reg::kOpC6, "OP_C6", true, 0xF, 0xF},
    {reg::kOpC10, "OP_C10", true, 0xF, 0xF},
    {reg::kPerfCtus, "PERF_CTUS", false, 0, 0},
    {reg::kPerfBusy, "PERF_BUSY", false, 0, 0},
    {reg::kRefBaseLo, "REF_BASE_LO", true, 0, 0xFFFFFFFF},
    {reg::kRefBaseHi, "REF_BASE_HI", true, 0, 0xFF},
    {reg::kCurBaseLo, "CUR_BASE_LO", true, 0, 0xFFFFFFFF},
    {reg::kCurBaseHi, "CUR_BASE_HI", true, 0, 0xFF},
    {reg::kPitch, "PITCH", true, 0, 0xFFFFFFFF},
    {reg::kPicSize, "PIC_SIZE", true, 0, 0x3FFF3FFF},
    {reg::kCtuPos, "CTU_POS", true, 0, 0x007F007F},
    {reg::kCtuTag, "CTU_TAG", true, 0, 0xFFFF},
    {reg::kLambda, "LAMBDA", true, 0, 0xFFFFFF},
    {reg::kMvp, "MVP", true, 0, 0xFFFFFFFF},
    {reg::kMode, "MODE", true, 0, 0x0007FF3F},
};

const uint32_t kUnmapped[] = {0x02C, 0x038, 0x03C, 0x058, 0x05C, 0x078, 0x07C, 0x080,
                              0x0FC, 0x100, 0x400, 0x800, 0x840, 0x868, 0xC70, 0xFFC};

void expect_register(Harness& h, uint32_t address, uint32_t want, const std::string& what) {
  const uint32_t seen = h.read(address);
  if (seen != want) {
    h.fail(what + ": register " + hex(address) + " reads " + hex(seen) + ", expected " +
           hex(want));
  }
}

void expect_irq(Harness& h, bool want, const std::string& what) {
  h.run(3);
  if (bool(h.dut().irq) != want) h.fail(what + ": irq is " + std::to_string(h.dut().irq));
}

uint32_t queue_free(uint32_t status) { return (status >> reg::kQueueFreeShift) & 0xF; }

void wait_quiesced(Harness& h) {
  h.drain();
  h.wait_status(reg::kIdle | reg::kQueueEmpty, reg::kIdle | reg::kQueueEmpty);
  expect_register(h, reg::kStatus, reg::kStatusReset, "quiesced");
}

DescriptorSpec small_spec(Harness& h, int index) {
  DescriptorSpec spec = h.default_spec(index % 3, (index / 3) % 2);
  return spec;
}

}  // namespace

void test_run(Harness& h) {
  const Options& options = h.options();
  std::vector<DescriptorSpec> specs =
      options.case_file.empty() ? h.parse_ctus(options.ctus) : h.parse_case(options.case_file);
  for (const auto& text : options.errors) h.add_error(text);

  for (const auto& spec : specs) h.push(spec);
  if (h.dry()) return;
  wait_quiesced(h);

  // counters and sticky events of the run
  expect_register(h, reg::kPerfCtus, uint32_t(h.results()), "after the run");
  uint32_t events = 0;
  if (h.results()) events |= reg::kCtuDone | reg::kQueueLow;
  if (h.scoreboard().flagged || h.scoreboard().bad_seen) events |= reg::kCtuError;
  expect_register(h, reg::kIrqStatus, events, "after the run");
}

void test_regs_reset(Harness& h) {
  for (const auto& info : kRegisters) {
    expect_register(h, info.address, info.reset, std::string("reset value of ") + info.name);
  }
  expect_register(h, reg::kPush, 0, "PUSH reads zero");
  expect_register(h, reg::kStatus, reg::kStatusReset, "PUSH read pushes nothing");
  h.check(!h.dut().irq, "irq high after reset");
}

void test_regs_access(Harness& h) {
  // masks, reserved bits and byte strobes
  for (const auto& info : kRegisters) {
    if (!info.writable || info.address == reg::kIrqStatus) continue;
    const std::string name = info.name;
    h.write(info.address, 0xFFFFFFFF);
    expect_register(h, info.address, info.mask, name + " all ones");
    h.write(info.address, 0);
    expect_register(h, info.address, 0, name + " zero");
    h.write(info.address, 0xA5C3E1F7);
    expect_register(h, info.address, 0xA5C3E1F7 & info.mask, name + " pattern");
    h.write(info.address, 0x11223344, 0x5);
    expect_register(h, info.address, 0xA522E144 & info.mask, name + " strobes 0101");
    h.write(info.address, 0x55667788, 0xA);
    expect_register(h, info.address, 0x55227744 & info.mask, name + " strobes 1010");
    h.write(info.address, 0, 0);
    expect_register(h, info.address, 0x55227744 & info.mask, name + " no strobes");
    h.write(info.address, info.reset);
  }
  h.write(reg::kIrqStatus, 0xFFFFFFFF);
  expect_register(h, reg::kIrqStatus, 0, "IRQ_STATUS after writing ones");

  // address bits 1:0 are ignored
  h.write(reg::kLambda | 3, 0x00123456);
  expect_register(h, reg::kLambda | 1, 0x00123456, "LAMBDA through an unaligned address");

  // unmapped addresses answer PSLVERR and change nothing
  for (uint32_t address : kUnmapped) {
    ApbRequest read_request;
    read_request.address = address;
    h.check(h.access(read_request).slverr, "no PSLVERR on a read of unmapped " + hex(address));
    h.write_checked(address, 0xFFFFFFFF, true);
  }

  // read-only registers answer PSLVERR on writes and keep their values
  for (const auto& info : kRegisters) {
    if (info.writable) continue;
    h.write_checked(info.address, ~info.reset, true);
  }
  for (const auto& info : kRegisters) {
    const uint32_t want = info.address == reg::kLambda ? 0x00123456 : info.reset;
    expect_register(h, info.address, want, std::string("after refused writes, ") + info.name);
  }
  h.check(!h.dut().irq, "irq high after register accesses");
}

void test_irq_counters(Harness& h) {
  h.write(reg::kIrqEnable, 0xF);
  h.write(reg::kQueueWatermark, 2);

  DescriptorSpec good = small_spec(h, 0);
  DescriptorSpec bad = small_spec(h, 1);
  bad.cap = 0;
  DescriptorSpec second = small_spec(h, 1);
  h.push(good);
  h.push(bad);
  h.push(second);
  wait_quiesced(h);

  const uint32_t events = reg::kCtuDone | reg::kCtuError | reg::kQueueLow;
  expect_register(h, reg::kIrqStatus, events, "after a bad descriptor");
  expect_irq(h, true, "status and enable set");
  h.write(reg::kIrqStatus, reg::kCtuDone);
  expect_register(h, reg::kIrqStatus, events & ~reg::kCtuDone, "CTU_DONE cleared alone");
  expect_irq(h, true, "two events left");
  h.write(reg::kIrqStatus, events);
  expect_register(h, reg::kIrqStatus, 0, "every event cleared");
  expect_irq(h, false, "status clear");

  // counters
  expect_register(h, reg::kPerfCtus, 3, "PERF_CTUS");
  const uint32_t busy = h.read(reg::kPerfBusy);
  h.check(busy > 0 && busy < h.now(), "PERF_BUSY reads " + std::to_string(busy));
  h.write(reg::kCtrl, reg::kPerfClear);
  expect_register(h, reg::kCtrl, 0, "PERF_CLEAR reads zero");
  expect_register(h, reg::kPerfCtus, 0, "PERF_CTUS cleared");
  expect_register(h, reg::kPerfBusy, 0, "PERF_BUSY cleared while idle");

  // the enable masks the pin, not the status
  h.write(reg::kIrqEnable, reg::kCtuDone);
  h.write(reg::kQueueWatermark, 0);
  h.push(small_spec(h, 2));
  wait_quiesced(h);
  expect_register(h, reg::kIrqStatus, reg::kCtuDone, "watermark 0 never reports QUEUE_LOW");
  expect_irq(h, true, "CTU_DONE enabled");
  h.write(reg::kIrqEnable, reg::kCtuError);
  expect_irq(h, false, "CTU_DONE masked");
  expect_register(h, reg::kIrqStatus, reg::kCtuDone, "masking keeps the status");
  h.write(reg::kIrqStatus, reg::kCtuDone);

  h.write(reg::kQueueWatermark, 8);
  h.push(small_spec(h, 3));
  wait_quiesced(h);
  expect_register(h, reg::kIrqStatus, reg::kCtuDone | reg::kQueueLow, "watermark 8");
  expect_register(h, reg::kPerfCtus, 2, "PERF_CTUS after the clear");
}

void test_queue_full(Harness& h) {
  h.write(reg::kCtrl, reg::kStop);
  for (int k = 0; k < reg::kQueueDepth; ++k) {
    h.push(small_spec(h, k), PushMode::kNoWait);
    const uint32_t status = h.status();
    const uint32_t free_entries = uint32_t(reg::kQueueDepth - 1 - k);
    h.check(queue_free(status) == free_entries && (status & reg::kIdle) &&
                !(status & reg::kQueueEmpty) && bool(status & reg::kQueueFull) == (free_entries == 0),
            "STATUS " + hex(status) + " after " + std::to_string(k + 1) + " pushes under STOP");
  }
  h.quiet(2000);

  h.push(small_spec(h, 8), PushMode::kRefused);
  expect_register(h, reg::kIrqStatus, reg::kOverflow, "push into a full queue");
  const uint32_t status = h.status();
  h.check(queue_free(status) == 0 && (status & reg::kQueueFull),
          "STATUS " + hex(status) + " after a refused push");

  h.write(reg::kCtrl, 0);
  wait_quiesced(h);
  h.check(h.results() == reg::kQueueDepth, "expected 8 CTUs, " + std::to_string(h.results()) +
                                               " streamed");
  h.quiet(1000);
}

void test_shadow(Harness& h) {
  h.write(reg::kOpC6, 0x6);
  h.write(reg::kOpC10, 0xF);

  DescriptorSpec a = h.default_spec(0, 0);
  a.size_sel = 2;
  a.nostop = true;
  a.lambda = 0x8000;
  a.mvp_x = 6;
  a.mvp_y = -10;
  DescriptorSpec b = h.default_spec(1, 0);
  b.size_sel = 2;
  b.nostop = true;
  b.half_quarter = true;
  b.lambda = 0x30000;
  h.push(a);
  h.push(b);

  // rewritten while a and b are queued or searched
  h.write(reg::kOpC6, 0x1);
  DescriptorSpec c = h.default_spec(2, 0);
  c.size_sel = 2;
  h.push(c);
  h.write(reg::kOpC6, 0x3);
  h.write(reg::kOpC10, 0xE);

  DescriptorSpec d = h.default_spec(0, 1);
  d.size_sel = 2;
  d.satd = true;
  d.mvp_x = -17;
  DescriptorSpec e = h.default_spec(1, 1);
  e.size_sel = 3;
  e.lambda = 0x1000;
  DescriptorSpec f = h.default_spec(2, 1);
  f.size_sel = 1;
  f.nostop = true;
  f.cap = 40;
  h.push(d);
  h.push(e);
  h.push(f);

  // every register a descriptor copies, rewritten with values no pushed CTU used
  const uint32_t garbage[][2] = {
      {reg::kOpC0, 0x1},        {reg::kOpC6, 0x8},         {reg::kOpC10, 0x0},
      {reg::kDebug, 0x0},       {reg::kLambda, 0xFFFFFF},  {reg::kMvp, 0x7FFF8000},
      {reg::kMode, 0x0007F0F0}, {reg::kCtuPos, 0x007F007F}, {reg::kCtuTag, 0xBEEF},
      {reg::kPicSize, 0x00080008}, {reg::kPitch, 0x20},    {reg::kRefBaseLo, 0x40},
      {reg::kRefBaseHi, 0x1},   {reg::kCurBaseLo, 0x80},   {reg::kCurBaseHi, 0x2}};
  for (const auto& pair : garbage) h.write(pair[0], pair[1]);
  h.run(h.random()() % 3000);
  h.write(reg::kDebug, 0x1);
  wait_quiesced(h);
}

void test_quiesce(Harness& h) {
  for (int k = 0; k < reg::kQueueDepth; ++k) h.push(small_spec(h, k), PushMode::kNoWait);

  // stop once the first ctu has started to stream
  const uint64_t start = h.now();
  while (h.monitor().beats == 0) {
    if (h.now() - start > 400000) throw TestFailure("watchdog: no result before STOP");
    h.cycle();
  }
  h.write(reg::kCtrl, reg::kStop);
  h.wait_status(reg::kIdle, reg::kIdle);
  const uint32_t status = h.status();
  const int remaining = h.pushed() - h.results();
  h.check(remaining > 0, "every descriptor had left the queue before STOP took effect");
  h.check(queue_free(status) == uint32_t(reg::kQueueDepth - remaining) &&
              bool(status & reg::kQueueEmpty) == (remaining == 0),
          "STATUS " + hex(status) + " with " + std::to_string(remaining) + " descriptors held");
  h.check(!h.monitor().in_ctu(), "IDLE high inside a CTU");
  h.quiet(3000);

  h.write(reg::kCtrl, 0);
  wait_quiesced(h);

  // stopped descriptors are lost in a reset
  h.write(reg::kCtrl, reg::kStop);
  h.push(small_spec(h, 0));
  h.push(small_spec(h, 1));
  h.wait_status(reg::kIdle, reg::kIdle);
  h.assert_reset();
  h.run(5);
  h.release_reset();
  h.run(4);
  expect_register(h, reg::kStatus, reg::kStatusReset, "reset with descriptors queued");
  expect_register(h, reg::kCtrl, 0, "STOP after reset");
  h.quiet(2000);
  h.push(small_spec(h, 1));
  h.push(small_spec(h, 2));
  wait_quiesced(h);
}

// Held descriptors leave the queue in a run once STOP clears, and pushes follow back to back
// from zero to five cycles after the clear, so some complete in a cycle with a pop. Invalid
// descriptors take no fetch and leave at the queue's own pace, and half the rounds lead with a
// valid CTU.
void test_push_pop(Harness& h) {
  if (h.options().apb_gap != 0) throw TestFailure("push_pop needs --apb-gap 0");
  DescriptorSpec valid = h.default_spec(0, 0);
  valid.tag = 0x5A5A;
  DescriptorSpec invalid = valid;
  invalid.cap = 0;

  for (int round = 0; round < 12; ++round) {
    h.write(reg::kCtrl, reg::kStop);
    if (round >= 6) h.push(valid, PushMode::kNoWait);
    for (int k = 0; k < 4; ++k) h.push(invalid, PushMode::kNoWait);
    h.write(reg::kCtrl, 0);
    h.run(uint64_t(round % 6));
    for (int k = 0; k < 6; ++k) h.push(invalid);

    // free entries exact once the queue is held again
    h.write(reg::kCtrl, reg::kStop);
    h.wait_status(reg::kIdle, reg::kIdle);
    const uint32_t status = h.status();
    const int remaining = h.pushed() - h.results();
    h.check(queue_free(status) == uint32_t(reg::kQueueDepth - remaining) &&
                bool(status & reg::kQueueEmpty) == (remaining == 0),
            "round " + std::to_string(round) + ": STATUS " + hex(status) + " with " +
                std::to_string(remaining) + " descriptors held");
    h.write(reg::kCtrl, 0);
    wait_quiesced(h);
  }
}

void test_reset_traffic(Harness& h) {
  const int columns = (h.pictures(h.default_spec(0, 0).bitdepth).width + 63) / 64;

  // reset with bursts outstanding
  for (int x = 0; x < 4 && x < columns; ++x) h.push(h.default_spec(x, 0));
  uint64_t start = h.now();
  while (h.memory().outstanding() < 3) {
    if (h.now() - start > 100000) throw TestFailure("watchdog: no burst traffic to reset into");
    h.cycle();
  }
  const int outstanding = h.memory().outstanding();
  h.assert_reset();
  h.run(6);
  ApbRequest id;
  id.address = reg::kId;
  h.release_reset(&id);
  while (!h.apb().done()) h.cycle();
  const ApbResponse& first = h.apb().response();
  std::printf("reset with %d bursts outstanding, first access waited %d cycles\n", outstanding,
              first.wait_cycles);
  h.check(first.data == reg::kIdValue && !first.slverr && first.wait_cycles == 2,
          "first access after reset read " + hex(first.data) + " with " +
              std::to_string(first.wait_cycles) + " wait cycles");
  expect_register(h, reg::kStatus, reg::kStatusReset, "after a reset in traffic");
  expect_register(h, reg::kIrqStatus, 0, "after a reset in traffic");
  expect_register(h, reg::kPerfCtus, 0, "after a reset in traffic");
  h.quiet(1000);

  // reset inside a streamed ctu
  ResultConfig slow = h.options().result;
  slow.ready_percent = 30;
  h.monitor().set_config(slow);
  const int results_before = h.results();
  for (int x = 0; x < 3 && x < columns; ++x) h.push(h.default_spec(x, 1));
  start = h.now();
  int streaming_x = -1;
  while (streaming_x < 0) {
    if (h.now() - start > 400000) throw TestFailure("watchdog: no CTU streamed to reset into");
    h.cycle();
    if (h.monitor().in_ctu()) streaming_x = h.results() - results_before;
  }
  std::printf("reset inside the stream of ctu (%d,1)\n", streaming_x);
  h.assert_reset();
  h.run(3);
  ApbRequest lambda;
  lambda.write = true;
  lambda.address = reg::kLambda;
  lambda.data = 0x00ABCDEF;
  h.release_reset(&lambda);
  while (!h.apb().done()) h.cycle();
  std::printf("first access waited %d cycles\n", h.apb().response().wait_cycles);
  h.check(!h.apb().response().slverr && h.apb().response().wait_cycles == 2,
          "first write after reset waited " + std::to_string(h.apb().response().wait_cycles) +
              " cycles");
  expect_register(h, reg::kLambda, 0x00ABCDEF, "first write after reset");
  expect_register(h, reg::kStatus, reg::kStatusReset, "after a reset inside a CTU");
  h.quiet(1000);

  // clean run, starting next to the ctu whose window was held
  h.monitor().set_config(h.options().result);
  for (int x = streaming_x + 1; x < streaming_x + 4 && x < columns; ++x) {
    h.push(h.default_spec(x, 1));
  }
  h.push(h.default_spec(0, 0));
  wait_quiesced(h);
}

void test_op_points(Harness& h) {
  const PictureSet& set = h.pictures(h.default_spec(0, 0).bitdepth);
  const int columns = (set.width + 63) / 64;
  const int rows = (set.height + 63) / 64;
  int position = 0;
  auto next = [&](int size_sel, bool nostop) {
    DescriptorSpec spec = h.default_spec(position % columns, (position / columns) % rows);
    ++position;
    spec.size_sel = size_sel;
    spec.nostop = nostop;
    return spec;
  };

  h.write(reg::kOpC0, 0xC);
  h.write(reg::kOpC6, 0x6);
  h.write(reg::kOpC10, 0xF);

  // the first CTU searches long enough for the second to be fetched behind it
  DescriptorSpec first = next(3, true);
  first.cap = 240;
  h.push(first);
  for (int k = 1; k < 6; ++k) h.push(next(1 + k % 3, k % 2));

  // Two CTUs are in search once the memory stays quiet before any result, because the third
  // waits for the first to stream out before its fetch.
  const uint64_t start = h.now();
  uint64_t bursts = h.memory().bursts_accepted;
  uint64_t quiet_since = h.now();
  while (bursts == 0 || h.now() - quiet_since < 300) {
    h.cycle();
    if (h.monitor().beats) throw TestFailure("a CTU streamed before the memory went quiet");
    if (h.now() - start > 400000) throw TestFailure("watchdog: the memory never went quiet");
    if (h.memory().bursts_accepted != bursts || h.memory().outstanding()) {
      bursts = h.memory().bursts_accepted;
      quiet_since = h.now();
    }
  }
  const uint32_t status = h.status();
  std::printf("two CTUs in search at cycle %llu, STATUS %s\n",
              static_cast<unsigned long long>(h.now()), hex(status).c_str());
  h.check(!(status & reg::kIdle) && !(status & reg::kQueueEmpty),
          "STATUS " + hex(status) + " with two CTUs in search and descriptors queued");

  // rewritten with two in search and others queued
  h.write(reg::kOpC0, 0x5);
  h.write(reg::kOpC6, 0xA);
  h.write(reg::kOpC10, 0x3);
  h.write(reg::kDebug, h.read(reg::kDebug) ^ 1);
  for (int k = 0; k < 4; ++k) h.push(next(1 + k % 3, k == 1));

  // rewritten while the first CTUs stream out
  while (h.monitor().beats == 0) {
    if (h.now() - start > 800000) throw TestFailure("watchdog: no CTU streamed");
    h.cycle();
  }
  h.write(reg::kOpC0, 0x9);
  h.write(reg::kOpC6, 0xE);
  h.write(reg::kOpC10, 0xF);
  h.write(reg::kDebug, h.read(reg::kDebug) ^ 1);
  for (int k = 0; k < 3; ++k) h.push(next(3 - k, k == 2));

  // one operating point with a single size makes the push invalid
  h.write(reg::kOpC6, 0x8);
  h.push(next(2, false));
  h.write(reg::kOpC0, 0x0);
  h.write(reg::kOpC6, 0x0);
  h.write(reg::kOpC10, 0x1);
  h.write(reg::kDebug, h.read(reg::kDebug) ^ 1);
  wait_quiesced(h);
  h.check(h.results() == h.pushed(), "not every push streamed out");
}
