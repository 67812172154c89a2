#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "cabac_harness.h"

using namespace cabac;

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void expect_register(Harness& h, uint32_t address, uint32_t want, const std::string& name) {
  const uint32_t seen = h.read(address);
  if (seen != want) h.fail(name + " reads " + hex(seen) + ", expected " + hex(want));
}

// a slice of the given type and CTB size, with sizes drawn around the options
SliceRecord slice_for(Harness& h, int type, int log2_ctb, int width, int height) {
  Generator& g = h.generator();
  if (type < 0) type = g.range(0, 2);
  if (log2_ctb == 0) log2_ctb = g.range(4, 6);
  if (width == 0) width = g.range(16, 320);
  if (height == 0) height = g.range(16, 200);
  return g.random_slice(type, log2_ctb, width, height);
}

// a picture size, with MinCbSizeY lowered until both dimensions are multiples of it
void fit(SliceRecord* s, int width, int height) {
  s->pic_width = width;
  s->pic_height = height;
  while (width % (1 << s->log2_min_cb_size) || height % (1 << s->log2_min_cb_size)) {
    --s->log2_min_cb_size;
  }
  if (s->log2_min_tb_size >= s->log2_min_cb_size) s->log2_min_tb_size = s->log2_min_cb_size - 1;
  if (s->log2_max_tb_size < s->log2_min_tb_size) s->log2_max_tb_size = s->log2_min_tb_size;
}

// every stream ends idle, with the counters that the model predicts
void end_checks(Harness& h) {
  h.drain();
  const uint32_t status = h.read(reg::kStatus);
  if (!(status & reg::kIdle)) h.fail("STATUS " + hex(status) + " is not idle after the drain");
  h.check_counters();
  h.check_errors();
}

LayoutSpec random_layout(Harness& h, const SliceRecord& s) {
  Generator& g = h.generator();
  LayoutSpec layout;
  const int ctbs = s.width_in_ctbs() * s.height_in_ctbs();
  switch (g.range(0, 5)) {
    case 1: layout.layout = Layout::kWpp; break;
    case 2:
      if (s.width_in_ctbs() >= 2 || s.height_in_ctbs() >= 2) {
        layout.layout = Layout::kTiles;
        layout.tile_columns = std::min(s.width_in_ctbs(), g.range(1, 3));
        layout.tile_rows = std::min(s.height_in_ctbs(), g.range(1, 3));
      }
      break;
    case 3:
      if (ctbs >= 2) {
        layout.layout = Layout::kDependent;
        layout.split_at = g.range(1, ctbs - 1);
      }
      break;
    case 4:
      if (ctbs >= 2) {
        layout.layout = Layout::kTwoSlices;
        layout.split_at = g.range(1, ctbs - 1);
      }
      break;
    default: break;
  }
  layout.snapshot_every = g.percent(30);
  return layout;
}

Knobs random_knobs(Harness& h) {
  Generator& g = h.generator();
  Knobs k;
  k.split_percent = g.range(20, 80);
  k.skip_percent = g.range(0, 60);
  k.intra_percent = g.range(0, 60);
  k.pcm_percent = g.percent(30) ? g.range(5, 40) : 0;
  k.cbf_percent = g.range(30, 90);
  k.density_percent = g.range(10, 90);
  k.large_percent = g.range(0, 10);
  k.escape_percent = g.range(0, 40);
  return k;
}

// random residual and syntax requests, every TU size and component
std::vector<Word> random_requests(Harness& h, int count, int init_percent) {
  Generator& g = h.generator();
  std::vector<Word> out;
  Knobs knobs;
  knobs.large_percent = 3;
  for (int i = 0; i < count; ++i) {
    const int tag = i & 255;
    const bool init = g.percent(init_percent);
    if (g.percent(25)) {
      out.push_back(g.syntax_request(tag, init));
    } else {
      const int c_idx = g.range(0, 2);
      const int log2 = c_idx ? g.range(2, 4) : g.range(2, 5);
      knobs.density_percent = g.range(5, 90);
      const std::vector<Word> request = g.residual_request(tag, log2, c_idx, init, knobs);
      out.insert(out.end(), request.begin(), request.end());
    }
  }
  return out;
}

// tests

void test_regs(Harness& h) {
  expect_register(h, reg::kId, reg::kIdValue, "ID");
  expect_register(h, reg::kVersion, reg::kVersionValue, "VERSION");
  expect_register(h, reg::kControl, 0x3, "CONTROL");
  expect_register(h, reg::kStatus, reg::kIdle, "STATUS");
  expect_register(h, reg::kErrorInfo, 0, "ERROR_INFO");
  expect_register(h, reg::kIrqStatus, 0, "IRQ_STATUS");
  expect_register(h, reg::kIrqEnable, 0, "IRQ_ENABLE");
  for (uint32_t address = reg::kCtuCount; address <= reg::kEstimateCount; address += 4) {
    expect_register(h, address, 0, "counter " + hex(address));
  }
  expect_register(h, reg::kId | 3, reg::kIdValue, "ID through byte address 3");

  // read-write fields and strobes
  h.write(reg::kIrqEnable, 0xFFFFFFFF);
  expect_register(h, reg::kIrqEnable, 0x7, "IRQ_ENABLE after all ones");
  h.write(reg::kIrqEnable, 0x0, 0x0);
  expect_register(h, reg::kIrqEnable, 0x7, "IRQ_ENABLE after a write with no strobe");
  h.write(reg::kIrqEnable, 0x2, 0x1);
  expect_register(h, reg::kIrqEnable, 0x2, "IRQ_ENABLE after a byte-0 write");
  h.write(reg::kIrqEnable, 0x0);
  h.write(reg::kControl, 0x1);
  expect_register(h, reg::kControl, 0x1, "CONTROL with the estimator off");
  h.write(reg::kControl, 0x3);

  // PSLVERR cases change nothing
  const uint32_t unmapped[] = {0x01C, 0x038, 0x03C, 0x040, 0x100, 0x400, 0x800, 0xFFC};
  for (uint32_t address : unmapped) {
    h.check(h.raw(false, address).slverr, "no PSLVERR on a read of unmapped " + hex(address));
    h.check(h.raw(true, address, 0xFFFFFFFF).slverr,
            "no PSLVERR on a write to unmapped " + hex(address));
  }
  const uint32_t read_only[] = {reg::kId,       reg::kVersion,   reg::kStatus,
                                reg::kErrorInfo, reg::kCtuCount, reg::kBinCount,
                                reg::kByteCount, reg::kSubstreamCount, reg::kEstimateCount};
  for (uint32_t address : read_only) {
    h.check(h.raw(true, address, 0xFFFFFFFF).slverr,
            "no PSLVERR on a write to read-only " + hex(address));
  }
  h.check(h.raw(false, reg::kCounterClear).slverr, "no PSLVERR on a read of COUNTER_CLEAR");
  h.check(!h.raw(true, reg::kCounterClear, 1).slverr, "PSLVERR on a write of COUNTER_CLEAR");
  expect_register(h, reg::kId, reg::kIdValue, "ID after the refused writes");
  expect_register(h, reg::kControl, 0x3, "CONTROL after the refused writes");
  expect_register(h, reg::kIrqEnable, 0, "IRQ_ENABLE after the refused writes");
  expect_register(h, reg::kStatus, reg::kIdle, "STATUS after the refused writes");

  // an abort with nothing open sets the error and drops up to a slice record
  h.write(reg::kIrqEnable, reg::kIrqError);
  h.abort();
  h.run(4);
  expect_register(h, reg::kControl, 0x3, "CONTROL after an abort");
  expect_register(h, reg::kIrqStatus, reg::kIrqError, "IRQ_STATUS after an abort");
  h.check(h.dut().irq, "irq low with ERROR pending and enabled");
  h.check_error_info(kErrorAbort, 0, 0);
  const uint32_t status = h.read(reg::kStatus);
  h.check(status & reg::kDropping, "STATUS " + hex(status) + " not dropping after an abort");
  h.write(reg::kIrqStatus, reg::kIrqError);
  h.run(3);
  h.check(!h.dut().irq, "irq high after ERROR was cleared");
  expect_register(h, reg::kErrorInfo, 0, "ERROR_INFO after the clear");

  // a valid slice follows
  SliceRecord s = slice_for(h, kSliceI, 4, 48, 32);
  h.send(h.generator().picture(s, LayoutSpec(), Knobs()));
  end_checks(h);
  h.check(!(h.read(reg::kStatus) & reg::kDropping), "still dropping after a slice record");
}

void test_first_intra(Harness& h) {
  SliceRecord s = slice_for(h, kSliceI, 5, 128, 64);
  s.log2_min_cb_size = 3;
  s.log2_min_tb_size = 2;
  s.log2_max_tb_size = 5;
  s.sao_luma = s.sao_chroma = false;
  s.cu_qp_delta_enabled = false;
  s.transquant_bypass_enabled = false;
  s.pcm_enabled = false;
  s.transform_skip_enabled = false;
  s.sign_data_hiding = false;
  s.slice_qp = 30;
  fit(&s, 128, 64);
  Knobs k;
  k.nxn_percent = 0;
  k.random_ignored = false;
  k.escape_percent = 5;
  k.large_percent = 0;
  h.send(h.generator().picture(s, LayoutSpec(), k));
  end_checks(h);
  h.check(h.substreams_seen() == 1, "one substream expected");
}

