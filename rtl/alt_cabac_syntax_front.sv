module alt_cabac_syntax_front
  import alt_cabac_pkg::*;
  import alt_cabac_syntax_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 rec_valid,
    output logic                                 rec_ready,
    input  logic              [ RecordWidth-1:0] rec_data,
    input  logic                                 coder_enable,
    input  logic                                 abort,
    output logic                                 front_item_valid,
    input  logic                                 front_item_ready,
    output work_item_t                           front_item,
    output logic                                 front_residual_valid,
    input  logic                                 front_residual_ready,
    output residual_command_t                    front_residual,
    output logic                                 error_valid,
    output error_kind_e                          error_kind,
    output logic              [CtbAddrWidth-1:0] error_ctb_x,
    output logic              [CtbAddrWidth-1:0] error_ctb_y,
    output logic                                 ctu_done,
    output logic                                 dropping,
    output logic                                 front_idle
);

  localparam int unsigned PcmCountWidth = 7;

  typedef enum logic [2:0] {
    PhaseSlice = 3'd0,
    PhaseCtu = 3'd1,
    PhaseCu = 3'd2,
    PhasePcm = 3'd3,
    PhaseTu = 3'd4,
    PhaseGroup = 3'd5,
    PhasePu = 3'd6
  } phase_e;

  // walk state
  typedef struct packed {
    phase_e phase;
    logic dropping;
    logic first_of_slice;
    logic first_of_substream;
    logic substream_open;
    logic [CtbAddrWidth-1:0] ctb_x;
    logic [CtbAddrWidth-1:0] ctb_y;
    logic left_available;
    logic above_available;
    logic [3:0] width_units;
    logic [3:0] height_units;
    ctu_end_e end_kind;
    logic store_wpp;
    logic store_dependent;
    logic snapshot;
    logic [6:0] next_cu_z;
    logic [PcmCountWidth-1:0] pcm_left;
    logic [PcmCountWidth-1:0] pcm_luma_left;
    logic [7:0] next_tu_z;
    logic [MaxTreeDepth-1:0] cb_path;
    logic [MaxTreeDepth-1:0] cr_path;
    logic qp_coded;
    logic [2:0] blocks_pending;
    logic last_leaf;
    logic [2:0] transform_skip;
    residual_header_t luma_header;
    residual_header_t chroma_header;
    logic block_open;
    residual_header_t block_header;
    logic [5:0] block_position;
    pu_info_t pu_info;
    logic pu_tree;
  } walk_t;

  // CU checks, registered a cycle before the CU updates the walk
  typedef struct packed {
    logic error;
    cu_info_t info;
    cu_state_t state;
    logic [6:0] following_z;
    logic has_pcm;
    logic has_tree;
    logic has_pu_record;
    logic skip;
    logic [1:0] cu_depth;
    logic [2:0] rel_y;
  } cu_result_t;

  walk_t walk;
  walk_t walk_next;
  logic held_valid;
  logic [HeldRecordWidth-1:0] held;
  logic queues_ready;
  logic ports_open;
  logic check;
  logic consume;
  logic reported;
  logic held_failed;
  logic cu_prepare;
  logic cu_prepared;
  cu_result_t cu_result;
  cu_result_t cu_result_next;
  slice_record_t slice;
  cu_state_t cu_state;
  logic abort_pending;
  logic abort_capture;
  logic [CtbAddrWidth-1:0] abort_x;
  logic [CtbAddrWidth-1:0] abort_y;

  slice_record_t slice_record;
  ctu_record_t ctu_record;
  cu_record_t cu_record;
  tu_record_t tu_record;
  group_record_t group_record;
  pcm_record_t pcm_record;
  pu_record_t pu_record;
  record_kind_e record_kind;

  logic abort_cut;
  logic abort_act;
  logic step;
  logic update;
  logic slice_load;
  logic cu_load;
  logic neighbour_write;
  logic error_next;
  logic error_report;
  logic ctu_report;
  logic item_valid_next;
  logic residual_valid_next;
  error_kind_e error_kind_next;
  logic [CtbAddrWidth-1:0] error_x_next;
  logic [CtbAddrWidth-1:0] error_y_next;
  logic ctu_done_next;

  logic slice_error;
  logic ctu_error;
  logic [3:0] ctu_width_units;
  logic [3:0] ctu_height_units;
  logic cu_error;
  cu_info_t cu_info;
  cu_state_t cu_state_new;
  logic [6:0] cu_following_z;
  logic cu_has_pcm;
  logic cu_has_tree;
  logic cu_has_pu_record;
  logic pu_record_error;
  logic cu_skip;
  logic [1:0] cu_depth;
  logic [2:0] cu_rel_y;
  logic tu_error;
  tu_info_t tu_info;
  logic [MaxTreeDepth-1:0] tu_cb_path;
  logic [MaxTreeDepth-1:0] tu_cr_path;
  logic tu_qp_coded;
  logic [8:0] tu_following_z;
  logic tu_last_leaf;
  logic [2:0] tu_blocks;
  residual_header_t tu_luma_header;
  residual_header_t tu_chroma_header;
  logic group_error;
  logic parity_error;
  logic [5:0] group_position;
  logic group_last;
  residual_header_t group_header;
  logic [1:0] group_component;
  logic group_first;
  logic pcm_error;
  logic [3:0] pcm_depth;
  logic [1:0] neighbour_left_depth;
  logic neighbour_left_skip;
  logic [1:0] neighbour_above_depth;
  logic neighbour_above_skip;
  logic [2:0] qp_group_mask;
  logic unused_fields;

  assign unused_fields = ^{rec_data[RecordWidth-1:HeldRecordWidth], pcm_record.kind,
                           pu_record.kind, tu_following_z[8]};

  // no record is taken in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_open <= 1'b0;
    else ports_open <= 1'b1;
  end

  // accepted record, checked from the next cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (rec_ready || consume) begin
      held_valid <= rec_valid && rec_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid && rec_ready) held <= rec_data[HeldRecordWidth-1:0];
  end

  assign slice_record = slice_record_t'(held[$bits(slice_record_t)-1:0]);
  assign ctu_record = ctu_record_t'(held[$bits(ctu_record_t)-1:0]);
  assign cu_record = cu_record_t'(held[$bits(cu_record_t)-1:0]);
  assign pu_record = pu_record_t'(held[$bits(pu_record_t)-1:0]);
  assign tu_record = tu_record_t'(held[$bits(tu_record_t)-1:0]);
  assign group_record = group_record_t'(held[$bits(group_record_t)-1:0]);
  assign pcm_record = pcm_record_t'(held[$bits(pcm_record_t)-1:0]);
  assign record_kind = record_kind_e'(held[3:0]);

  // A CU spends one cycle in the checks before it updates the walk, so that the z-order check
  // and the above line read end in registers. The held record is checked, and its error or CTU
  // end reported, in its first cycle after that, and it is consumed once both queues have room.
  // The cut of a pending abort waits for the held record.
  assign queues_ready = front_item_ready && front_residual_ready;
  assign cu_prepare = held_valid && record_kind == KindCu && !cu_prepared;
  assign check = held_valid && !cu_prepare;
  assign consume = check && queues_ready;
  assign rec_ready = ports_open && coder_enable && !abort && !abort_pending &&
      (!held_valid || consume);
  assign abort_cut = abort_pending && !held_valid;
  assign abort_act = abort_cut && queues_ready;
  assign step = check || abort_cut;
  assign update = step && queues_ready;

  alt_cabac_syntax_slice_check u_slice_check (
      .slice      (slice_record),
      .slice_error(slice_error)
  );

  alt_cabac_syntax_ctu_check u_ctu_check (
      .slice             (slice),
      .ctu               (ctu_record),
      .first_of_slice    (walk.first_of_slice),
      .first_of_substream(walk.first_of_substream),
      .substream_open    (walk.substream_open),
      .previous_x        (walk.ctb_x),
      .previous_y        (walk.ctb_y),
      .ctu_error         (ctu_error),
      .width_units       (ctu_width_units),
      .height_units      (ctu_height_units)
  );

  alt_cabac_syntax_neighbour u_neighbour (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_x          (cu_record.x),
      .read_row        (cu_rel_y),
      .above_depth     (neighbour_above_depth),
      .above_skip      (neighbour_above_skip),
      .left_depth      (neighbour_left_depth),
      .left_skip       (neighbour_left_skip),
      .write_enable    (neighbour_write),
      .write_x         (cu_record.x),
      .write_row       (cu_result.rel_y),
      .write_log2_units(2'(cu_record.log2_cb_size - 3'd3)),
      .write_depth     (cu_result.cu_depth),
      .write_skip      (cu_result.skip)
  );

  alt_cabac_syntax_cu_check u_cu_check (
      .slice              (slice),
      .cu                 (cu_record),
      .ctb_x              (walk.ctb_x),
      .ctb_y              (walk.ctb_y),
      .ctu_left_available (walk.left_available),
      .ctu_above_available(walk.above_available),
      .width_units        (walk.width_units),
      .height_units       (walk.height_units),
      .next_z             (walk.next_cu_z),
      .left_depth         (neighbour_left_depth),
      .left_skip          (neighbour_left_skip),
      .above_depth        (neighbour_above_depth),
      .above_skip         (neighbour_above_skip),
      .cu_error           (cu_error),
      .info               (cu_info),
      .state              (cu_state_new),
      .following_z        (cu_following_z),
      .has_pcm            (cu_has_pcm),
      .has_tree           (cu_has_tree),
      .has_pu_record      (cu_has_pu_record),
      .skip               (cu_skip),
      .cu_depth           (cu_depth),
      .rel_y              (cu_rel_y)
  );

  alt_cabac_syntax_tu_check u_tu_check (
      .slice             (slice),
      .cu                (cu_state),
      .tu                (tu_record),
      .next_z            (walk.next_tu_z),
      .cb_path           (walk.cb_path),
      .cr_path           (walk.cr_path),
      .qp_coded          (walk.qp_coded),
      .tu_error          (tu_error),
      .info              (tu_info),
      .following_cb_path (tu_cb_path),
      .following_cr_path (tu_cr_path),
      .following_qp_coded(tu_qp_coded),
      .following_z       (tu_following_z),
      .last_leaf         (tu_last_leaf),
      .blocks            (tu_blocks),
      .luma_header       (tu_luma_header),
      .chroma_header     (tu_chroma_header)
  );

  // block of the next group: the open one, or the first pending component
  always_comb begin
    group_first = !walk.block_open;
    group_component = walk.blocks_pending[0] ? 2'd0 : (walk.blocks_pending[1] ? 2'd1 : 2'd2);
    if (walk.block_open) begin
      group_header = walk.block_header;
    end else if (group_component == 2'd0) begin
      group_header = walk.luma_header;
    end else begin
      group_header = walk.chroma_header;
      group_header.c_idx = group_component;
      group_header.transform_skip_flag = walk.chroma_header.transform_skip_flag &&
          walk.transform_skip[group_component];
    end
  end

  alt_cabac_syntax_group_check u_group_check (
      .group            (group_record),
      .log2_size        (group_header.log2_trafo_size),
      .scan_idx         (group_header.scan_idx),
      .first            (group_first),
      .previous_position(walk.block_position),
      .hiding_enabled   (group_header.sign_data_hiding && !group_header.transquant_bypass),
      .group_error      (group_error),
      .parity_error     (parity_error),
      .position         (group_position),
      .last_group       (group_last)
  );

  // pcm samples below their bit depth's limit
  assign pcm_depth = walk.pcm_luma_left != '0 ? slice.pcm_bit_depth_luma :
      slice.pcm_bit_depth_chroma;
  always_comb begin
    pcm_error = 1'b0;
    for (int unsigned sample = 0; sample < PcmSamples; sample ++) begin
      if ((pcm_record.sample[sample] >> pcm_depth) != '0) pcm_error = 1'b1;
    end
  end

  always_comb begin
    pu_record_error = 1'b0;
    for (int unsigned pu = 0; pu < 2; pu++) begin
      if (pu_error(
              slice.slice_type,
              slice.max_num_merge_cand,
              slice.num_ref_idx_l0_active,
              slice.num_ref_idx_l1_active,
              pu_record.pu[pu].merge_flag,
              pu_record.pu[pu].merge_idx,
              pu_record.pu[pu].inter_pred_idc,
              pu_record.pu[pu].ref_idx_l0,
              pu_record.pu[pu].ref_idx_l1,
              1'b0
          )) begin
        pu_record_error = 1'b1;
      end
    end
  end

  always_comb begin
    cu_result_next.error = cu_error;
    cu_result_next.info = cu_info;
    cu_result_next.state = cu_state_new;
    cu_result_next.following_z = cu_following_z;
    cu_result_next.has_pcm = cu_has_pcm;
    cu_result_next.has_tree = cu_has_tree;
    cu_result_next.has_pu_record = cu_has_pu_record;
    cu_result_next.skip = cu_skip;
    cu_result_next.cu_depth = cu_depth;
    cu_result_next.rel_y = cu_rel_y;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cu_prepared <= 1'b0;
    end else if (cu_prepare || consume) begin
      cu_prepared <= cu_prepare;
    end
  end

  always_ff @(posedge clk) begin
    if (cu_prepare) cu_result <= cu_result_next;
  end

  assign qp_group_mask = 3'((1 << (slice.log2_min_cu_qp_delta_size - 3'd3)) - 1);

  // record walk
  always_comb begin
    logic fail;
    logic cu_end;
    error_kind_e fail_kind;
    logic [6:0] pcm_total;

    walk_next = walk;
    slice_load = 1'b0;
    cu_load = 1'b0;
    neighbour_write = 1'b0;
    error_next = 1'b0;
    error_kind_next = ErrorNone;
    error_x_next = walk.ctb_x;
    error_y_next = walk.ctb_y;
    ctu_done_next = 1'b0;
    fail = 1'b0;
    fail_kind = ErrorNone;
    cu_end = 1'b0;
    pcm_total = '0;

    item_valid_next = 1'b0;
    front_item = '0;
    front_item.record = held[ItemRecordWidth-1:0];
    front_item.end_kind = walk.end_kind;
    front_item.store_wpp = walk.store_wpp;
    front_item.store_dependent = walk.store_dependent;
    front_item.snapshot = walk.snapshot;

    residual_valid_next = 1'b0;
    front_residual = '0;
    front_residual.level = group_record.level;
    front_residual.xs = group_record.xs;
    front_residual.ys = group_record.ys;
    front_residual.header = group_header;
    front_residual.first = group_first;

    if (abort_cut) begin
      fail = 1'b1;
      fail_kind = ErrorAbort;
    end else if (check && walk.dropping) begin
      if (record_kind == KindSlice) begin
        if (slice_error) begin
          fail = 1'b1;
          fail_kind = ErrorSlice;
        end else begin
          walk_next.dropping = 1'b0;
        end
      end
    end else if (check) begin
      case (walk.phase)
        PhaseSlice: if (record_kind != KindSlice) fail = 1'b1;
        PhaseCtu: if (record_kind != KindCtu) fail = 1'b1;
        PhaseCu: if (record_kind != KindCu) fail = 1'b1;
        PhasePcm: if (record_kind != KindPcm) fail = 1'b1;
        PhaseTu: if (record_kind != KindTu) fail = 1'b1;
        PhasePu: if (record_kind != KindPu) fail = 1'b1;
        default: if (record_kind != KindGroup) fail = 1'b1;
      endcase
      fail_kind = record_kind == KindPcm ? ErrorPcm : ErrorRecord;
      if (!fail) begin
        case (record_kind)
          KindSlice: begin
            fail = slice_error;
            fail_kind = ErrorSlice;
          end
          KindCtu: begin
            fail = ctu_error;
            fail_kind = ErrorCtu;
          end
          KindCu: begin
            fail = cu_result.error;
            fail_kind = ErrorCu;
          end
          KindPu: begin
            fail = pu_record_error;
            fail_kind = ErrorCu;
          end
          KindPcm: begin
            fail = pcm_error;
            fail_kind = ErrorPcm;
          end
          KindTu: begin
            fail = tu_error;
            fail_kind = ErrorTu;
          end
          default: begin
            fail = group_error || parity_error;
            fail_kind = group_error ? ErrorGroup : ErrorParity;
          end
        endcase
      end
    end

    // Every CTU record gives the address of its own error and of later ones, also when it is
    // out of order or dropped. Only a CTU that passes its checks uses it for its CUs.
    if (check && record_kind == KindCtu) begin
      walk_next.ctb_x = ctu_record.ctb_x;
      walk_next.ctb_y = ctu_record.ctb_y;
      error_x_next = ctu_record.ctb_x;
      error_y_next = ctu_record.ctb_y;
    end

    // a slice record that ends the dropping starts a slice like any other
    if (check && !fail && record_kind == KindSlice) begin
      slice_load = consume;
      walk_next.phase = PhaseCtu;
      walk_next.first_of_slice = 1'b1;
      walk_next.first_of_substream = 1'b1;
      item_valid_next = 1'b1;
      front_item.kind = ItemSlice;
    end

    if (check && !fail && !walk.dropping) begin
      case (record_kind)
        KindCtu: begin
          walk_next.phase = PhaseCu;
          walk_next.first_of_slice = 1'b0;
          walk_next.first_of_substream = 1'b0;
          walk_next.substream_open = 1'b1;
          walk_next.left_available = ctu_record.left_available;
          walk_next.above_available = ctu_record.above_available;
          walk_next.width_units = ctu_width_units;
          walk_next.height_units = ctu_height_units;
          walk_next.end_kind = ctu_record.end_kind;
          walk_next.store_wpp = ctu_record.store_wpp;
          walk_next.store_dependent = ctu_record.store_dependent;
          walk_next.snapshot = ctu_record.snapshot;
          walk_next.next_cu_z = '0;
          item_valid_next = 1'b1;
          front_item.kind = ItemCtu;
        end
        KindCu: begin
          cu_load = consume;
          neighbour_write = consume;
          walk_next.next_cu_z = cu_result.following_z;
          if ((cu_result.state.rel_x & qp_group_mask) == '0 &&
              (cu_result.state.rel_y & qp_group_mask) == '0) begin
            walk_next.qp_coded = 1'b0;
          end
          item_valid_next = 1'b1;
          front_item.kind = ItemCu;
          front_item.info = ItemInfoWidth'(cu_result.info);
          pcm_total = 7'(1) << (2 * cu_record.log2_cb_size - 3'd4);
          walk_next.pcm_luma_left = pcm_total;
          walk_next.pcm_left = pcm_total + (pcm_total >> 1);
          walk_next.next_tu_z = '0;
          walk_next.cb_path = '0;
          walk_next.cr_path = '0;
          walk_next.pu_info.rqt_root_cbf = cu_record.rqt_root_cbf;
          walk_next.pu_info.log2_size = cu_record.log2_cb_size;
          walk_next.pu_info.cu_depth = cu_result.cu_depth;
          walk_next.pu_tree = cu_result.has_tree;
          if (cu_result.has_pcm) begin
            walk_next.phase = PhasePcm;
          end else if (cu_result.has_pu_record) begin
            walk_next.phase = PhasePu;
          end else if (cu_result.has_tree) begin
            walk_next.phase = PhaseTu;
          end else begin
            cu_end = 1'b1;
          end
        end
        KindPcm: begin
          walk_next.pcm_left = walk.pcm_left - 1'b1;
          if (walk.pcm_luma_left != '0) walk_next.pcm_luma_left = walk.pcm_luma_left - 1'b1;
          item_valid_next = 1'b1;
          front_item.kind = ItemPcm;
          front_item.info = ItemInfoWidth'({walk.pcm_left == 7'd1, 4'd0, pcm_depth});
          cu_end = walk.pcm_left == 7'd1;
        end
        KindPu: begin
          item_valid_next = 1'b1;
          front_item.kind = ItemPu;
          front_item.info = ItemInfoWidth'(walk.pu_info);
          if (walk.pu_tree) begin
            walk_next.phase = PhaseTu;
          end else begin
            cu_end = 1'b1;
          end
        end
        KindTu: begin
          walk_next.next_tu_z = tu_following_z[7:0];
          walk_next.cb_path = tu_cb_path;
          walk_next.cr_path = tu_cr_path;
          walk_next.qp_coded = tu_qp_coded;
          walk_next.blocks_pending = tu_blocks;
          walk_next.last_leaf = tu_last_leaf;
          walk_next.luma_header = tu_luma_header;
          walk_next.chroma_header = tu_chroma_header;
          walk_next.transform_skip = tu_record.transform_skip;
          walk_next.block_open = 1'b0;
          item_valid_next = 1'b1;
          front_item.kind = ItemTu;
          front_item.info = ItemInfoWidth'(tu_info);
          if (tu_blocks != '0) begin
            walk_next.phase = PhaseGroup;
          end else if (tu_last_leaf) begin
            cu_end = 1'b1;
          end
        end
        KindGroup: begin
          residual_valid_next = 1'b1;
          walk_next.block_open = !group_last;
          walk_next.block_header = group_header;
          walk_next.block_position = group_position;
          if (group_first) begin
            item_valid_next = 1'b1;
            front_item.kind = ItemToken;
          end
          if (group_last) begin
            walk_next.blocks_pending[group_component] = 1'b0;
            if ((walk.blocks_pending & ~(3'(1) << group_component)) == '0) begin
              walk_next.phase = PhaseTu;
              cu_end = walk.last_leaf;
            end
          end
        end
        default: ;
      endcase
    end

    // the end of a CU may end its CTU
    if (cu_end) begin
      walk_next.phase = PhaseCu;
      if (record_kind == KindCu ? cu_result.state.completes_ctu : cu_state.completes_ctu) begin
        ctu_done_next   = 1'b1;
        front_item.tail = 1'b1;
        if (!item_valid_next) begin
          item_valid_next = 1'b1;
          front_item.kind = ItemTail;
        end
        walk_next.phase = walk.end_kind == EndSliceSegment ? PhaseSlice : PhaseCtu;
        walk_next.substream_open = walk.end_kind == EndNone;
        walk_next.first_of_substream = walk.end_kind == EndSubstream;
      end
    end

    // an error closes the open substream and the open block
    if (fail) begin
      error_next = 1'b1;
      error_kind_next = fail_kind;
      walk_next.dropping = 1'b1;
      walk_next.phase = PhaseSlice;
      walk_next.substream_open = 1'b0;
      walk_next.block_open = 1'b0;
      item_valid_next = walk.substream_open;
      front_item.kind = ItemError;
      front_item.tail = 1'b0;
      front_item.info = ItemInfoWidth'({walk.phase == PhasePcm, walk.substream_open});
      residual_valid_next = walk.block_open;
      front_residual = '0;
      front_residual.abort = 1'b1;
    end

    front_item_valid = item_valid_next && update;
    front_residual_valid = residual_valid_next && update;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk <= '0;
    end else if (update) begin
      walk <= walk_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice <= '0;
    end else if (slice_load) begin
      slice <= slice_record;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cu_state <= '0;
    end else if (cu_load) begin
      cu_state <= cu_result.state;
    end
  end

  // A record's error and CTU end are reported once, in its first cycle of checks, whether its
  // queues have room or not. The failed record then waits for room to cut the substream.
  assign error_report = check && error_next && !reported;
  assign ctu_report   = check && ctu_done_next && !reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported <= 1'b0;
      held_failed <= 1'b0;
    end else begin
      reported <= check && !consume;
      held_failed <= check && error_next && !consume;
    end
  end

  // The abort is captured a cycle after it is sampled, so the error of a CU record accepted
  // just before it comes first. An error reported in the same cycle takes its place.
  assign abort_x = held_valid && record_kind == KindCtu ? ctu_record.ctb_x : walk.ctb_x;
  assign abort_y = held_valid && record_kind == KindCtu ? ctu_record.ctb_y : walk.ctb_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending <= 1'b0;
      abort_capture <= 1'b0;
    end else begin
      abort_pending <= abort || (abort_pending && !abort_act);
      abort_capture <= abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
      error_kind <= ErrorNone;
      error_ctb_x <= '0;
      error_ctb_y <= '0;
      ctu_done <= 1'b0;
    end else begin
      error_valid <= error_report || abort_capture;
      ctu_done <= ctu_report;
      if (error_report) begin
        error_kind  <= error_kind_next;
        error_ctb_x <= error_x_next;
        error_ctb_y <= error_y_next;
      end else if (abort_capture) begin
        error_kind  <= ErrorAbort;
        error_ctb_x <= abort_x;
        error_ctb_y <= abort_y;
      end
    end
  end

  assign dropping   = walk.dropping || held_failed || abort_pending;
  assign front_idle = !abort_pending && !held_valid;

endmodule
