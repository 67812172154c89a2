module alt_cabac_syntax_cu_check
  import alt_cabac_pkg::*;
  import alt_cabac_syntax_pkg::*;
(
    input  slice_record_t                    slice,
    input  cu_record_t                       cu,
    input  logic          [CtbAddrWidth-1:0] ctb_x,
    input  logic          [CtbAddrWidth-1:0] ctb_y,
    input  logic                             ctu_left_available,
    input  logic                             ctu_above_available,
    input  logic          [             3:0] width_units,
    input  logic          [             3:0] height_units,
    input  logic          [             6:0] next_z,
    input  logic          [             1:0] left_depth,
    input  logic                             left_skip,
    input  logic          [             1:0] above_depth,
    input  logic                             above_skip,
    output logic                             cu_error,
    output cu_info_t                         info,
    output cu_state_t                        state,
    output logic          [             6:0] following_z,
    output logic                             has_pcm,
    output logic                             has_tree,
    output logic                             has_pu_record,
    output logic                             skip,
    output logic          [             1:0] cu_depth,
    output logic          [             2:0] rel_y
);

  localparam int unsigned CtbUnits = 64;

  logic [2:0] unit_shift;
  logic [2:0] cu_units_log2;
  logic [3:0] ctb_units;
  logic [3:0] cu_units;
  logic [2:0] rel_x;
  logic [MinCbPosWidth-1:0] ctb_x_units;
  logic [MinCbPosWidth-1:0] ctb_y_units;
  logic [MinCbPosWidth:0] ctb_x_end;
  logic [MinCbPosWidth:0] ctb_y_end;
  logic [6:0] cu_area;
  logic [6:0] cu_z;
  logic skipped_inside;
  logic [6:0] last_z;
  logic [2:0] start_alignment;
  logic position_error;
  logic walk_error;
  logic mode_error;
  logic intra;
  logic inter_small;
  part_mode_e part_mode;
  logic pcm_allowed;
  logic [1:0] pu_count;
  logic merge_root;
  logic unused_inputs;

  assign unused_inputs = ^{slice, cu};


  // position in the CTU, in 8x8 units
  assign unit_shift = slice.log2_ctb_size - 3'd3;
  assign cu_units_log2 = cu.log2_cb_size - 3'd3;
  assign ctb_units = 4'(1) << unit_shift;
  assign cu_units = 4'(1) << cu_units_log2;
  assign ctb_x_units = MinCbPosWidth'(ctb_x) << unit_shift;
  assign ctb_y_units = MinCbPosWidth'(ctb_y) << unit_shift;
  assign rel_x = 3'(cu.x - ctb_x_units);
  assign rel_y = 3'(cu.y - ctb_y_units);
  assign cu_area = 7'(1) << (2 * cu_units_log2);
  assign cu_z = 7'(z_index({1'b0, rel_x}, {1'b0, rel_y}));
  assign cu_depth = 2'(slice.log2_ctb_size - cu.log2_cb_size);
  assign following_z = cu_z + cu_area;
  assign last_z = 7'(z_index(width_units - 4'd1, height_units - 4'd1));

  // the CTB that ends at sample 8,192 ends at unit 1,024, one bit above a unit position
  assign ctb_x_end = {1'b0, ctb_x_units} + (MinCbPosWidth + 1)'(ctb_units);
  assign ctb_y_end = {1'b0, ctb_y_units} + (MinCbPosWidth + 1)'(ctb_units);
  assign position_error = cu.x < ctb_x_units || {1'b0, cu.x} >= ctb_x_end ||
      cu.y < ctb_y_units || {1'b0, cu.y} >= ctb_y_end ||
      cu.log2_cb_size < slice.log2_min_cb_size || cu.log2_cb_size > slice.log2_ctb_size ||
      (rel_x & 3'(cu_units - 4'd1)) != '0 || (rel_y & 3'(cu_units - 4'd1)) != '0 ||
      4'(rel_x) + cu_units > width_units || 4'(rel_y) + cu_units > height_units;

  // The CU must start at the first unit from next_z on that lies in the picture. Every unit
  // in between is compared at once, because walking the skipped quadtree nodes is too slow.
  always_comb begin
    logic [7:0] unit_z;
    skipped_inside = 1'b0;
    for (int unsigned unit = 0; unit < CtbUnits; unit++) begin
      unit_z = 8'(unit);
      if (7'(unit) >= next_z && 7'(unit) < cu_z && z_x(
              unit_z
          ) < width_units && z_y(
              unit_z
          ) < height_units) begin
        skipped_inside = 1'b1;
      end
    end
  end

  assign walk_error = cu_z < next_z || skipped_inside;

  // split flags of the nodes that start at the CU
  assign start_alignment = z_alignment(8'(cu_z), unit_shift);
  assign info.start_depth = 2'(unit_shift - start_alignment);
  assign info.cu_depth = cu_depth;
  always_comb begin
    logic [3:0] node_units;
    for (int unsigned depth = 0; depth < 4; depth++) begin
      node_units = ctb_units >> depth;
      info.split_coded[depth] = depth <= 32'(cu_depth) && node_units != '0 &&
          4'(rel_x) + node_units <= width_units && 4'(rel_y) + node_units <= height_units &&
          slice.log2_ctb_size - 3'(depth) > slice.log2_min_cb_size;
    end
  end

  assign info.left_available = rel_x != '0 || (ctu_left_available && ctb_x != '0);
  assign info.above_available = rel_y != '0 || (ctu_above_available && ctb_y != '0);
  assign info.left_depth = left_depth;
  assign info.above_depth = above_depth;
  assign info.left_skip = left_skip;
  assign info.above_skip = above_skip;

  // coding_unit elements
  assign skip = slice.slice_type != SliceI && cu.cu_skip;
  assign intra = slice.slice_type == SliceI || cu.pred_mode_intra;
  assign part_mode = cu.part_mode;
  assign inter_small = cu.log2_cb_size == 3'd3 && part_mode != Part2Nx2N;
  assign pcm_allowed = slice.pcm_enabled && intra && part_mode == Part2Nx2N &&
      cu.log2_cb_size >= slice.log2_min_pcm_cb_size &&
      cu.log2_cb_size <= slice.log2_max_pcm_cb_size;
  assign pu_count = part_mode == Part2Nx2N ? 2'd1 : 2'd2;
  assign merge_root = part_mode == Part2Nx2N && cu.pu[0].merge_flag;

  always_comb begin
    mode_error = 1'b0;
    if (skip) begin
      mode_error = cu.pu[0].merge_idx >= slice.max_num_merge_cand;
    end else if (intra) begin
      if (part_mode != Part2Nx2N && part_mode != PartNxN) mode_error = 1'b1;
      if (part_mode == PartNxN && cu.log2_cb_size != slice.log2_min_cb_size) mode_error = 1'b1;
      if (cu.pcm_flag && !pcm_allowed) mode_error = 1'b1;
      if (!cu.pcm_flag) begin
        for (int unsigned pu = 0; pu < 4; pu++) begin
          if ((pu == 0 || part_mode == PartNxN) && cu.prev_intra_luma_pred_flag[pu] &&
              cu.mpm_idx[pu] == 2'd3) begin
            mode_error = 1'b1;
          end
        end
        if (cu.intra_chroma_pred_mode > 3'd4 || !cu.rqt_root_cbf) mode_error = 1'b1;
      end
    end else begin
      if (cu.pcm_flag) mode_error = 1'b1;
      if (part_mode == PartNxN && (cu.log2_cb_size != slice.log2_min_cb_size ||
                                   cu.log2_cb_size == 3'd3)) begin
        mode_error = 1'b1;
      end
      if (part_mode >= Part2NxnU && (!slice.amp_enabled ||
                                     cu.log2_cb_size == slice.log2_min_cb_size)) begin
        mode_error = 1'b1;
      end
      for (int unsigned pu = 0; pu < 2; pu++) begin
        if (pu < 32'(pu_count) && pu_error(
                slice.slice_type,
                slice.max_num_merge_cand,
                slice.num_ref_idx_l0_active,
                slice.num_ref_idx_l1_active,
                cu.pu[pu].merge_flag,
                cu.pu[pu].merge_idx,
                cu.pu[pu].inter_pred_idc,
                cu.pu[pu].ref_idx_l0,
                cu.pu[pu].ref_idx_l1,
                inter_small
            )) begin
          mode_error = 1'b1;
        end
      end
      if (merge_root && !cu.rqt_root_cbf) mode_error = 1'b1;
    end
  end

  assign cu_error = position_error || walk_error || mode_error;

  assign has_pcm = !skip && intra && cu.pcm_flag;
  assign has_tree = !skip && !has_pcm && cu.rqt_root_cbf;
  assign has_pu_record = !skip && !intra && part_mode == PartNxN;

  // state kept for the transform tree
  assign state.log2_size = cu.log2_cb_size;
  assign state.rel_x = rel_x;
  assign state.rel_y = rel_y;
  assign state.intra = intra;
  assign state.intra_split = intra && part_mode == PartNxN;
  assign state.inter_split = !intra && slice.max_transform_depth_inter == 3'd0 &&
      part_mode != Part2Nx2N;
  assign state.max_trafo_depth = intra ?
      slice.max_transform_depth_intra + 3'(part_mode == PartNxN) :
      slice.max_transform_depth_inter;
  assign state.transquant_bypass = slice.transquant_bypass_enabled && cu.transquant_bypass;
  assign state.luma_mode = cu.intra_luma_mode;
  assign state.chroma_mode = cu.intra_chroma_mode;
  assign state.completes_ctu = last_z >= cu_z && last_z < following_z;

endmodule