void test_random(Harness& h) {
  const Options& o = h.options();
  for (int i = 0; i < o.slices; ++i) {
    SliceRecord s = slice_for(h, o.slice_type, o.log2_ctb, o.width, o.height);
    const LayoutSpec layout = random_layout(h, s);
    const std::vector<Word> records = h.generator().picture(s, layout, random_knobs(h));
    h.send(records);
    if (o.requests) h.request(random_requests(h, o.requests, 10));
  }
  end_checks(h);
}

void test_all_skip(Harness& h) {
  for (int type : {kSliceP, kSliceB, kSliceP}) {
    SliceRecord s = slice_for(h, type, h.generator().range(4, 6), 0, 0);
    fit(&s, 192, 64);
    Knobs k;
    k.skip_percent = 100;
    k.split_percent = 30;
    h.send(h.generator().picture(s, LayoutSpec(), k));
  }
  end_checks(h);
}

void test_max_levels(Harness& h) {
  for (int bypass = 0; bypass < 2; ++bypass) {
    SliceRecord s = slice_for(h, bypass ? kSliceB : kSliceI, 6, 64, 64);
    s.log2_max_tb_size = 5;
    s.sign_data_hiding = true;
    s.transquant_bypass_enabled = bypass;
    s.pcm_enabled = false;
    Knobs k;
    k.sixteen_max = true;
    k.split_percent = 20;
    k.skip_percent = 0;
    k.transquant_percent = 50;
    k.cbf_percent = 70;
    h.send(h.generator().picture(s, LayoutSpec(), k));
  }
  end_checks(h);
}

void test_pcm(Harness& h) {
  for (int depth : {8, 10}) {
    for (int size = 3; size <= 5; ++size) {
      SliceRecord s = slice_for(h, depth == 8 ? kSliceI : kSliceP, 5, 128, 64);
      s.bit_depth_luma = depth;
      s.bit_depth_chroma = depth;
      s.log2_min_cb_size = 3;
      s.log2_min_tb_size = 2;
      s.pcm_enabled = true;
      s.log2_min_pcm_cb_size = size;
      s.log2_max_pcm_cb_size = size;
      s.pcm_bit_depth_luma = size == 4 ? depth : h.generator().range(1, depth);
      s.pcm_bit_depth_chroma = size == 5 ? depth : h.generator().range(1, depth);
      Knobs k;
      k.pcm_percent = 70;
      k.intra_percent = 70;
      k.split_percent = size == 5 ? 0 : 40;
      h.send(h.generator().picture(s, LayoutSpec(), k));
    }
  }
  end_checks(h);
}

void test_wpp_narrow(Harness& h) {
  const int shapes[][3] = {{6, 64, 256}, {6, 128, 256}, {4, 16, 96}, {4, 32, 80}, {5, 64, 128}};
  for (const auto& shape : shapes) {
    SliceRecord s = slice_for(h, -1, shape[0], shape[1], shape[2]);
    fit(&s, shape[1], shape[2]);
    LayoutSpec layout;
    layout.layout = Layout::kWpp;
    layout.snapshot_every = true;
    h.send(h.generator().picture(s, layout, random_knobs(h)));
  }
  end_checks(h);
}

void test_tiles(Harness& h) {
  const int shapes[][5] = {{4, 96, 64, 2, 2}, {5, 160, 96, 3, 2}, {6, 256, 128, 2, 1}, {4, 64, 80, 1, 3}};
  for (const auto& shape : shapes) {
    SliceRecord s = slice_for(h, -1, shape[0], shape[1], shape[2]);
    fit(&s, shape[1], shape[2]);
    LayoutSpec layout;
    layout.layout = Layout::kTiles;
    layout.tile_columns = shape[3];
    layout.tile_rows = shape[4];
    h.send(h.generator().picture(s, layout, random_knobs(h)));
  }
  end_checks(h);
}

void test_dependent(Harness& h) {
  for (int i = 0; i < 4; ++i) {
    SliceRecord s = slice_for(h, -1, 4 + i % 3, 96, 64);
    fit(&s, 96, 64);
    LayoutSpec layout;
    layout.layout = Layout::kDependent;
    layout.split_at = h.generator().range(1, s.width_in_ctbs() * s.height_in_ctbs() - 1);
    s.entropy_coding_sync = i == 3;
    h.send(h.generator().picture(s, layout, random_knobs(h)));
  }
  end_checks(h);
}

void test_mid_row(Harness& h) {
  for (int i = 0; i < 4; ++i) {
    SliceRecord s = slice_for(h, -1, 4, 80, 48);
    fit(&s, 80, 48);
    LayoutSpec layout;
    layout.layout = Layout::kTwoSlices;
    layout.split_at = 2 + i;
    s.entropy_coding_sync = i % 2;
    h.send(h.generator().picture(s, layout, random_knobs(h)));
  }
  end_checks(h);
}

void test_qp_extremes(Harness& h) {
  for (int qp : {-12, 51}) {
    for (int type = 0; type < 3; ++type) {
      SliceRecord s = slice_for(h, type, 5, 96, 64);
      s.slice_qp = qp;
      s.bit_depth_luma = qp < 0 ? 10 : s.bit_depth_luma;
      s.cabac_init_flag = type == 1;
      h.send(h.generator().picture(s, LayoutSpec(), random_knobs(h)));
    }
  }
  end_checks(h);
}

// every inter part mode at log2CbSize equal to MinCbLog2SizeY, CB sizes 8 to 64
void test_min_cu(Harness& h) {
  for (int log2 = 3; log2 <= 6; ++log2) {
    for (int type : {kSliceP, kSliceB}) {
      SliceRecord s = slice_for(h, type, std::max(log2, 4), 0, 0);
      s.log2_min_cb_size = log2;
      s.log2_min_tb_size = 2;
      s.log2_max_tb_size = std::min(s.log2_ctb_size, 5);
      s.log2_min_cu_qp_delta_size = std::max(s.log2_min_cu_qp_delta_size, log2);
      s.pic_width = 2 << s.log2_ctb_size;
      s.pic_height = 1 << s.log2_ctb_size;
      Knobs k;
      k.split_percent = 100;
      k.skip_percent = 10;
      k.intra_percent = 0;
      h.send(h.generator().picture(s, LayoutSpec(), k));
    }
  }
  end_checks(h);
}

// B slices split down to 8x8 CUs in CTBs of 64, so inter_pred_idc takes CtDepth 3, under both
// cabac_init_flag values
void test_deep_inter(Harness& h) {
  for (int round = 0; round < 4; ++round) {
    SliceRecord s = slice_for(h, kSliceB, 6, 0, 0);
    s.cabac_init_flag = round & 1;
    s.log2_min_cb_size = 3;
    s.log2_min_tb_size = 2;
    fit(&s, 128, 128);
    Knobs k;
    k.split_percent = 85;
    k.skip_percent = 10;
    k.intra_percent = 10;
    h.send(h.generator().picture(s, random_layout(h, s), k));
  }
  end_checks(h);
}

// C1: coefficients only in the last leaf, under heavy output backpressure
void test_last_leaf(Harness& h) {
  h.set_output(15, 5);
  SliceRecord s = slice_for(h, kSliceP, 6, 128, 64);
  s.log2_min_cb_size = 6;
  s.log2_min_tb_size = 2;
  s.log2_max_tb_size = 5;
  s.max_transform_depth_inter = 0;
  s.cu_qp_delta_enabled = true;
  s.log2_min_cu_qp_delta_size = 6;
  s.pcm_enabled = false;
  Knobs k;
  k.skip_percent = 0;
  k.intra_percent = 0;
  k.last_leaf_only = true;
  k.density_percent = 60;
  h.send(h.generator().picture(s, LayoutSpec(), k));

  SliceRecord n = slice_for(h, kSliceI, 4, 64, 32);
  n.log2_min_cb_size = 3;
  n.log2_min_tb_size = 2;
  n.cu_qp_delta_enabled = true;
  n.log2_min_cu_qp_delta_size = 3;
  n.pcm_enabled = false;
  Knobs nk;
  nk.split_percent = 100;
  nk.nxn_percent = 100;
  nk.last_leaf_only = true;
  h.send(h.generator().picture(n, LayoutSpec(), nk));
  end_checks(h);
}

// one injected error of each kind, each followed by a valid slice
struct Injection {
  int kind;
  const char* name;
};

