#include <cstdlib>

#include "cabac_model.h"

namespace cabac {

namespace {

// bins held back until a record has passed every check
class BinBuffer : public BinSink {
 public:
  struct Bin {
    int kind;  // 0 context, 1 bypass, 2 terminate
    int index;
    int value;
  };
  void context(int index, int bin) override { bins.push_back({0, index, bin}); }
  void bypass(int bin) override { bins.push_back({1, 0, bin}); }
  void terminate(int bin) override { bins.push_back({2, 0, bin}); }
  void replay(BinSink* sink) const {
    for (const Bin& bin : bins) {
      if (bin.kind == 0) sink->context(bin.index, bin.value);
      else if (bin.kind == 1) sink->bypass(bin.value);
      else sink->terminate(bin.value);
    }
  }
  std::vector<Bin> bins;
};

void exp_golomb(BinSink* sink, int value, int k) {
  while (value >= (1 << k)) {
    sink->bypass(1);
    value -= 1 << k;
    ++k;
  }
  sink->bypass(0);
  sink->bypass_bits(uint32_t(value), k);
}

void truncated_unary_bypass(BinSink* sink, int value, int max) {
  for (int i = 0; i < value; ++i) sink->bypass(1);
  if (value < max) sink->bypass(0);
}

void code_cu_qp_delta(BinSink* sink, int delta) {
  const int magnitude = std::abs(delta);
  const int prefix = magnitude < 5 ? magnitude : 5;
  for (int bin = 0; bin < prefix; ++bin) sink->context(kCtxCuQpDelta + (bin ? 1 : 0), 1);
  if (prefix < 5) sink->context(kCtxCuQpDelta + (prefix ? 1 : 0), 0);
  if (magnitude >= 5) exp_golomb(sink, magnitude - 5, 0);
  if (magnitude > 0) sink->bypass(delta < 0);
}

}  // namespace

CoderModel::CoderModel() : encoder_(&writer_) { encoder_.contexts = &contexts_; }

void CoderModel::reset() {
  *this = CoderModel();
  encoder_.bind(&writer_);
  encoder_.contexts = &contexts_;
}

void CoderModel::raise(int kind) {
  errors.push_back({kind, last_ctb_x_, last_ctb_y_, records});
  if (substream_open_) {
    if (!encoder_.started()) encoder_.start();
    encoder_.terminate(1);
    close_substream(true, true, kind == kErrorAbort);
  }
  cb_stack_.clear();
  trafo_stack_.clear();
  blocks_.clear();
  pcm_records_left_ = 0;
  residual_ = ResidualBlock();
  pu_record_due_ = false;
  state_ = State::kDropping;
}

void CoderModel::abort() {
  ++cover["error abort"];
  encoder_.trace = tracing ? &trace_ : nullptr;
  raise(kErrorAbort);
}

void CoderModel::start_substream() {
  writer_.take();
  trace_.clear();
  encoder_.start();
  substream_open_ = true;
}

void CoderModel::close_substream(bool error, bool end_slice, bool aborted) {
  SubstreamResult result;
  result.bytes = writer_.take();
  result.error = error;
  result.end_slice = end_slice;
  result.aborted = aborted;
  result.slice_index = slices;
  result.init_type = slice_.init_type();
  result.trace.swap(trace_);
  trace_.clear();
  substreams.push_back(std::move(result));
  substream_open_ = false;
  bins = encoder_.counts;
}

int CoderModel::accept(const Word& word) {
  ++records;
  encoder_.record = records;
  encoder_.trace = tracing ? &trace_ : nullptr;
  if (tracing) history.push_back(word);
  const int kind = kind_of(word);
  int error = kErrorNone;

  // a CTU record names its own CTB in ERROR_INFO, also where it is not expected or dropped
  if (kind == kKindCtu) {
    const CtuRecord ctu = CtuRecord::unpack(word);
    last_ctb_x_ = ctu.ctb_x;
    last_ctb_y_ = ctu.ctb_y;
  }

  if (state_ == State::kDropping && kind != kKindSlice) return kErrorNone;

  const bool known = kind >= kKindSlice && kind <= kKindPu;
  if (!known) {
    error = kErrorRecord;
  } else if (state_ == State::kExpectSlice || state_ == State::kDropping) {
    if (kind != kKindSlice) {
      error = kErrorRecord;
    } else {
      const SliceRecord slice = SliceRecord::unpack(word);
      error = check_slice(slice);
      if (!error) start_slice(slice);
    }
  } else if (state_ == State::kExpectCtu) {
    if (kind != kKindCtu) {
      error = kErrorRecord;
    } else {
      const CtuRecord ctu = CtuRecord::unpack(word);
      error = check_ctu(ctu);
      if (!error) code_ctu(ctu);
    }
  } else if (state_ == State::kExpectCu) {
    if (kind != kKindCu) {
      error = kErrorRecord;
    } else {
      const CuRecord cu = CuRecord::unpack(word);
      error = check_cu(cu);
      if (!error) code_cu(cu);
    }
  } else if (pu_record_due_) {
    if (kind != kKindPu) {
      error = kErrorRecord;
    } else {
      const PuRecord pu = PuRecord::unpack(word);
      const int half = 1 << (cu_.log2_cb_size - 1);
      pu_record_due_ = false;
      code_pu(pu.pu[0], half, half);
      code_pu(pu.pu[1], half, half);
      code_rest_of_cu(false);
    }
  } else if (pcm_records_left_ > 0) {
    if (kind != kKindPcm) {
      error = kErrorRecord;
    } else {
      const PcmRecord pcm = PcmRecord::unpack(word);
      for (int i = 0; i < 16 && !error; ++i) {
        const int index = pcm_samples_done_ + i;
        const int depth = index < pcm_size_ * pcm_size_ ? slice_.pcm_bit_depth_luma
                                                        : slice_.pcm_bit_depth_chroma;
        if (pcm.sample[i] >= (1 << depth)) error = kErrorPcm;
      }
      if (!error) code_pcm(pcm);
    }
  } else if (residual_.active()) {
    if (kind != kKindGroup) {
      error = kind == kKindPcm ? kErrorPcm : kErrorRecord;
    } else {
      const GroupRecord group = GroupRecord::unpack(word);
      error = residual_.check(group);
      if (!error) {
        const bool done = residual_.code(group, &encoder_);
        if (done) next_block_or_finish();
      }
    }
  } else {
    if (kind != kKindTu) {
      error = kind == kKindPcm ? kErrorPcm : kErrorRecord;
    } else {
      const TuRecord tu = TuRecord::unpack(word);
      error = check_tu(tu);
      if (!error) code_tu(tu);
    }
  }

  // a PCM record where no PCM CU expects one is a PCM error wherever it lands
  if (error == kErrorRecord && kind == kKindPcm) error = kErrorPcm;
  if (error) {
    ++cover[std::string("error ") + error_name(error)];
    raise(error);
  }
  bins = encoder_.counts;
  return error;
}

// slice

int CoderModel::check_slice(const SliceRecord& s) const {
  auto inside = [](int value, int low, int high) { return value >= low && value <= high; };
  bool ok = inside(s.slice_type, 0, 2) && inside(s.slice_qp, -12, 51) &&
            inside(s.bit_depth_luma, 8, 10) && inside(s.bit_depth_chroma, 8, 10) &&
            inside(s.log2_ctb_size, 4, 6) && inside(s.log2_min_cb_size, 3, s.log2_ctb_size) &&
            inside(s.log2_min_tb_size, 2, 5) && s.log2_min_tb_size < s.log2_min_cb_size &&
            inside(s.log2_max_tb_size, s.log2_min_tb_size,
                   s.log2_ctb_size < 5 ? s.log2_ctb_size : 5) &&
            inside(s.max_transform_depth_inter, 0, 4) &&
            inside(s.max_transform_depth_intra, 0, 4) &&
            inside(s.log2_min_cu_qp_delta_size, s.log2_min_cb_size, s.log2_ctb_size) &&
            inside(s.pic_width, 16, 8192) && inside(s.pic_height, 16, 4320) &&
            s.pic_width % (1 << s.log2_min_cb_size) == 0 &&
            s.pic_height % (1 << s.log2_min_cb_size) == 0;
  if (s.pcm_enabled) {
    ok = ok && inside(s.log2_min_pcm_cb_size, 3, 5) &&
         inside(s.log2_max_pcm_cb_size, s.log2_min_pcm_cb_size, 5) &&
         inside(s.pcm_bit_depth_luma, 1, s.bit_depth_luma) &&
         inside(s.pcm_bit_depth_chroma, 1, s.bit_depth_chroma);
  }
  if (s.slice_type != kSliceI) {
    ok = ok && inside(s.max_num_merge_cand, 1, 5) && inside(s.num_ref_idx_l0_active, 1, 15);
  }
  if (s.slice_type == kSliceB) ok = ok && inside(s.num_ref_idx_l1_active, 1, 15);
  return ok ? kErrorNone : kErrorSlice;
}

void CoderModel::start_slice(const SliceRecord& slice) {
  slice_ = slice;
  slice_valid_ = true;
  ++slices;
  const int width = (slice.pic_width + 7) / 8;
  const int height = (slice.pic_height + 7) / 8;
  if (width != map_width_ || depth_map_.size() != size_t(width) * height) {
    map_width_ = width;
    depth_map_.assign(size_t(width) * height, 0);
    skip_map_.assign(size_t(width) * height, 0);
  }
  first_ctu_of_slice_ = true;
  first_ctu_of_substream_ = true;
  state_ = State::kExpectCtu;
}

// CTU

int CoderModel::check_ctu(const CtuRecord& ctu) const {
  if (ctu.ctb_x >= slice_.width_in_ctbs() || ctu.ctb_y >= slice_.height_in_ctbs()) {
    return kErrorCtu;
  }
  const int width = slice_.width_in_ctbs();
  if (!first_ctu_of_substream_ &&
      ctu.ctb_y * width + ctu.ctb_x <= previous_y_ * width + previous_x_) {
    return kErrorCtu;
  }
  if (first_ctu_of_slice_ && ctu.action == kContinue) return kErrorCtu;
  if (!first_ctu_of_slice_ && first_ctu_of_substream_ && ctu.action != kInitialize &&
      ctu.action != kSynchronize) {
    return kErrorCtu;
  }
  if (!first_ctu_of_substream_ && ctu.action != kContinue) return kErrorCtu;
  if (ctu.end_kind > kEndSlice) return kErrorCtu;

  // SAO parameters that are coded
  if (slice_.sao_luma || slice_.sao_chroma) {
    const bool merge_left = ctu.ctb_x > 0 && ctu.left_available && ctu.sao_merge_left;
    const bool merge_up =
        !merge_left && ctu.ctb_y > 0 && ctu.above_available && ctu.sao_merge_up;
    if (!merge_left && !merge_up) {
      for (int c = 0; c < 3; ++c) {
        if ((c == 0 && !slice_.sao_luma) || (c > 0 && !slice_.sao_chroma)) continue;
        const SaoParams& p = ctu.sao[c];
        if (p.type_idx > 2) return kErrorCtu;
        if (c == 2 && (p.type_idx != ctu.sao[1].type_idx ||
                       (p.type_idx == 2 && p.eo_class != ctu.sao[1].eo_class))) {
          return kErrorCtu;
        }
        if (p.type_idx == 0) continue;
        const int depth = c == 0 ? slice_.bit_depth_luma : slice_.bit_depth_chroma;
        const int max = (1 << ((depth < 10 ? depth : 10) - 5)) - 1;
        for (int i = 0; i < 4; ++i) {
          if (p.offset_abs[i] > max) return kErrorCtu;
        }
      }
    }
  }
  return kErrorNone;
}

void CoderModel::apply_action(int action) {
  static const char* const kActions[] = {"action continue", "action initialize",
                                         "action synchronize", "action restore"};
  ++cover[kActions[action & 3]];
  if (action == kSynchronize && !wpp_valid_) ++cover["synchronize from an empty store"];
  if (action == kRestore && !dependent_valid_) ++cover["restore from an empty store"];
  const ContextTable initial = init_table(slice_.init_type(), slice_.slice_qp);
  if (action == kInitialize) contexts_ = initial;
  else if (action == kSynchronize) contexts_ = wpp_valid_ ? wpp_store_ : initial;
  else if (action == kRestore) contexts_ = dependent_valid_ ? dependent_store_ : initial;
}

void CoderModel::code_ctu(const CtuRecord& ctu) {
  ctu_ = ctu;
  if (first_ctu_of_substream_) start_substream();
  apply_action(ctu.action);
  code_sao(ctu);

  const int size = 1 << slice_.log2_ctb_size;
  cb_stack_.clear();
  cb_stack_.push_back({ctu.ctb_x * size, ctu.ctb_y * size, slice_.log2_ctb_size, 0});
  state_ = State::kExpectCu;
}

void CoderModel::code_sao(const CtuRecord& ctu) {
  if (!slice_.sao_luma && !slice_.sao_chroma) return;
  ++cover["ctb " + std::to_string(1 << slice_.log2_ctb_size) + " with SAO"];
  BinSink* sink = &encoder_;
  bool merge_left = false;
  bool merge_up = false;
  if (ctu.ctb_x > 0 && ctu.left_available) {
    merge_left = ctu.sao_merge_left;
    sink->context(kCtxSaoMerge, merge_left);
  }
  if (ctu.ctb_y > 0 && ctu.above_available && !merge_left) {
    merge_up = ctu.sao_merge_up;
    sink->context(kCtxSaoMerge, merge_up);
  }
  if (merge_left) ++cover["sao merge left"];
  if (merge_up) ++cover["sao merge up"];
  if (merge_left || merge_up) return;
  for (int c = 0; c < 3; ++c) {
    if ((c == 0 && !slice_.sao_luma) || (c > 0 && !slice_.sao_chroma)) continue;
    const SaoParams& p = ctu.sao[c];
    const int type = c == 2 ? ctu.sao[1].type_idx : p.type_idx;
    if (c < 2) {
      sink->context(kCtxSaoType, type != 0);
      if (type != 0) sink->bypass(type == 2);
    }
    if (type == 0) continue;
    ++cover[std::string(type == 1 ? "sao band" : "sao edge") + (c ? " chroma" : " luma")];
    const int depth = c == 0 ? slice_.bit_depth_luma : slice_.bit_depth_chroma;
    const int max = (1 << ((depth < 10 ? depth : 10) - 5)) - 1;
    for (int i = 0; i < 4; ++i) {
      if (p.offset_abs[i] == max) ++cover["sao offset at its maximum"];
      truncated_unary_bypass(sink, p.offset_abs[i], max);
    }
    if (type == 1) {
      for (int i = 0; i < 4; ++i) {
        if (p.offset_abs[i] != 0) sink->bypass((p.offset_sign >> i) & 1);
      }
      sink->bypass_bits(uint32_t(p.band_position), 5);
    } else if (c < 2) {
      sink->bypass_bits(uint32_t(p.eo_class), 2);
    }
  }
}

// CU

int CoderModel::part_count(int part_mode) const {
  return part_mode == kPart2Nx2N ? 1 : (part_mode == kPartNxN ? 4 : 2);
}

void CoderModel::pu_size(int part_mode, int index, int size, int* width, int* height) const {
  const int quarter = size / 4;
  *width = size;
  *height = size;
  switch (part_mode) {
    case kPart2NxN: *height = size / 2; break;
    case kPartNx2N: *width = size / 2; break;
    case kPartNxN: *width = *height = size / 2; break;
    case kPart2NxnU: *height = index == 0 ? quarter : size - quarter; break;
    case kPart2NxnD: *height = index == 0 ? size - quarter : quarter; break;
    case kPartnLx2N: *width = index == 0 ? quarter : size - quarter; break;
    case kPartnRx2N: *width = index == 0 ? size - quarter : quarter; break;
    default: break;
  }
}

int CoderModel::check_cu(const CuRecord& cu) const {
  if (cb_stack_.empty()) return kErrorRecord;
  const CbNode& node = cb_stack_.back();
  const int x = cu.x * 8;
  const int y = cu.y * 8;
  const int size = 1 << cu.log2_cb_size;
  if (x != node.x || y != node.y) return kErrorCu;
  if (cu.log2_cb_size < slice_.log2_min_cb_size || cu.log2_cb_size > node.log2_size) {
    return kErrorCu;
  }
  if (x + size > slice_.pic_width || y + size > slice_.pic_height) return kErrorCu;

  const bool skip = slice_.slice_type != kSliceI && cu.cu_skip;
  if (skip) return kErrorNone;
  const bool intra = slice_.slice_type == kSliceI || cu.pred_mode_intra;
  const bool at_min = cu.log2_cb_size == slice_.log2_min_cb_size;
  if (intra) {
    if (cu.part_mode != kPart2Nx2N && !(at_min && cu.part_mode == kPartNxN)) return kErrorCu;
  } else {
    const bool amp = cu.part_mode >= kPart2NxnU;
    if (cu.part_mode == kPartNxN && !(at_min && cu.log2_cb_size > 3)) return kErrorCu;
    if (amp && (at_min || !slice_.amp_enabled)) return kErrorCu;
  }
  const bool pcm_coded = intra && cu.part_mode == kPart2Nx2N && slice_.pcm_enabled &&
                         cu.log2_cb_size >= slice_.log2_min_pcm_cb_size &&
                         cu.log2_cb_size <= slice_.log2_max_pcm_cb_size;
  if (cu.pcm_flag && !pcm_coded) return kErrorCu;
  if (cu.pcm_flag) return kErrorNone;
  if (!intra && slice_.slice_type == kSliceB) {
    for (int i = 0; i < part_count(cu.part_mode) && i < 2; ++i) {
      int width;
      int height;
      pu_size(cu.part_mode, i, size, &width, &height);
      if (!cu.pu[i].merge_flag && width + height == 12 && cu.pu[i].inter_pred_idc == kPredBi) {
        return kErrorCu;
      }
    }
  }
  const bool root_inferred = intra || (cu.part_mode == kPart2Nx2N && cu.pu[0].merge_flag);
  if (root_inferred && !cu.rqt_root_cbf) return kErrorCu;
  return kErrorNone;
}

void CoderModel::split_cu_flag(const CbNode& node, int value) {
  const int ctb_mask = (1 << slice_.log2_ctb_size) - 1;
  int increment = 0;
  const bool left = (node.x & ctb_mask) ? true : (node.x > 0 && ctu_.left_available);
  const bool above = (node.y & ctb_mask) ? true : (node.y > 0 && ctu_.above_available);
  if (left && depth_map_[size_t(node.y / 8) * map_width_ + (node.x - 1) / 8] > node.depth) {
    ++increment;
  }
  if (above && depth_map_[size_t((node.y - 1) / 8) * map_width_ + node.x / 8] > node.depth) {
    ++increment;
  }
  encoder_.context(kCtxSplitCu + increment, value);
}

void CoderModel::code_cu(const CuRecord& cu) {
  BinSink* sink = &encoder_;
  const int min_cb = slice_.log2_min_cb_size;

  // quadtree nodes that start at this CU, from the largest
  CbNode node = cb_stack_.back();
  cb_stack_.pop_back();
  auto node_inside = [&](const CbNode& n) {
    const int size = 1 << n.log2_size;
    return n.x + size <= slice_.pic_width && n.y + size <= slice_.pic_height;
  };
  while (node.log2_size > cu.log2_cb_size) {
    if (slice_.cu_qp_delta_enabled && node.log2_size >= slice_.log2_min_cu_qp_delta_size) {
      qp_delta_coded_ = false;
    }
    if (node_inside(node)) split_cu_flag(node, 1);
    const int half = 1 << (node.log2_size - 1);
    for (int i = 3; i >= 1; --i) {
      const CbNode child = {node.x + (i & 1) * half, node.y + (i >> 1) * half, node.log2_size - 1,
                            node.depth + 1};
      if (child.x < slice_.pic_width && child.y < slice_.pic_height) cb_stack_.push_back(child);
    }
    node = {node.x, node.y, node.log2_size - 1, node.depth + 1};
  }
  if (slice_.cu_qp_delta_enabled && node.log2_size >= slice_.log2_min_cu_qp_delta_size) {
    qp_delta_coded_ = false;
  }
  if (node.log2_size > min_cb) split_cu_flag(node, 0);

  // neighbour state of the CU
  cu_ = cu;
  const int ctb_mask = (1 << slice_.log2_ctb_size) - 1;
  const bool left = (node.x & ctb_mask) ? true : (node.x > 0 && ctu_.left_available);
  const bool above = (node.y & ctb_mask) ? true : (node.y > 0 && ctu_.above_available);
  const bool skip = slice_.slice_type != kSliceI && cu.cu_skip;
  const int size = 1 << cu.log2_cb_size;
  const int ct_depth = node.depth;

  if (slice_.transquant_bypass_enabled) sink->context(kCtxTransquantBypass, cu.transquant_bypass);
  cu_bypass_ = slice_.transquant_bypass_enabled && cu.transquant_bypass;
  if (slice_.slice_type != kSliceI) {
    int increment = 0;
    if (left && skip_map_[size_t(node.y / 8) * map_width_ + (node.x - 1) / 8]) ++increment;
    if (above && skip_map_[size_t((node.y - 1) / 8) * map_width_ + node.x / 8]) ++increment;
    sink->context(kCtxCuSkip + increment, skip);
  }
  for (int yy = node.y / 8; yy < (node.y + size) / 8; ++yy) {
    for (int xx = node.x / 8; xx < (node.x + size) / 8; ++xx) {
      depth_map_[size_t(yy) * map_width_ + xx] = uint8_t(ct_depth);
      skip_map_[size_t(yy) * map_width_ + xx] = skip;
    }
  }

  const char* const kTypes[] = {"B", "P", "I"};
  ++cover[std::string(kTypes[slice_.slice_type]) + " CU " + std::to_string(size) +
          (skip ? " skip" : "")];
  if (cu_bypass_) ++cover["transquant bypass"];
  if (skip) {
    if (slice_.max_num_merge_cand > 1) {
      const int max = slice_.max_num_merge_cand - 1;
      const int value = cu.pu[0].merge_idx;
      sink->context(kCtxMergeIdx, value > 0);
      if (value > 0) truncated_unary_bypass(sink, value - 1, max - 1);
    }
    finish_cu();
    return;
  }

  const bool intra = slice_.slice_type == kSliceI || cu.pred_mode_intra;
  cu_intra_ = intra;
  if (slice_.slice_type != kSliceI) sink->context(kCtxPredMode, intra);
  const int part = cu.part_mode;
  const bool at_min = cu.log2_cb_size == min_cb;
  static const char* const kParts[] = {"2Nx2N", "2NxN", "Nx2N", "NxN", "2NxnU", "2NxnD", "nLx2N", "nRx2N"};
  ++cover[std::string(intra ? "intra " : "inter ") + kParts[part] + (at_min ? " at MinCb" : "")];
  if (intra) {
    if (at_min) sink->context(kCtxPartMode, part == kPart2Nx2N);
  } else {
    sink->context(kCtxPartMode, part == kPart2Nx2N);
    if (part != kPart2Nx2N) {
      const bool horizontal = part == kPart2NxN || part == kPart2NxnU || part == kPart2NxnD;
      if (at_min) {
        sink->context(kCtxPartMode + 1, horizontal);
        if (!horizontal && cu.log2_cb_size > 3) sink->context(kCtxPartMode + 2, part == kPartNx2N);
      } else {
        sink->context(kCtxPartMode + 1, horizontal);
        if (slice_.amp_enabled) {
          const bool symmetric = part == kPart2NxN || part == kPartNx2N;
          sink->context(kCtxPartMode + 3, symmetric);
          if (!symmetric) sink->bypass(part == kPart2NxnD || part == kPartnRx2N);
        }
      }
    }
  }

  if (intra) {
    const bool pcm_coded = part == kPart2Nx2N && slice_.pcm_enabled &&
                           cu.log2_cb_size >= slice_.log2_min_pcm_cb_size &&
                           cu.log2_cb_size <= slice_.log2_max_pcm_cb_size;
    if (pcm_coded) sink->terminate(cu.pcm_flag);
    if (cu.pcm_flag) {
      ++cover["PCM " + std::to_string(size) + " at bit depth " + std::to_string(slice_.bit_depth_luma)];
      writer_.align_zero();
      pcm_size_ = size;
      pcm_samples_done_ = 0;
      pcm_records_left_ = 3 * size * size / 32;
      state_ = State::kInCu;
      return;
    }
    const int parts = part == kPartNxN ? 4 : 1;
    for (int i = 0; i < parts; ++i) {
      sink->context(kCtxPrevIntraLuma, (cu.prev_intra_luma_pred_flag >> i) & 1);
    }
    for (int i = 0; i < parts; ++i) {
      if ((cu.prev_intra_luma_pred_flag >> i) & 1) {
        truncated_unary_bypass(sink, cu.mpm_idx[i], 2);
      } else {
        sink->bypass_bits(uint32_t(cu.rem_intra_luma_pred_mode[i]), 5);
      }
    }
    sink->context(kCtxIntraChroma, cu.intra_chroma_pred_mode != 4);
    if (cu.intra_chroma_pred_mode != 4) sink->bypass_bits(uint32_t(cu.intra_chroma_pred_mode), 2);
  } else {
    inter_ct_depth_ = ct_depth;
    for (int i = 0; i < part_count(part) && i < 2; ++i) {
      int width;
      int height;
      pu_size(part, i, size, &width, &height);
      code_pu(cu.pu[i], width, height);
    }
  }
  cu_x_ = node.x % (1 << slice_.log2_ctb_size);
  cu_y_ = node.y % (1 << slice_.log2_ctb_size);
  if (!intra && part == kPartNxN) {
    pu_record_due_ = true;
    state_ = State::kInCu;
    return;
  }
  code_rest_of_cu(intra);
}

// rqt_root_cbf and the transform tree
void CoderModel::code_rest_of_cu(bool intra) {
  BinSink* sink = &encoder_;
  const CuRecord& cu = cu_;
  const int part = cu.part_mode;
  bool root = true;
  if (!intra && !(part == kPart2Nx2N && cu.pu[0].merge_flag)) {
    sink->context(kCtxRqtRootCbf, cu.rqt_root_cbf);
    root = cu.rqt_root_cbf;
  }
  if (!root) {
    finish_cu();
    return;
  }

  intra_split_ = intra && part == kPartNxN;
  inter_split_ = !intra && slice_.max_transform_depth_inter == 0 && part != kPart2Nx2N;
  max_trafo_depth_ = intra ? slice_.max_transform_depth_intra + (intra_split_ ? 1 : 0)
                           : slice_.max_transform_depth_inter;
  trafo_stack_.clear();
  trafo_stack_.push_back({cu_x_, cu_y_, cu.log2_cb_size, 0, 0, 1, 1, 0, 0});
  state_ = State::kInCu;
}

void CoderModel::code_pu(const InterPu& pu, int width, int height) {
  BinSink* sink = &encoder_;
  sink->context(kCtxMergeFlag, pu.merge_flag);
  if (pu.merge_flag) {
    if (slice_.max_num_merge_cand > 1) {
      const int max = slice_.max_num_merge_cand - 1;
      sink->context(kCtxMergeIdx, pu.merge_idx > 0);
      if (pu.merge_idx > 0) truncated_unary_bypass(sink, pu.merge_idx - 1, max - 1);
    }
    return;
  }
  const int idc = slice_.slice_type == kSliceB ? pu.inter_pred_idc : kPredL0;
  if (slice_.slice_type == kSliceB) {
    if (width + height != 12) {
      sink->context(kCtxInterPredIdc + inter_ct_depth_, idc == kPredBi);
      if (idc != kPredBi) sink->context(kCtxInterPredIdc + 4, idc == kPredL1);
    } else {
      sink->context(kCtxInterPredIdc + 4, idc == kPredL1);
    }
  }
  auto ref_idx = [&](int value, int active) {
    if (active <= 1) return;
    const int max = active - 1;
    for (int bin = 0; bin < max && bin <= value; ++bin) {
      const int one = bin < value;
      if (bin < 2) sink->context(kCtxRefIdx + bin, one);
      else sink->bypass(one);
      if (!one) break;
    }
  };
  if (idc != kPredL1) {
    ref_idx(pu.ref_idx_l0, slice_.num_ref_idx_l0_active);
    code_mvd(pu.mvd_l0_x, pu.mvd_l0_y);
    sink->context(kCtxMvpFlag, pu.mvp_l0_flag);
  }
  if (idc != kPredL0) {
    ref_idx(pu.ref_idx_l1, slice_.num_ref_idx_l1_active);
    if (!(slice_.mvd_l1_zero && idc == kPredBi)) code_mvd(pu.mvd_l1_x, pu.mvd_l1_y);
    sink->context(kCtxMvpFlag, pu.mvp_l1_flag);
  }
}

void CoderModel::code_mvd(int x, int y) {
  BinSink* sink = &encoder_;
  const int ax = std::abs(x);
  const int ay = std::abs(y);
  sink->context(kCtxMvdGreater0, ax > 0);
  sink->context(kCtxMvdGreater0, ay > 0);
  if (ax > 0) sink->context(kCtxMvdGreater1, ax > 1);
  if (ay > 0) sink->context(kCtxMvdGreater1, ay > 1);
  if (ax > 0) {
    if (ax > 1) exp_golomb(sink, ax - 2, 1);
    sink->bypass(x < 0);
  }
  if (ay > 0) {
    if (ay > 1) exp_golomb(sink, ay - 2, 1);
    sink->bypass(y < 0);
  }
}

// transform tree

int CoderModel::walk_tu(const TuRecord& tu, BinSink* sink, std::vector<TrafoNode>* stack,
                        std::deque<Block>* blocks, bool* qp_coded) const {
  if (stack->empty()) return kErrorRecord;
  TrafoNode node = stack->back();
  stack->pop_back();
  if (tu.x * 4 != node.x || tu.y * 4 != node.y) return kErrorTu;
  if (tu.log2_trafo_size > node.log2_size || tu.log2_trafo_size < 2) return kErrorTu;

  int cb = 0;
  int cr = 0;
  for (;;) {
    const bool split = node.log2_size > tu.log2_trafo_size;
    const bool coded = node.log2_size <= slice_.log2_max_tb_size &&
                       node.log2_size > slice_.log2_min_tb_size &&
                       node.depth < max_trafo_depth_ && !(intra_split_ && node.depth == 0);
    const bool inferred = node.log2_size > slice_.log2_max_tb_size ||
                          (intra_split_ && node.depth == 0) || (inter_split_ && node.depth == 0);
    if (coded) sink->context(kCtxSplitTransform + 5 - node.log2_size, split);
    else if (inferred != split) return kErrorTu;

    if (node.log2_size > 2) {
      const int want_cb = split ? (tu.node_cbf_cb >> node.depth) & 1 : tu.cbf_cb;
      const int want_cr = split ? (tu.node_cbf_cr >> node.depth) & 1 : tu.cbf_cr;
      const bool cb_coded = node.depth == 0 || node.parent_cb;
      const bool cr_coded = node.depth == 0 || node.parent_cr;
      if (cb_coded) sink->context(kCtxCbfChroma + node.depth, want_cb);
      else if (want_cb) return kErrorTu;
      if (cr_coded) sink->context(kCtxCbfChroma + node.depth, want_cr);
      else if (want_cr) return kErrorTu;
      cb = cb_coded ? want_cb : 0;
      cr = cr_coded ? want_cr : 0;
    } else {
      cb = node.parent_cb;
      cr = node.parent_cr;
    }
    if (!split) break;

    const int half = 1 << (node.log2_size - 1);
    for (int i = 3; i >= 1; --i) {
      stack->push_back({node.x + (i & 1) * half, node.y + (i >> 1) * half, node.log2_size - 1,
                        node.depth + 1, i, cb, cr, node.x, node.y});
    }
    node = {node.x, node.y, node.log2_size - 1, node.depth + 1, 0, cb, cr, node.x, node.y};
  }

  if (tu.trafo_depth != node.depth) return kErrorTu;
  bool luma = true;
  if (cu_intra_ || node.depth != 0 || cb || cr) {
    sink->context(kCtxCbfLuma + (node.depth == 0 ? 1 : 0), tu.cbf_luma);
    luma = tu.cbf_luma;
  } else if (!tu.cbf_luma) {
    return kErrorTu;
  }

  if ((luma || cb || cr) && slice_.cu_qp_delta_enabled && !*qp_coded) {
    if (sink == &encoder_) ++cover[luma ? "cu_qp_delta with luma" : "cu_qp_delta with chroma only"];
    code_cu_qp_delta(sink, tu.cu_qp_delta);
    *qp_coded = true;
  }

  // residual blocks of the leaf
  auto block = [&](int c_idx, int log2, int x, int y) {
    Block b;
    b.header.c_idx = c_idx;
    b.header.log2_trafo_size = log2;
    b.header.transform_skip_enabled = slice_.transform_skip_enabled;
    b.header.transform_skip_flag = (tu.transform_skip >> c_idx) & 1;
    b.header.sign_data_hiding = slice_.sign_data_hiding;
    b.header.transquant_bypass = cu_bypass_;
    int mode = cu_.intra_chroma_mode;
    if (c_idx == 0) {
      const int half = 1 << (cu_.log2_cb_size - 1);
      const int pu = cu_.part_mode == kPartNxN
                         ? ((y - cu_y_) >= half ? 2 : 0) + ((x - cu_x_) >= half ? 1 : 0)
                         : 0;
      mode = cu_.intra_luma_mode[pu];
    }
    b.header.scan_idx = scan_idx_of(cu_intra_, log2, c_idx, mode);
    blocks->push_back(b);
  };
  if (luma) block(0, node.log2_size, node.x, node.y);
  if (node.log2_size > 2) {
    if (cb) block(1, node.log2_size - 1, node.x, node.y);
    if (cr) block(2, node.log2_size - 1, node.x, node.y);
  } else if (node.blk_idx == 3) {
    if (cb) block(1, 2, node.base_x, node.base_y);
    if (cr) block(2, 2, node.base_x, node.base_y);
  }
  return kErrorNone;
}

int CoderModel::check_tu(const TuRecord& tu) const {
  BinBuffer buffer;
  std::vector<TrafoNode> stack = trafo_stack_;
  std::deque<Block> blocks;
  bool qp_coded = qp_delta_coded_;
  return walk_tu(tu, &buffer, &stack, &blocks, &qp_coded);
}

void CoderModel::code_tu(const TuRecord& tu) {
  blocks_.clear();
  walk_tu(tu, &encoder_, &trafo_stack_, &blocks_, &qp_delta_coded_);
  next_block_or_finish();
}

void CoderModel::next_block_or_finish() {
  if (!blocks_.empty()) {
    residual_.begin(blocks_.front().header);
    residual_.cover = &cover;
    const ResidualHeader& h = blocks_.front().header;
    ++cover["residual " + std::string(h.c_idx ? "chroma " : "luma ") +
            std::to_string(1 << h.log2_trafo_size) + " scan " + std::to_string(h.scan_idx)];
    if (h.transform_skip_flag && h.transform_skip_enabled && h.log2_trafo_size == 2 &&
        !h.transquant_bypass) {
      ++cover["transform skip"];
    }
    blocks_.pop_front();
    return;
  }
  if (trafo_stack_.empty()) finish_cu();
}

void CoderModel::code_pcm(const PcmRecord& pcm) {
  for (int i = 0; i < 16; ++i) {
    const int index = pcm_samples_done_ + i;
    const int depth = index < pcm_size_ * pcm_size_ ? slice_.pcm_bit_depth_luma
                                                    : slice_.pcm_bit_depth_chroma;
    writer_.bits(uint32_t(pcm.sample[i]), depth);
    if (encoder_.trace) encoder_.trace->push_back({3, depth, pcm.sample[i], Context(), records});
    pcm_bits += uint64_t(depth);
  }
  pcm_samples_done_ += 16;
  if (--pcm_records_left_ == 0) {
    encoder_.start();
    finish_cu();
  }
}

void CoderModel::finish_cu() {
  if (!cb_stack_.empty()) {
    state_ = State::kExpectCu;
    return;
  }
  finish_ctu();
}

void CoderModel::finish_ctu() {
  ++ctus;
  static const char* const kEnds[] = {"end none", "end substream", "end slice segment", "end 3"};
  ++cover[kEnds[ctu_.end_kind & 3]];
  if (ctu_.snapshot) ++cover["snapshot"];
  if (ctu_.store_dependent) ++cover["dependent store"];
  if (ctu_.store_wpp) {
    wpp_store_ = contexts_;
    wpp_valid_ = true;
  }
  if (ctu_.store_dependent) {
    dependent_store_ = contexts_;
    dependent_valid_ = true;
  }
  if (ctu_.snapshot) snapshots.push_back(contexts_);

  encoder_.terminate(ctu_.end_kind == kEndSlice);
  if (ctu_.end_kind == kEndSubstream) encoder_.terminate(1);
  if (ctu_.end_kind != kEndNone) close_substream(false, ctu_.end_kind == kEndSlice, false);

  previous_x_ = ctu_.ctb_x;
  previous_y_ = ctu_.ctb_y;
  first_ctu_of_slice_ = false;
  first_ctu_of_substream_ = ctu_.end_kind == kEndSubstream;
  state_ = ctu_.end_kind == kEndSlice ? State::kExpectSlice : State::kExpectCtu;
}

}  // namespace cabac
