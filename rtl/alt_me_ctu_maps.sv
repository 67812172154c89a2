module alt_me_ctu_maps
  import alt_me_pkg::*;
(
    input  logic                              clk,
    input  logic                              ctrl_maps_load_p2,
    input  logic                              ctrl_maps_load_p3,
    input  logic          [  PicDimWidth-4:0] ctrl_maps_width8_p1,
    input  logic          [  PicDimWidth-4:0] ctrl_maps_height8_p1,
    input  logic          [CtuIndexWidth-1:0] ctrl_maps_ctu_x_p1,
    input  logic          [CtuIndexWidth-1:0] ctrl_maps_ctu_y_p1,
    input  size_mask_t                        ctrl_maps_sizes_p1,
    output me_block_map_t                     maps_ctrl_inside_p3,
    output me_block_map_t                     maps_ctrl_search_p3
);

  localparam int unsigned Units = CtuSize / 8;
  localparam int unsigned ExtentWidth = PicDimWidth - 1;

  typedef logic [Units-1:0] units_t;

  logic signed   [ExtentWidth-1:0] columns_left_p1;
  logic signed   [ExtentWidth-1:0] rows_left_p1;
  units_t                          columns_p1;
  units_t                          rows_p1;
  units_t                          columns_p2;
  units_t                          rows_p2;
  size_mask_t                      sizes_p2;
  me_block_map_t                   inside_p2;
  me_block_map_t                   search_p2;

  // picture extent past the ctu origin, in units of 8 samples
  assign columns_left_p1 = $signed(
      {2'b0, ctrl_maps_width8_p1}
  ) - $signed(
      {3'b0, ctrl_maps_ctu_x_p1, 3'b0}
  );
  assign rows_left_p1 = $signed(
      {2'b0, ctrl_maps_height8_p1}
  ) - $signed(
      {3'b0, ctrl_maps_ctu_y_p1, 3'b0}
  );

  always_comb begin
    for (int unit = 0; unit < Units; unit++) begin
      columns_p1[unit] = columns_left_p1 > ExtentWidth'(unit);
      rows_p1[unit] = rows_left_p1 > ExtentWidth'(unit);
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_maps_load_p2) begin
      columns_p2 <= columns_p1;
      rows_p2 <= rows_p1;
      sizes_p2 <= ctrl_maps_sizes_p1;
    end
  end

  // block of 8 << size at grid (column, row)
  function automatic logic block_inside(input units_t columns, input units_t rows, input int size,
                                        input int column, input int row);
    int span;
    span = 1 << size;
    return columns[column*span+span-1] && rows[row*span+span-1];
  endfunction

  function automatic logic block_present(input units_t columns, input units_t rows, input int size,
                                         input int column, input int row);
    int span;
    span = 1 << size;
    return columns[column*span] && rows[row*span];
  endfunction

  function automatic logic parent_crossing(input units_t columns, input units_t rows,
                                           input int size, input int column, input int row);
    return block_present(columns, rows, size + 1, column / 2, row / 2) &&
        !block_inside(columns, rows, size + 1, column / 2, row / 2);
  endfunction

  // z-order index, column bits at even positions
  function automatic int zorder(input int column, input int row);
    int index;
    index = 0;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      index |= ((column >> bit_index) & 1) << (2 * bit_index);
      index |= ((row >> bit_index) & 1) << (2 * bit_index + 1);
    end
    return index;
  endfunction

  // a block of a disabled size is forced when its parent crosses and no enabled size is smaller
  always_comb begin
    logic block_in;
    logic forced;

    for (int row = 0; row < 8; row++) begin
      for (int column = 0; column < 8; column++) begin
        block_in = block_inside(columns_p2, rows_p2, 0, column, row);
        forced = parent_crossing(columns_p2, rows_p2, 0, column, row);
        inside_p2.map8[zorder(column, row)] = block_in;
        search_p2.map8[zorder(column, row)] = block_in && (sizes_p2[0] || forced);
      end
    end

    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 4; column++) begin
        block_in = block_inside(columns_p2, rows_p2, 1, column, row);
        forced = !sizes_p2[0] && parent_crossing(columns_p2, rows_p2, 1, column, row);
        inside_p2.map16[zorder(column, row)] = block_in;
        search_p2.map16[zorder(column, row)] = block_in && (sizes_p2[1] || forced);
      end
    end

    for (int row = 0; row < 2; row++) begin
      for (int column = 0; column < 2; column++) begin
        block_in = block_inside(columns_p2, rows_p2, 2, column, row);
        forced = !sizes_p2[0] && !sizes_p2[1] &&
            parent_crossing(columns_p2, rows_p2, 2, column, row);
        inside_p2.map32[zorder(column, row)] = block_in;
        search_p2.map32[zorder(column, row)] = block_in && (sizes_p2[2] || forced);
      end
    end

    block_in = block_inside(columns_p2, rows_p2, 3, 0, 0);
    inside_p2.map64 = block_in;
    search_p2.map64 = block_in && sizes_p2[3];
  end

  always_ff @(posedge clk) begin
    if (ctrl_maps_load_p3) begin
      maps_ctrl_inside_p3 <= inside_p2;
      maps_ctrl_search_p3 <= search_p2;
    end
  end

endmodule