std::vector<Word> with_error_once(Harness& h, int kind, int* ctb_x, int* ctb_y) {
  Generator& g = h.generator();
  SliceRecord s = slice_for(h, kind == kErrorCtu ? kSliceP : kSliceI, 4, 64, 48);
  s.sao_luma = true;
  s.sign_data_hiding = true;
  s.transquant_bypass_enabled = false;
  s.pcm_enabled = kind == kErrorPcm;
  s.log2_min_pcm_cb_size = 3;
  s.log2_max_pcm_cb_size = 4;
  Knobs k;
  k.pcm_percent = kind == kErrorPcm ? 50 : 0;
  k.density_percent = 70;
  std::vector<Word> records = g.picture(s, LayoutSpec(), k);

  // the last CTU record before an index
  auto ctu_before = [&](size_t index) {
    for (size_t i = index + 1; i-- > 0;) {
      if (kind_of(records[i]) == kKindCtu) {
        const CtuRecord c = CtuRecord::unpack(records[i]);
        *ctb_x = c.ctb_x;
        *ctb_y = c.ctb_y;
        return;
      }
    }
  };
  auto nth_of = [&](int record_kind, int skip) -> size_t {
    for (size_t i = 0; i < records.size(); ++i) {
      if (kind_of(records[i]) == record_kind && skip-- == 0) return i;
    }
    return records.size();
  };

  size_t at = 0;
  const size_t groups = size_t(std::count_if(records.begin(), records.end(),
                                             [](const Word& w) { return kind_of(w) == kKindGroup; }));
  if (groups < 6) return records;
  switch (kind) {
    case kErrorRecord: {
      at = nth_of(kKindCu, 2);
      if (at >= records.size()) return records;
      Word bad;
      bad.set(0, 4, uint32_t(g.range(10, 15)));
      records.insert(records.begin() + long(at), bad);
      break;
    }
    case kErrorSlice: {
      // a transform size limit out of range, or a width that is not a multiple of MinCbSizeY
      SliceRecord wrong = s;
      if (g.percent(50)) {
        wrong.log2_min_tb_size = wrong.log2_min_cb_size;
      } else {
        wrong.log2_min_cb_size = 4;
        wrong.log2_min_tb_size = 2;
        wrong.pic_width += 8;
      }
      records[0] = wrong.pack();
      *ctb_x = -1;
      return records;
    }
    case kErrorCtu: {
      at = nth_of(kKindCtu, 2);
      if (at >= records.size()) return records;
      CtuRecord c = CtuRecord::unpack(records[at]);
      c.sao_merge_left = false;
      c.sao_merge_up = false;
      c.sao[0].type_idx = 1;
      c.sao[0].offset_abs[2] = (1 << ((std::min(s.bit_depth_luma, 10)) - 5));
      records[at] = c.pack();
      break;
    }
    case kErrorCu: {
      at = nth_of(kKindCu, 3);
      if (at >= records.size()) return records;
      CuRecord c = CuRecord::unpack(records[at]);
      c.part_mode = kPart2NxN;
      c.pcm_flag = false;
      records[at] = c.pack();
      break;
    }
    case kErrorTu: {
      at = nth_of(kKindTu, 3);
      if (at >= records.size()) return records;
      TuRecord t = TuRecord::unpack(records[at]);
      t.trafo_depth = (t.trafo_depth + 1) & 7;
      records[at] = t.pack();
      break;
    }
    case kErrorGroup: {
      at = nth_of(kKindGroup, 4);
      GroupRecord grp = GroupRecord::unpack(records[at]);
      grp.ys = 7;
      records[at] = grp.pack();
      break;
    }
    case kErrorPcm: {
      at = nth_of(kKindPcm, 5);
      if (at < records.size()) {
        PcmRecord p = PcmRecord::unpack(records[at]);
        p.sample[7] = 0xFFFF;
        records[at] = p.pack();
      } else {
        at = nth_of(kKindTu, 1);
        if (at >= records.size()) return records;
        records.insert(records.begin() + long(at), PcmRecord().pack());
      }
      break;
    }
    case kErrorParity: {
      // the last group of the slice breaks its hidden sign
      at = records.size();
      for (size_t i = records.size(); i-- > 0;) {
        if (kind_of(records[i]) == kKindGroup) {
          at = i;
          break;
        }
      }
      GroupRecord grp = GroupRecord::unpack(records[at]);
      // DC group of its block: the scan positions 0 and 5 of every scan lie in row 0 or 1
      grp.level = Levels{};
      grp.level[0] = -2;
      grp.level[5] = 3;
      grp.level[4] = 1;
      records[at] = grp.pack();
      break;
    }
    default: break;
  }
  ctu_before(at);
  return records;
}

// draws again until the stream raises exactly the wanted error first
std::vector<Word> with_error(Harness& h, int kind, int* ctb_x, int* ctb_y) {
  for (int attempt = 0; attempt < 40; ++attempt) {
    std::vector<Word> records = with_error_once(h, kind, ctb_x, ctb_y);
    CoderModel scratch;
    int first = 0;
    for (const Word& word : records) {
      const int error = scratch.accept(word);
      if (error && !first) first = error;
    }
    if (first == kind) return records;
  }
  throw TestFailure(std::string("could not build a stream with a ") + error_name(kind) + " error");
}

void test_errors(Harness& h) {
  h.write(reg::kIrqEnable, reg::kIrqError);
  int last_x = 0;
  int last_y = 0;
  const int kinds[] = {kErrorRecord, kErrorSlice, kErrorCtu, kErrorCu,  kErrorTu,
                       kErrorGroup,  kErrorPcm,   kErrorPcm, kErrorParity, kErrorSlice};
  for (int kind : kinds) {
    int ctb_x = 0;
    int ctb_y = 0;
    std::vector<Word> records = with_error(h, kind, &ctb_x, &ctb_y);
    if (ctb_x < 0) {
      ctb_x = last_x;
      ctb_y = last_y;
    }
    h.send(records);
    SliceRecord s = slice_for(h, -1, 4, 48, 48);
    const std::vector<Word> next = h.generator().picture(s, LayoutSpec(), random_knobs(h));
    h.send(next);
    h.drain();
    const size_t errors = h.model().errors.size();
    if (errors == 0 || h.model().errors.back().kind != kind) {
      h.fail(std::string("the model did not see the ") + error_name(kind) + " error");
    }
    h.check_error_info(kind, ctb_x, ctb_y);
    const uint32_t irq = h.read(reg::kIrqStatus);
    h.check(irq & reg::kIrqError, std::string("IRQ_STATUS.ERROR not set by the ") + error_name(kind) + " error");
    h.check(h.dut().irq, "irq low with ERROR enabled");
    h.write(reg::kIrqStatus, irq);
    h.check(!(h.read(reg::kStatus) & reg::kDropping), "dropping after the valid slice");
    for (size_t i = next.size(); i-- > 0;) {
      if (kind_of(next[i]) == kKindCtu) {
        const CtuRecord c = CtuRecord::unpack(next[i]);
        last_x = c.ctb_x;
        last_y = c.ctb_y;
        break;
      }
    }
  }
  end_checks(h);
}

// C3: a parity error in the last group of a slice and a valid slice at once, under several
// backpressure patterns
void test_parity_last(Harness& h) {
  const int patterns[][5] = {{100, 0, 100, 0, 0}, {50, 2, 30, 2, 20}, {5, 10, 5, 10, 0},
                             {100, 0, 2, 20, 0}, {20, 0, 100, 0, 60}};
  for (const auto& p : patterns) {
    h.set_output(p[0], p[1]);
    h.set_report(p[2], p[3]);
    h.set_record_idle(p[4]);
    int ctb_x = 0;
    int ctb_y = 0;
    h.send(with_error(h, kErrorParity, &ctb_x, &ctb_y));
    SliceRecord s = slice_for(h, -1, 4, 64, 32);
    h.send(h.generator().picture(s, LayoutSpec(), random_knobs(h)));
    h.drain();
    h.check_error_info(kErrorParity, ctb_x, ctb_y);
    h.write(reg::kIrqStatus, 0x7);
  }
  end_checks(h);
}

