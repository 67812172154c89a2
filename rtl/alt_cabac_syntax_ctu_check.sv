module alt_cabac_syntax_ctu_check
  import alt_cabac_pkg::*;
(
    input  slice_record_t                    slice,
    input  ctu_record_t                      ctu,
    input  logic                             first_of_slice,
    input  logic                             first_of_substream,
    input  logic                             substream_open,
    input  logic          [CtbAddrWidth-1:0] previous_x,
    input  logic          [CtbAddrWidth-1:0] previous_y,
    output logic                             ctu_error,
    output logic          [             3:0] width_units,
    output logic          [             3:0] height_units
);

  localparam int unsigned UnitWidth = PicDimWidth - 3;
  localparam int unsigned OriginWidth = CtbAddrWidth + 3;

  logic [2:0] unit_shift;
  logic [UnitWidth-1:0] ctb_units;
  logic [OriginWidth-1:0] origin_x;
  logic [OriginWidth-1:0] origin_y;
  logic [UnitWidth-1:0] picture_width_units;
  logic [UnitWidth-1:0] picture_height_units;
  logic [UnitWidth-1:0] remaining_x;
  logic [UnitWidth-1:0] remaining_y;
  logic outside;
  logic order_error;
  logic action_error;
  logic merge_left_coded;
  logic merge_up_coded;
  logic merge_error;
  logic [2:0] component_coded;
  logic [2:0] component_error;
  logic [4:0] luma_offset_max;
  logic [4:0] chroma_offset_max;
  logic unused_inputs;

  assign unused_inputs = ^{slice, ctu};


  assign unit_shift = slice.log2_ctb_size - 3'd3;
  assign ctb_units = UnitWidth'(1'b1) << unit_shift;
  // a CTB address of up to 511 is 4,088 units at CTBs of 64, past the picture's 11 bits
  assign origin_x = OriginWidth'(ctu.ctb_x) << unit_shift;
  assign origin_y = OriginWidth'(ctu.ctb_y) << unit_shift;
  assign picture_width_units = UnitWidth'(slice.pic_width >> 3);
  assign picture_height_units = UnitWidth'(slice.pic_height >> 3);
  assign outside = origin_x >= OriginWidth'(picture_width_units) ||
      origin_y >= OriginWidth'(picture_height_units);
  assign remaining_x = picture_width_units - UnitWidth'(origin_x);
  assign remaining_y = picture_height_units - UnitWidth'(origin_y);
  assign width_units = 4'(remaining_x < ctb_units ? remaining_x : ctb_units);
  assign height_units = 4'(remaining_y < ctb_units ? remaining_y : ctb_units);

  // rising raster addresses within a substream, so a tile's row starts left of the last CTU
  assign order_error = substream_open && !first_of_substream &&
      !(ctu.ctb_y > previous_y || (ctu.ctb_y == previous_y && ctu.ctb_x > previous_x));

  // a substream starts with an initialization, a synchronization or, after a slice record, a
  // restore, and every later CTU continues
  assign action_error = ctu.end_kind == ctu_end_e'(2'd3) ||
      (first_of_slice && ctu.action == ActionContinue) ||
      (!first_of_slice && first_of_substream && ctu.action != ActionInit &&
       ctu.action != ActionSync) ||
      (!first_of_substream && ctu.action != ActionContinue);

  // sao syntax
  assign merge_left_coded = (slice.sao_luma || slice.sao_chroma) && ctu.ctb_x != '0 &&
      ctu.left_available;
  assign merge_up_coded = (slice.sao_luma || slice.sao_chroma) && ctu.ctb_y != '0 &&
      ctu.above_available && !ctu.sao_merge_left;
  assign merge_error = (ctu.sao_merge_left && !merge_left_coded) ||
      (ctu.sao_merge_up && !merge_up_coded);

  assign luma_offset_max = 5'((1 << (slice.bit_depth_luma - 4'd5)) - 1);
  assign chroma_offset_max = 5'((1 << (slice.bit_depth_chroma - 4'd5)) - 1);

  always_comb begin
    for (int unsigned component = 0; component < 3; component++) begin
      component_coded[component] = !ctu.sao_merge_left && !ctu.sao_merge_up &&
          (component == 0 ? slice.sao_luma : slice.sao_chroma);
      component_error[component] = 1'b0;
      if (component_coded[component]) begin
        if (ctu.sao[component].type_idx == 2'd3) component_error[component] = 1'b1;
        if (ctu.sao[component].type_idx != 2'd0) begin
          for (int unsigned offset = 0; offset < 4; offset++) begin
            if (ctu.sao[component].offset_abs[offset] >
                (component == 0 ? luma_offset_max : chroma_offset_max)) begin
              component_error[component] = 1'b1;
            end
          end
        end
      end
    end
    if (component_coded[2] && (ctu.sao[2].type_idx != ctu.sao[1].type_idx ||
        (ctu.sao[1].type_idx == 2'd2 && ctu.sao[2].eo_class != ctu.sao[1].eo_class))) begin
      component_error[2] = 1'b1;
    end
  end

  assign ctu_error = outside || order_error || action_error || merge_error || |component_error;

endmodule