// C4: aborts at random record positions, each followed by a valid slice
void test_abort(Harness& h) {
  Generator& g = h.generator();
  for (int i = 0; i < h.options().slices; ++i) {
    SliceRecord s = slice_for(h, -1, g.range(4, 5), g.range(16, 128), g.range(16, 96));
    LayoutSpec layout = random_layout(h, s);
    const std::vector<Word> records = g.picture(s, layout, random_knobs(h));
    const size_t cut = i == 0 ? 0 : (i == 1 ? records.size() : size_t(g.range(1, int(records.size()) - 1)));
    h.send(std::vector<Word>(records.begin(), records.begin() + long(cut)));
    h.hold_records(true);
    h.send(std::vector<Word>(records.begin() + long(cut), records.end()));
    h.drain();
    h.run(g.range(50, 600));
    h.abort();
    h.hold_records(false);
    h.run(g.range(0, 40));
    SliceRecord next = slice_for(h, -1, 4, 64, 48);
    h.send(g.picture(next, LayoutSpec(), random_knobs(h)));
    h.drain();
    const ErrorEvent& event = h.model().errors.back();
    h.check_error_info(kErrorAbort, event.ctb_x, event.ctb_y);
    h.write(reg::kIrqStatus, 0x7);
  }

  // an abort cleared three to eight edges after its write, in mid-slice and between slices. A
  // clear from the fifth edge on must see it.
  for (uint64_t after = 3; after <= 8; ++after) {
    SliceRecord s = slice_for(h, -1, 4, 64, 48);
    const std::vector<Word> records = g.picture(s, LayoutSpec(), random_knobs(h));
    const size_t cut = after % 2 ? records.size() / 2 : records.size();
    h.send(std::vector<Word>(records.begin(), records.begin() + long(cut)));
    h.hold_records(true);
    h.send(std::vector<Word>(records.begin() + long(cut), records.end()));
    h.drain();
    h.run(100);
    h.abort();
    const uint64_t written = h.last_abort_edge;
    h.start_write(reg::kIrqStatus, reg::kIrqError, int(after) - 3);
    while (!h.apb_done()) h.cycle();
    const uint64_t cleared = h.now() - 1;
    if (cleared != written + after) {
      h.fail("the clear completed " + std::to_string(cleared - written) +
             " edges after the abort's write, not " + std::to_string(after));
    }
    if (after > kAbortWindow) {
      const uint32_t irq = h.read(reg::kIrqStatus);
      const uint32_t info = h.read(reg::kErrorInfo);
      if ((irq & reg::kIrqError) || info != 0) {
        h.fail("abort written at edge " + std::to_string(written) +
               " and IRQ_STATUS.ERROR cleared " + std::to_string(after) +
               " edges later: IRQ_STATUS " + hex(irq) + ", ERROR_INFO " + hex(info) +
               ", expected both 0 because the abort is captured within " +
               std::to_string(kAbortWindow) + " cycles of its write");
      }
    } else {
      h.check_errors();
    }
    const uint32_t status = h.read(reg::kStatus);
    h.check(status & reg::kDropping, "STATUS " + hex(status) + " not dropping after an abort");
    h.hold_records(false);
    SliceRecord next = slice_for(h, -1, 4, 32, 32);
    h.send(g.picture(next, LayoutSpec(), random_knobs(h)));
    h.drain();
    h.check_errors();
    h.write(reg::kIrqStatus, 0x7);
  }
  end_checks(h);
}

// P slice with every tool off, one reference a list
SliceRecord plain_p_slice(int log2_ctb, int width, int height) {
  SliceRecord s;
  s.slice_type = kSliceP;
  s.slice_qp = 26;
  s.log2_ctb_size = log2_ctb;
  s.log2_min_cb_size = 3;
  s.log2_min_tb_size = 2;
  s.log2_max_tb_size = std::min(log2_ctb, 5);
  s.log2_min_cu_qp_delta_size = log2_ctb;
  s.max_num_merge_cand = 2;
  s.pic_width = width;
  s.pic_height = height;
  return s;
}

Word ctu_record(int x, int y, bool left, bool above, int action, int end_kind) {
  CtuRecord c;
  c.ctb_x = x;
  c.ctb_y = y;
  c.left_available = left;
  c.above_available = above;
  c.action = action;
  c.end_kind = end_kind;
  return c.pack();
}

Word skipped_cu(int x0, int y0, int log2_size) {
  CuRecord c;
  c.x = x0 / 8;
  c.y = y0 / 8;
  c.log2_cb_size = log2_size;
  c.cu_skip = true;
  return c.pack();
}

// one CTB row of 16x16 CTBs, each of four skipped 8x8 CUs in z-order
std::vector<Word> skipped_row(const SliceRecord& s) {
  std::vector<Word> records = {s.pack()};
  const int ctbs = s.width_in_ctbs();
  for (int x = 0; x < ctbs; ++x) {
    records.push_back(ctu_record(x, 0, x > 0, false, x == 0 ? kInitialize : kContinue,
                                 x + 1 == ctbs ? kEndSlice : kEndNone));
    for (int i = 0; i < 4; ++i) records.push_back(skipped_cu(16 * x + 8 * (i & 1), 8 * (i >> 1), 3));
  }
  return records;
}

void write_records(const std::string& path, const std::vector<Word>& records,
                   const CoderModel& model) {
  std::ofstream out(path);
  if (!out) throw TestFailure("cannot write " + path);
  for (const Word& word : records) out << "r " << word.hex() << "\n";
  for (const SubstreamResult& sub : model.substreams) {
    out << "s " << sub.end_slice << " " << sub.error << " ";
    char digits[4];
    for (uint8_t byte : sub.bytes) {
      std::snprintf(digits, sizeof digits, "%02x", byte);
      out << digits;
    }
    out << "\n";
  }
}

// pictures of the largest pic_width at every CTB size, the last CTB ending at x 8192
void test_wide_picture(Harness& h) {
  Generator& g = h.generator();
  std::vector<Word> all = skipped_row(plain_p_slice(4, 8192, 16));

  // CTB 32 and 64, one CTB row, the 8,136 wide one ending in an 8-sample column
  const int shapes[][2] = {{5, 8192}, {6, 8192}, {6, 8136}};
  for (const auto& shape : shapes) {
    SliceRecord s = plain_p_slice(shape[0], shape[1], 1 << shape[0]);
    Knobs k;
    k.skip_percent = 100;
    k.split_percent = 0;
    const std::vector<Word> records = g.picture(s, LayoutSpec(), k);
    all.insert(all.end(), records.begin(), records.end());
  }

  h.send(all);
  end_checks(h);
  for (const ErrorEvent& event : h.model().errors) {
    h.fail(std::string("the model raised a ") + error_name(event.kind) + " error at " +
           std::to_string(event.ctb_x) + "," + std::to_string(event.ctb_y));
  }
  h.check(h.model().substreams.size() == 4 && h.substreams_seen() == 4,
          "expected four substreams, one a slice");
  if (!h.options().write.empty()) write_records(h.options().write, all, h.model());
}

// CTU records where none is due, and one that fails its own checks, each of which ERROR_INFO must
// report at the CTU record's own CTB
void test_error_ctu_address(Harness& h) {
  const SliceRecord s = plain_p_slice(4, 32, 32);

  // a whole 32x32 picture of skipped CUs, ending at CTB (1,1)
  std::vector<Word> valid = {s.pack()};
  for (int ctb = 0; ctb < 4; ++ctb) {
    const int x = ctb & 1;
    const int y = ctb >> 1;
    valid.push_back(ctu_record(x, y, x > 0, y > 0, ctb == 0 ? kInitialize : kContinue,
                               ctb == 3 ? kEndSlice : kEndNone));
    for (int i = 0; i < 4; ++i) {
      valid.push_back(skipped_cu(16 * x + 8 * (i & 1), 16 * y + 8 * (i >> 1), 3));
    }
  }

  auto expect = [&](const std::string& name, const std::vector<Word>& records, int kind, int x,
                    int y) {
    h.send(records);
    h.send(valid);
    h.drain();
    const uint32_t want = uint32_t(kind) | uint32_t(x) << 4 | uint32_t(y) << 16;
    const std::vector<ErrorEvent>& errors = h.model().errors;
    if (errors.empty() || errors.back().kind != kind || errors.back().ctb_x != x ||
        errors.back().ctb_y != y) {
      h.fail(name + ": the model does not raise " + hex(want));
    }
    const uint32_t irq = h.read(reg::kIrqStatus);
    const uint32_t info = h.read(reg::kErrorInfo);
    if (!(irq & reg::kIrqError) || info != want) {
      h.fail(name + ": IRQ_STATUS " + hex(irq) + ", ERROR_INFO " + hex(info) +
             ", expected ERROR set and ERROR_INFO " + hex(want));
    }
    h.write(reg::kIrqStatus, 0x7);
  };

  expect("CTU record (2,1) as the first record after reset",
         {ctu_record(2, 1, true, true, kInitialize, kEndNone)},
         kErrorRecord, 2, 1);

  std::vector<Word> records(valid.begin(), valid.begin() + 7);
  records.push_back(skipped_cu(16, 0, 3));
  records.push_back(ctu_record(1, 1, false, true, kContinue, kEndNone));
  expect("CTU record (1,1) where the second CU of CTB (1,0) is due", records, kErrorRecord, 1, 1);

  records = valid;
  records.push_back(ctu_record(0, 1, false, true, kContinue, kEndSlice));
  expect("CTU record (0,1) where a slice record is due after the end of a slice segment",
         records, kErrorRecord, 0, 1);

  expect("CTU record (0,1) with action continue right after a slice record",
         {s.pack(), ctu_record(0, 1, false, false, kContinue, kEndSlice)}, kErrorCtu, 0, 1);

  // an inter 2Nx2N CU with rqt_root_cbf 1 waits for its TU record
  CuRecord inter;
  inter.log2_cb_size = 3;
  inter.pred_mode_intra = false;
  inter.rqt_root_cbf = true;
  records.assign(valid.begin(), valid.begin() + 2);
  records.push_back(inter.pack());
  records.push_back(ctu_record(1, 0, true, false, kContinue, kEndNone));
  expect("CTU record (1,0) where a TU record of CTB (0,0) is due", records, kErrorRecord, 1, 0);

  // an inter NxN CU of 16x16 waits for its PU record
  SliceRecord nxn = s;
  nxn.log2_min_cb_size = 4;
  inter.log2_cb_size = 4;
  inter.part_mode = kPartNxN;
  records = {nxn.pack(), ctu_record(0, 0, false, false, kInitialize, kEndNone), inter.pack(),
             ctu_record(1, 1, false, false, kContinue, kEndNone)};
  expect("CTU record (1,1) where the PU record of CTB (0,0) is due", records, kErrorRecord, 1, 1);

  // a CTU record dropped after an error names the CTB of the next error, a CU record where a CTU
  // record is due after the slice record that ends the dropping
  h.send({ctu_record(0, 1, false, true, kContinue, kEndNone)});
  h.drain();
  h.write(reg::kIrqStatus, 0x7);
  expect("CU record after a slice record that follows a dropped CTU record (1,1)",
         {ctu_record(1, 1, false, true, kContinue, kEndNone), s.pack(), skipped_cu(0, 0, 3)},
         kErrorRecord, 1, 1);

  // the same after a reset in mid-test
  h.assert_reset();
  h.run(5);
  h.release_reset();
  h.run(4);
  expect("CTU record (1,0) as the first record after a second reset",
         {ctu_record(1, 0, true, false, kContinue, kEndNone)}, kErrorRecord, 1, 0);
  end_checks(h);
}

// ABORT written in the middle of a dense I slice, with the record stream held and the coder
// busy, then ERROR_INFO and IRQ_STATUS read back to back. The capture is due at one of the four
// edges after the edge that completes the write, and a read returns what its register held
// before the edge that completes it, so the first read is timed to complete at the fifth edge
// after the write and must already see the abort.
void test_abort_capture(Harness& h) {
  Generator& g = h.generator();
  h.set_record_idle(0);
  h.set_output(100, 0);
  h.set_report(100, 0);
  std::vector<Word> records;
  for (int round = 0; round < 12; ++round) {
    const bool stalled = round >= 6;
    const bool info_first = round % 2 == 0;
    const std::string name = "round " + std::to_string(round) + " (" +
                             (stalled ? "out_ready low" : "no backpressure") + ", " +
                             (info_first ? "ERROR_INFO" : "IRQ_STATUS") + " read first)";

    // each slice is cut twice at the same record, once for each register read first
    if (info_first) {
      SliceRecord s = g.random_slice(kSliceI, 4, 64, 64);
      s.pcm_enabled = false;
      Knobs k;
      k.split_percent = 40;
      k.cbf_percent = 90;
      k.density_percent = 90;
      k.escape_percent = 60;
      k.large_percent = 20;
      records = g.picture(s, LayoutSpec(), k);
    }
    const size_t third = records.size() / 3;
    h.send(records);
    while (h.records_pending() > records.size() - third) h.cycle();
    h.hold_records(true);
    while (h.dut().rec_valid) h.cycle();
    const size_t accepted = records.size() - h.records_pending();

    if (stalled) {
      h.set_output(0, 0);
      h.run(200);
    }
    h.start_write(reg::kControl, reg::kCoderEnable | reg::kEstimatorEnable | reg::kAbort, 0);
    while (!h.apb_done()) h.cycle();
    const uint64_t written = h.now() - 1;
    h.note_abort(written);

    auto captured = [](uint32_t address, uint32_t value) {
      return address == reg::kErrorInfo ? (value & 15) == kErrorAbort : (value & reg::kIrqError) != 0;
    };
    const uint32_t first = info_first ? reg::kErrorInfo : reg::kIrqStatus;
    const uint32_t second = info_first ? reg::kIrqStatus : reg::kErrorInfo;
    h.start_read(first, int(kAbortWindow) - 2);
    while (!h.apb_done()) h.cycle();
    const uint64_t first_edge = h.now() - 1;
    const uint32_t first_value = h.apb_response().data;
    h.start_read(second, 0);
    while (!h.apb_done()) h.cycle();
    const uint64_t second_edge = h.now() - 1;
    const uint32_t second_value = h.apb_response().data;
    h.check(first_edge == written + kAbortWindow + 1,
            name + ": the first read completed " + std::to_string(first_edge - written) +
                " edges after the write");

    // on a miss, polls the register to show how late the capture came
    for (auto read : {std::make_pair(first, std::make_pair(first_edge, first_value)),
                      std::make_pair(second, std::make_pair(second_edge, second_value))}) {
      const uint32_t address = read.first;
      if (captured(address, read.second.second)) continue;
      const std::string register_name = address == reg::kErrorInfo ? "ERROR_INFO" : "IRQ_STATUS";
      uint64_t seen_edge = 0;
      while (!seen_edge && h.now() < written + 5000) {
        if (stalled && h.now() >= written + 600) h.set_output(100, 0);
        h.start_read(address, 0);
        while (!h.apb_done()) h.cycle();
        if (captured(address, h.apb_response().data)) seen_edge = h.now() - 1;
      }
      h.fail(name + ": " + register_name + " reads " + hex(read.second.second) +
             " at the read that completes " + std::to_string(read.second.first - written) +
             " edges after the write of ABORT, expected the abort captured within " +
             std::to_string(kAbortWindow) + " edges; the first read that sees it completes " +
             (seen_edge ? std::to_string(seen_edge - written) : std::string("no")) +
             " edges after the write");
    }

    // the abort names the last CTU record accepted before the write
    const uint32_t info = h.read(reg::kErrorInfo);
    uint32_t want = kErrorAbort;
    for (size_t i = 0; i < accepted; ++i) {
      if (kind_of(records[i]) != kKindCtu) continue;
      const CtuRecord c = CtuRecord::unpack(records[i]);
      want = uint32_t(kErrorAbort) | uint32_t(c.ctb_x) << 4 | uint32_t(c.ctb_y) << 16;
    }
    h.check(info == want, name + ": ERROR_INFO " + hex(info) + ", expected " + hex(want) +
                              " at the last CTU record accepted");

    while (stalled && h.now() < written + 600) h.cycle();
    h.set_output(100, 0);
    h.drain();
    std::printf("%s: %zu of %zu records accepted, ABORT written at edge %llu, last output word "
                "%lld edges after it, ERROR_INFO %s\n",
                name.c_str(), accepted, records.size(), (unsigned long long)written,
                (long long)h.last_output_cycle - (long long)written, hex(info).c_str());

    // the bins coded before the cut depend on when the abort landed, so the counters restart
    h.write(reg::kIrqStatus, 0x7);
    h.write(reg::kCounterClear, 1);
    h.hold_records(false);
    SliceRecord next = g.random_slice(g.range(0, 2), 4, 64, 48);
    h.send(g.picture(next, LayoutSpec(), random_knobs(h)));
    h.drain();
    h.check_errors();
  }
  end_checks(h);
}

// a reset in mid-stream, with an access in the first cycle after it
void test_reset(Harness& h) {
  Generator& g = h.generator();
  for (int round = 0; round < 3; ++round) {
    SliceRecord s = slice_for(h, -1, 0, 128, 96);
    LayoutSpec layout = random_layout(h, s);
    layout.snapshot_every = true;
    h.send(g.picture(s, layout, random_knobs(h)));
    h.request(random_requests(h, 40, 20));
    h.run(uint64_t(g.range(200, 3000)));
    h.assert_reset();
    h.run(uint64_t(g.range(3, 20)));
    ApbRequest first;
    first.address = round == 1 ? reg::kControl : reg::kId;
    h.release_reset(&first);
    for (int i = 0; i < 20 && !h.apb_done(); ++i) h.cycle();
    const uint32_t want = round == 1 ? 0x3 : reg::kIdValue;
    if (!h.apb_done()) h.fail("the access in the first cycle after reset never completed");
    else if (h.apb_response().slverr || h.apb_response().data != want) {
      h.fail("the access in the first cycle after reset read " + hex(h.apb_response().data) +
             ", expected " + hex(want));
    }
    h.run(4);
    expect_register(h, reg::kStatus, reg::kIdle, "STATUS after reset");
    expect_register(h, reg::kCtuCount, 0, "CTU_COUNT after reset");
    // the stores are empty after a reset, so a restore initializes
    SliceRecord after = slice_for(h, -1, 0, 96, 64);
    LayoutSpec again = random_layout(h, after);
    std::vector<Word> records = g.picture(after, again, random_knobs(h));
    CtuRecord opening = CtuRecord::unpack(records[1]);
    opening.action = round == 2 ? kSynchronize : kRestore;
    records[1] = opening.pack();
    h.send(records);
    h.request(random_requests(h, 30, 20));
    end_checks(h);
  }
}

void test_estimate_random(Harness& h) {
  for (int i = 0; i < 4; ++i) h.request(random_requests(h, h.options().requests, 15));
  end_checks(h);
}

// snapshots land while requests are in flight, and each result names the table it used
void test_estimate_snapshot(Harness& h) {
  Generator& g = h.generator();
  for (int i = 0; i < 3; ++i) {
    SliceRecord s = slice_for(h, -1, 4, 128, 64);
    LayoutSpec layout;
    layout.snapshot_every = true;
    if (i == 1) layout.layout = Layout::kWpp;
    h.send(g.picture(s, layout, random_knobs(h)));
    h.request(random_requests(h, 200, i == 2 ? 5 : 0));
  }
  end_checks(h);
}

// one group record per cycle on residual requests of every size
void test_estimate_throughput(Harness& h) {
  Generator& g = h.generator();
  h.set_request_idle(0);
  h.set_result(100, 0);
  bool met = true;
  for (int log2 = 2; log2 <= 5; ++log2) {
    std::vector<Word> stream;
    Knobs k;
    k.density_percent = 50;
    for (int i = 0; i < 400 && stream.size() < 2000; ++i) {
      const int c_idx = log2 == 5 ? 0 : g.range(0, 2);
      const std::vector<Word> r = g.residual_request(i & 255, log2, c_idx, false, k);
      stream.insert(stream.end(), r.begin(), r.end());
    }
    h.drain();
    h.requests_accepted = 0;
    h.request(stream);
    h.drain();
    const double cycles = double(h.last_request_cycle - h.first_request_cycle + 1);
    const double rate = double(h.requests_accepted) / cycles;
    const double end_to_end = double(h.requests_accepted) /
                              double(h.last_result_cycle - h.first_request_cycle + 1);
    std::printf("estimator %dx%d: %llu group records in %.0f cycles, %.3f per cycle (%.3f to the last result)\n",
                1 << log2, 1 << log2, (unsigned long long)h.requests_accepted, cycles, rate, end_to_end);
    if (rate < h.options().target) met = false;
  }
  if (!met) h.fail("estimator below the target of " + std::to_string(h.options().target) + " group records per cycle");
  end_checks(h);
}

void test_estimate_errors(Harness& h) {
  Generator& g = h.generator();
  h.write(reg::kIrqEnable, reg::kIrqEstimateError);
  Knobs k;
  for (int round = 0; round < 5; ++round) {
    std::vector<Word> stream;
    // a record of kind 0
    Word none;
    none.set(4, 8, 17);
    stream.push_back(none);
    std::vector<Word> valid = g.residual_request(1, 3, 0, false, k);
    stream.insert(stream.end(), valid.begin(), valid.end());
    // a group without first where a request starts
    std::vector<Word> cut = g.residual_request(2, 2, 1, false, k);
    EstGroupRecord lacking = EstGroupRecord::unpack(cut.front());
    lacking.first = false;
    stream.push_back(lacking.pack());
    valid = g.residual_request(3, 4, 0, true, k);
    stream.insert(stream.end(), valid.begin(), valid.end());
    // a group out of order in the middle of a request, its tail dropped
    std::vector<Word> broken;
    for (int tries = 0; tries < 50 && broken.size() < 3; ++tries) broken = g.residual_request(4, 5, 0, false, k);
    if (broken.size() >= 3) {
      EstGroupRecord second = EstGroupRecord::unpack(broken[1]);
      const EstGroupRecord head = EstGroupRecord::unpack(broken[0]);
      second.xs = head.xs;
      second.ys = head.ys;
      broken[1] = second.pack();
      stream.insert(stream.end(), broken.begin(), broken.end());
    }
    valid = g.residual_request(5, 2, 0, false, k);
    stream.insert(stream.end(), valid.begin(), valid.end());
    // syntax requests with a field out of range
    EstSyntaxRecord bad = EstSyntaxRecord::unpack(g.syntax_request(6, false));
    bad.intra_pus = 2;
    stream.push_back(bad.pack());
    bad = EstSyntaxRecord::unpack(g.syntax_request(7, true));
    bad.table.init_type = 3;
    stream.push_back(bad.pack());
    valid = g.residual_request(8, 3, 2, false, k);
    stream.insert(stream.end(), valid.begin(), valid.end());
    stream.push_back(g.syntax_request(9, round == 2));
    h.request(stream);
    h.drain();
    const uint32_t irq = h.read(reg::kIrqStatus);
    h.check(irq & reg::kIrqEstimateError, "ESTIMATE_ERROR not set");
    h.check(h.dut().irq, "irq low with ESTIMATE_ERROR enabled");
    h.write(reg::kIrqStatus, reg::kIrqEstimateError);
  }
  end_checks(h);
}

// 32x32 chroma blocks, every malformed syntax field, and requests cut short by the next one
void test_estimate_corners(Harness& h) {
  Generator& g = h.generator();
  h.write(reg::kIrqEnable, reg::kIrqEstimateError);
  Knobs k;
  int tag = 0;
  auto next_tag = [&]() { return tag++ & 255; };
  for (int round = 0; round < 3; ++round) {
    std::vector<Word> stream;
    auto append = [&](const std::vector<Word>& words) {
      stream.insert(stream.end(), words.begin(), words.end());
    };

    // 32x32 chroma
    for (int i = 0; i < 12; ++i) {
      k.density_percent = g.range(5, 90);
      append(g.residual_request(next_tag(), 5, 1 + i % 2, i % 4 == round, k));
    }

    // one malformed field each, every one followed by a valid request
    for (int field = 0; field < 14; ++field) {
      EstSyntaxRecord r = EstSyntaxRecord::unpack(g.syntax_request(next_tag(), false));
      EstPu& pu = r.pu[size_t(g.range(0, 1))];
      switch (field) {
        case 0: r.intra_pus = g.percent(50) ? 2 : g.range(5, 7); break;
        case 1:
          r.intra_pus = g.percent(50) ? 1 : 4;
          r.prev_intra_luma_pred_flag |= 1 << (r.intra_pus - 1);
          r.mpm_idx[size_t(r.intra_pus - 1)] = 3;
          break;
        case 2:
          r.has_intra_chroma = true;
          r.intra_chroma_pred_mode = g.range(5, 7);
          break;
        case 3:
          pu.has_merge_idx = true;
          pu.merge_idx = g.range(r.max_num_merge_cand, 7);
          break;
        case 4:
          pu.has_ref_idx_l0 = true;
          pu.ref_idx_l0 = g.range(r.num_ref_idx_l0_active, 15);
          break;
        case 5:
          pu.has_ref_idx_l1 = true;
          pu.ref_idx_l1 = g.range(r.num_ref_idx_l1_active, 15);
          break;
        case 6:
          pu.has_inter_pred_idc = true;
          pu.inter_pred_idc = 3;
          break;
        case 7:
          pu.has_inter_pred_idc = true;
          pu.small_pu = true;
          pu.inter_pred_idc = kPredBi;
          break;
        case 8:
          r.has_part_mode = true;
          r.pred_mode_intra = true;
          r.log2_cb_size = r.log2_min_cb_size;
          r.part_mode = g.percent(50) ? g.range(1, 2) : g.range(4, 7);
          break;
        case 9:
          r.has_part_mode = true;
          r.pred_mode_intra = false;
          r.log2_min_cb_size = 3;
          r.log2_cb_size = g.percent(50) ? 3 : g.range(4, 6);
          if (r.log2_cb_size == 3) {
            r.part_mode = g.percent(50) ? kPartNxN : g.range(4, 7);
          } else {
            r.part_mode = kPartNxN;
          }
          break;
        case 10:
          r.has_split_transform = true;
          r.log2_trafo_size = g.percent(50) ? g.range(0, 2) : g.range(6, 7);
          break;
        case 11:
          if (g.percent(50)) r.has_cbf_cb = true;
          else r.has_cbf_cr = true;
          r.trafo_depth = g.range(4, 7);
          break;
        case 12:
          r.table.init = true;
          r.table.init_type = 3;
          break;
        default:
          r.table.init = true;
          r.table.qp = g.percent(50) ? g.range(-64, -13) : g.range(52, 63);
          break;
      }
      stream.push_back(r.pack());
      if (g.percent(50)) stream.push_back(g.syntax_request(next_tag(), g.percent(20)));
      else append(g.residual_request(next_tag(), g.range(2, 5), 0, g.percent(20), k));
    }

    // mpm_idx is not checked for a PU beyond intra_pus
    EstSyntaxRecord unchecked = EstSyntaxRecord::unpack(g.syntax_request(next_tag(), false));
    unchecked.intra_pus = 1;
    unchecked.prev_intra_luma_pred_flag = 0xF;
    unchecked.mpm_idx[3] = 3;
    stream.push_back(unchecked.pack());

    // a request cut by a new first record, then by a syntax record, then the cut request's
    // tail, which is dropped until a syntax record
    for (int cut = 0; cut < 3; ++cut) {
      std::vector<Word> open;
      for (int tries = 0; tries < 50 && open.size() < 3; ++tries) {
        k.density_percent = 60;
        open = g.residual_request(next_tag(), 5, g.range(0, 2), false, k);
      }
      if (open.size() < 3) continue;
      stream.insert(stream.end(), open.begin(), open.begin() + 1 + cut % 2);
      if (cut == 0) append(g.residual_request(next_tag(), g.range(2, 5), g.range(0, 2), false, k));
      else stream.push_back(g.syntax_request(next_tag(), false));
      if (cut == 2) {
        stream.insert(stream.end(), open.begin() + 2, open.end());
        stream.push_back(g.syntax_request(next_tag(), g.percent(50)));
      }
    }

    h.request(stream);
    h.drain();
    const uint32_t irq = h.read(reg::kIrqStatus);
    h.check(irq & reg::kIrqEstimateError, "ESTIMATE_ERROR not set");
    h.write(reg::kIrqStatus, reg::kIrqEstimateError);
  }
  end_checks(h);
}

// COUNTER_CLEAR written back to back while CTUs complete and bytes, reports and results leave,
// so clears meet counter events at every cycle offset, then at set offsets around a CTU count
void test_counter_clear(Harness& h) {
  Generator& g = h.generator();
  for (int round = 0; round < h.options().slices; ++round) {
    SliceRecord s = slice_for(h, -1, 4, 128, 64);
    h.send(g.picture(s, random_layout(h, s), random_knobs(h)));
    h.request(random_requests(h, 30, 10));
    while (h.records_pending() > 0 || h.requests_pending() > 0) h.write(reg::kCounterClear, 1);
    h.drain();
    h.check_counters(false);
  }

  // a clear at each of twelve offsets around the count of a picture's only CTU
  for (int wait = 0; wait < 12; ++wait) {
    SliceRecord s = slice_for(h, -1, 4, 16, 16);
    const std::vector<Word> records = g.picture(s, LayoutSpec(), random_knobs(h));
    h.send(std::vector<Word>(records.begin(), records.end() - 1));
    while (h.records_pending() > 0) h.cycle();
    h.run(400);
    h.hold_records(true);
    h.send(std::vector<Word>(records.end() - 1, records.end()));
    h.set_record_idle(0);
    h.start_write(reg::kCounterClear, 1, 8);
    h.run(uint64_t(wait));
    h.hold_records(false);
    while (h.records_pending() > 0 || !h.apb_done()) h.cycle();
    h.set_record_idle(h.options().rec_idle);
    h.drain();
    h.check_counters(false);
  }

  // BIN_COUNT from an idle clear
  h.write(reg::kCounterClear, 1);
  SliceRecord s = slice_for(h, -1, 0, 96, 64);
  h.send(g.picture(s, random_layout(h, s), random_knobs(h)));
  end_checks(h);
}

// IRQ_STATUS.ERROR written at each of twelve offsets around the acceptance of each kind of
// record error, so a clear meets the error's own register event, which must then stay set
void test_error_clear(Harness& h) {
  Generator& g = h.generator();
  const int kinds[] = {kErrorRecord, kErrorSlice, kErrorCtu, kErrorCu,
                       kErrorTu,     kErrorGroup, kErrorPcm, kErrorParity};
  for (int round = 0; round < 12 * h.options().slices; ++round) {
    const int kind = kinds[round % 8];
    int ctb_x = 0;
    int ctb_y = 0;
    const std::vector<Word> records = with_error(h, kind, &ctb_x, &ctb_y);
    CoderModel scratch;
    size_t at = 0;
    while (at < records.size() && !scratch.accept(records[at])) ++at;

    // the erroneous record waits at the head of an idle stream
    h.send(std::vector<Word>(records.begin(), records.begin() + long(at)));
    while (h.records_pending() > 0) h.cycle();
    h.run(400);
    h.hold_records(true);
    h.send(std::vector<Word>(records.begin() + long(at), records.end()));

    h.set_record_idle(0);
    h.start_write(reg::kIrqStatus, reg::kIrqError, 8);
    h.run(uint64_t(round / 8 % 12));
    h.hold_records(false);
    const size_t errors = h.model().errors.size();
    while (h.model().errors.size() == errors || !h.apb_done()) h.cycle();
    h.set_record_idle(h.options().rec_idle);

    SliceRecord s = slice_for(h, -1, 4, 48, 48);
    h.send(g.picture(s, LayoutSpec(), random_knobs(h)));
    h.drain();
    h.check_errors();
    h.write(reg::kIrqStatus, 0x7);
  }
  end_checks(h);
}

// a record of an unexpected kind after each kind of record, between an inter NxN CU and its
// PU record and after the last record of a slice, in half the rounds followed by an invalid
// slice record while the coder drops, then a valid slice
void test_record_kinds(Harness& h) {
  Generator& g = h.generator();
  h.write(reg::kIrqEnable, reg::kIrqError);
  const int kBeforePu = -1;
  const int kSliceEnd = -2;
  const int phases[] = {kKindSlice, kKindCtu, kKindCu,  kKindPcm, kKindTu,
                        kKindPu,    kKindGroup, kBeforePu, kSliceEnd};
  for (int round = 0; round < 9 * h.options().slices; ++round) {
    const int after = phases[round % 9];
    const bool inter_nxn = after == kKindPu || after == kBeforePu;
    SliceRecord s = slice_for(h, inter_nxn ? kSliceB : -1, 4, 64, 48);
    s.pcm_enabled = after == kKindPcm;
    s.log2_min_pcm_cb_size = 3;
    s.log2_max_pcm_cb_size = 4;
    Knobs k = random_knobs(h);
    if (after == kKindPcm) k.pcm_percent = 50;
    std::vector<Word> records;
    std::vector<size_t> places;
    for (int tries = 0; tries < 20 && places.empty(); ++tries) {
      records = g.picture(s, LayoutSpec(), k);
      for (size_t i = 0; i < records.size(); ++i) {
        const bool before_pu = i + 1 < records.size() && kind_of(records[i + 1]) == kKindPu;
        if (after == kSliceEnd ? i + 1 == records.size()
                               : (after == kBeforePu ? before_pu : kind_of(records[i]) == after)) {
          places.push_back(i);
        }
      }
    }
    if (places.empty()) continue;

    const size_t at = places[size_t(g.range(0, int(places.size()) - 1))] + 1;
    Word wrong;
    if (g.percent(50)) {
      wrong.set(0, 4, uint32_t(g.percent(20) ? 0 : g.range(8, 15)));
    } else {
      wrong = records[size_t(g.range(0, int(records.size()) - 1))];
    }
    records.insert(records.begin() + long(at), wrong);
    if (round % 2) {
      SliceRecord invalid = slice_for(h, -1, 4, 48, 32);
      std::vector<Word> dropped = g.picture(invalid, LayoutSpec(), random_knobs(h));
      invalid.log2_min_tb_size = invalid.log2_min_cb_size;
      dropped[0] = invalid.pack();
      records.insert(records.end(), dropped.begin(), dropped.end());
    }
    SliceRecord next = slice_for(h, -1, 4, 48, 48);
    const std::vector<Word> valid = g.picture(next, LayoutSpec(), random_knobs(h));
    records.insert(records.end(), valid.begin(), valid.end());

    h.send(records);
    h.drain();
    h.check_errors();
    h.write(reg::kIrqStatus, 0x7);
  }
  end_checks(h);
}

// bins per cycle from the first record accepted to the last byte, output always ready and
// input every cycle
void test_throughput(Harness& h) {
  Generator& g = h.generator();
  h.set_record_idle(0);
  h.set_output(100, 0);
  h.set_report(100, 0);
  double worst = 1e9;
  for (int i = 0; i < 3; ++i) {
    SliceRecord s = slice_for(h, i == 0 ? kSliceI : (i == 1 ? kSliceP : kSliceB), 6, 128, 64);
    s.slice_qp = 22 - 4 * i;
    s.pcm_enabled = false;
    s.transquant_bypass_enabled = i == 2;
    Knobs k;
    k.density_percent = 70;
    k.cbf_percent = 90;
    k.escape_percent = 30;
    k.large_percent = 1;
    k.skip_percent = 5;
    k.intra_percent = 50;
    const std::vector<Word> records = g.picture(s, LayoutSpec(), k);
    h.drain();
    const BinCounts before = h.model().bins;
    h.records_accepted = 0;
    h.send(records);
    h.drain();
    const BinCounts after = h.model().bins;
    const double cycles = double(h.last_output_cycle - h.first_record_cycle + 1);
    const double context = double(after.context - before.context);
    const double bypass = double(after.bypass - before.bypass);
    const double terminate = double(after.terminate - before.terminate);
    const double rate = (context + bypass + terminate) / cycles;
    std::printf("coding %s QP %d: %.0f cycles, %.3f bins per cycle (context %.3f, bypass %.3f, "
                "terminate %.4f)\n",
                i == 0 ? "I" : (i == 1 ? "P" : "B"), s.slice_qp, cycles, rate, context / cycles,
                bypass / cycles, terminate / cycles);
    worst = std::min(worst, rate);
  }
  if (worst < h.options().target) {
    h.fail("coding throughput " + std::to_string(worst) + " bins per cycle, target " +
           std::to_string(h.options().target));
  }
  end_checks(h);
}

void test_control(Harness& h) {
  Generator& g = h.generator();
  h.write(reg::kCounterClear, 1);

  // a disabled coder takes no record
  h.write(reg::kControl, reg::kEstimatorEnable);
  SliceRecord s = slice_for(h, -1, 4, 64, 48);
  h.send(g.picture(s, LayoutSpec(), random_knobs(h)));
  const size_t offered = h.records_pending();
  h.run(300);
  h.check(h.records_pending() == offered, "records taken with CODER_ENABLE 0");
  h.write(reg::kControl, reg::kCoderEnable);
  h.request(random_requests(h, 10, 0));
  const size_t requests = h.requests_pending();
  h.run(300);
  h.check(h.requests_pending() == requests, "requests taken with ESTIMATOR_ENABLE 0");
  h.write(reg::kControl, reg::kCoderEnable | reg::kEstimatorEnable);
  h.drain();

  // SLICE_DONE raises the interrupt until it is cleared
  h.write(reg::kIrqEnable, reg::kIrqSliceDone);
  h.run(3);
  h.check(h.dut().irq, "irq low with SLICE_DONE pending and enabled");
  h.write(reg::kIrqStatus, reg::kIrqSliceDone);
  h.run(3);
  h.check(!h.dut().irq, "irq high after SLICE_DONE was cleared");
  h.check_counters();

  // DROPPING from an error until the next slice record
  int ctb_x = 0;
  int ctb_y = 0;
  std::vector<Word> broken = with_error(h, kErrorCu, &ctb_x, &ctb_y);
  h.send(broken);
  h.drain();
  h.check(h.read(reg::kStatus) & reg::kDropping, "not dropping after an error");
  SliceRecord next = slice_for(h, -1, 4, 32, 32);
  h.send(g.picture(next, LayoutSpec(), random_knobs(h)));
  h.drain();
  h.check(!(h.read(reg::kStatus) & reg::kDropping), "dropping after the next slice record");
  h.write(reg::kIrqStatus, 0x7);

  // counters clear, then count again
  h.write(reg::kCounterClear, 0);
  h.check_counters();
  h.send(g.picture(next, LayoutSpec(), random_knobs(h)));
  h.request(random_requests(h, 20, 10));
  end_checks(h);
}

struct RecordFile {
  std::vector<Word> records;
  std::vector<Word> requests;
  std::vector<SubstreamResult> reference;
};

RecordFile read_record_file(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw TestFailure("no record file " + path);
  RecordFile result;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string tag;
    fields >> tag;
    if (tag == "r" || tag == "e") {
      std::string digits;
      fields >> digits;
      Word word;
      if (!Word::from_hex(digits, &word)) throw TestFailure("bad record on line " + std::to_string(number));
      (tag == "r" ? result.records : result.requests).push_back(word);
    } else if (tag == "s") {
      SubstreamResult sub;
      int end_slice = 0;
      int error = 0;
      std::string bytes;
      fields >> end_slice >> error >> bytes;
      sub.end_slice = end_slice;
      sub.error = error;
      for (size_t i = 0; i + 1 < bytes.size(); i += 2) {
        sub.bytes.push_back(uint8_t(std::strtoul(bytes.substr(i, 2).c_str(), nullptr, 16)));
      }
      result.reference.push_back(sub);
    } else {
      throw TestFailure("unknown line " + std::to_string(number));
    }
  }
  return result;
}

// the model against the reference encoder's substreams, where the file gives them
void check_reference(Harness& h, const RecordFile& file) {
  if (file.reference.empty()) return;
  CoderModel model;
  for (const Word& word : file.records) model.accept(word);
  if (file.reference.size() != model.substreams.size()) {
    h.fail("the model makes " + std::to_string(model.substreams.size()) +
           " substreams, the reference " + std::to_string(file.reference.size()));
  }
  for (size_t i = 0; i < file.reference.size() && i < model.substreams.size(); ++i) {
    if (file.reference[i].bytes != model.substreams[i].bytes ||
        file.reference[i].end_slice != model.substreams[i].end_slice) {
      h.fail("model substream " + std::to_string(i) + " differs from the reference");
    }
  }
}

// records from a file, with the reference encoder's substreams where the file gives them
void test_file(Harness& h) {
  const RecordFile file = read_record_file(h.options().records);
  check_reference(h, file);
  h.send(file.records);
  h.request(file.requests);
  end_checks(h);
  if (!h.options().output.empty()) h.write_output(h.options().output);
}

// Real-time rate of the plan, 4320p30 at the Level 6.1 High tier rate of 480 Mbit/s, in output
// bits per cycle at the motion-estimation block's 1,975 cycles per CTU
constexpr double kRateBudgetBitsPerCtu = 480e6 / (30.0 * 120 * 68);
constexpr double kRateBudgetBitsPerCycle = kRateBudgetBitsPerCtu / 1975;
constexpr int kOutputWordBytes = 4;

// Bins per cycle of a reference encoder stream, from the first record accepted to the last
// byte, with a record offered every cycle and the output and report streams always ready.
// Also printed are the most bins per cycle that the stream's content allows, its bins over the
// fewest cycles in which its bytes can leave at one output word a cycle, and the output bits
// per cycle beside the real-time rate.
void test_stream_throughput(Harness& h) {
  const RecordFile file = read_record_file(h.options().records);
  check_reference(h, file);
  h.set_record_idle(0);
  h.set_output(100, 0);
  h.set_report(100, 0);

  int qp_low = 64;
  int qp_high = -64;
  for (const Word& word : file.records) {
    if (kind_of(word) != kKindSlice) continue;
    const int qp = SliceRecord::unpack(word).slice_qp;
    qp_low = std::min(qp_low, qp);
    qp_high = std::max(qp_high, qp);
  }

  h.drain();
  const BinCounts before = h.model().bins;
  const uint64_t bytes_before = h.bytes_seen;
  h.records_accepted = 0;
  h.send(file.records);
  h.drain();
  const BinCounts after = h.model().bins;
  const uint64_t cycles = h.last_output_cycle - h.first_record_cycle + 1;
  const uint64_t context = after.context - before.context;
  const uint64_t bypass = after.bypass - before.bypass;
  const uint64_t terminate = after.terminate - before.terminate;
  const uint64_t bins = context + bypass + terminate;
  const uint64_t bytes = h.bytes_seen - bytes_before;
  const double rate = double(bins) / double(cycles);
  const uint64_t fewest_cycles = (bytes + kOutputWordBytes - 1) / kOutputWordBytes;
  const double bound = fewest_cycles ? double(bins) / double(fewest_cycles) : 0;
  std::printf("%s: slice QP %d to %d, %llu records, %llu bytes, %llu bins in %llu cycles, "
              "%.3f bins per cycle (context %llu, bypass %llu, terminate %llu), bound of its "
              "bytes at %d a cycle %.3f bins per cycle, %.3f output bits per cycle (real-time "
              "rate %.3f)\n",
              h.options().name.c_str(), qp_low, qp_high,
              (unsigned long long)h.records_accepted, (unsigned long long)bytes,
              (unsigned long long)bins, (unsigned long long)cycles, rate,
              (unsigned long long)context, (unsigned long long)bypass,
              (unsigned long long)terminate, kOutputWordBytes, bound,
              8.0 * double(bytes) / double(cycles), kRateBudgetBitsPerCycle);
  if (rate < h.options().target) {
    char text[96];
    std::snprintf(text, sizeof text, "coding throughput %.3f bins per cycle, target %.2f", rate,
                  h.options().target);
    h.fail(text);
  }
  end_checks(h);
}

// writes a generated stream and the model's substreams as a record file
void write_file(Harness& h) {
  const Options& o = h.options();
  std::ofstream out(o.write);
  if (!out) throw TestFailure("cannot write " + o.write);
  CoderModel model;
  out << "# generated with seed " << o.seed << "\n";
  for (int i = 0; i < o.slices; ++i) {
    SliceRecord s = slice_for(h, o.slice_type, o.log2_ctb, o.width, o.height);
    Knobs knobs = random_knobs(h);
    knobs.random_ignored = false;
    for (const Word& word : h.generator().picture(s, random_layout(h, s), knobs)) {
      model.accept(word);
      out << "r " << word.hex() << "\n";
    }
  }
  for (const SubstreamResult& sub : model.substreams) {
    out << "s " << sub.end_slice << " " << sub.error << " ";
    char digits[4];
    for (uint8_t byte : sub.bytes) {
      std::snprintf(digits, sizeof digits, "%02x", byte);
      out << digits;
    }
    out << "\n";
  }
}

}  // namespace

TestFunction find_test(const std::string& name) {
  static const std::pair<const char*, TestFunction> kTests[] = {
      {"regs", test_regs},
      {"first_intra", test_first_intra},
      {"random", test_random},
      {"all_skip", test_all_skip},
      {"max_levels", test_max_levels},
      {"pcm", test_pcm},
      {"wpp_narrow", test_wpp_narrow},
      {"tiles", test_tiles},
      {"dependent", test_dependent},
      {"mid_row", test_mid_row},
      {"qp_extremes", test_qp_extremes},
      {"last_leaf", test_last_leaf},
      {"errors", test_errors},
      {"parity_last", test_parity_last},
      {"abort", test_abort},
      {"reset", test_reset},
      {"estimate_random", test_estimate_random},
      {"estimate_snapshot", test_estimate_snapshot},
      {"estimate_throughput", test_estimate_throughput},
      {"estimate_errors", test_estimate_errors},
      {"estimate_corners", test_estimate_corners},
      {"counter_clear", test_counter_clear},
      {"error_clear", test_error_clear},
      {"record_kinds", test_record_kinds},
      {"throughput", test_throughput},
      {"stream_throughput", test_stream_throughput},
      {"control", test_control},
      {"file", test_file},
      {"write_file", write_file},
      {"min_cu", test_min_cu},
      {"deep_inter", test_deep_inter},
      {"wide_picture", test_wide_picture},
      {"error_ctu_address", test_error_ctu_address},
      {"abort_capture", test_abort_capture},
  };
  for (const auto& test : kTests) {
    if (name == test.first) return test.second;
  }
  return nullptr;
}

