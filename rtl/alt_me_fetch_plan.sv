module alt_me_fetch_plan
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              fetch_plan_running,
    input  logic              ctrl_plan_cmd_valid,
    input  me_fetch_cmd_t     ctrl_plan_cmd,
    output logic              plan_ctrl_cmd_ready,
    output logic              plan_unpack_cmd_valid,
    output fetch_unpack_cmd_t plan_unpack_cmd,
    input  logic              unpack_plan_cmd_ready,
    output logic              plan_issue_run_valid,
    output fetch_run_t        plan_issue_run,
    input  logic              issue_plan_run_ready
);

  localparam int unsigned StripeIndexWidth = StripeWidth - 1;
  localparam int unsigned ProductChunk = 3;
  localparam int unsigned ProductChunks = (StripeIndexWidth + ProductChunk - 1) / ProductChunk;
  localparam int unsigned StripePaddedWidth = ProductChunks * ProductChunk;
  localparam int unsigned PartialWidth = PitchWidth + ProductChunk;
  localparam int unsigned RowSumWidth = PicRowWidth + 1;
  localparam int unsigned RowOffsetWidth = PicDimWidth + $clog2(RowBytes10);
  localparam int unsigned ByteCountWidth = $clog2(WinRows * RowBytes10 + AxiBeatBytes);
  localparam int unsigned WinRowsLast = WinRows - 1;
  localparam int unsigned CurRowsLast = CtuSize - 1;

  logic advance;
  logic handoff_p4;

  // p0 command register
  logic valid_p0;
  me_fetch_cmd_t cmd_p0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p0 <= 1'b0;
    end else if (advance) begin
      valid_p0 <= ctrl_plan_cmd_valid && fetch_plan_running;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && ctrl_plan_cmd_valid) cmd_p0 <= ctrl_plan_cmd;
  end

  // p1 picture limits and stripe partial products
  logic valid_p1;
  logic window_p1;
  logic [WinSlotWidth-1:0] dest_p1;
  logic bitdepth10_p1;
  logic signed [StripeWidth-1:0] stripe_p1;
  logic [StripeIndexWidth-1:0] last_stripe_p1;
  logic [SampleIndexWidth-1:0] edge_sample_p1;
  logic signed [PicRowWidth-1:0] row0_p1;
  logic signed [RowSumWidth-1:0] row_first_p1;
  logic signed [RowSumWidth-1:0] row_end_p1;
  logic signed [RowSumWidth-1:0] height_last_p1;
  logic [BeatAddrWidth-1:0] base_p1;
  logic [ProductChunks-1:0][PartialWidth-1:0] partial_p1;

  logic [PicDimWidth-1:0] width_last_p0;
  logic [StripePaddedWidth-1:0] stripe_index_p0;
  logic signed [RowSumWidth-1:0] row0_wide_p0;
  logic [ProductChunks-1:0][PartialWidth-1:0] partial_p0;

  assign width_last_p0 = cmd_p0.width - 1'b1;
  assign stripe_index_p0 = StripePaddedWidth'(cmd_p0.stripe[StripeIndexWidth-1:0]);
  assign row0_wide_p0 = RowSumWidth'(cmd_p0.row0);

  always_comb begin
    for (int unsigned chunk = 0; chunk < ProductChunks; chunk++) begin
      partial_p0[chunk] = PartialWidth'(cmd_p0.pitch) *
          PartialWidth'(stripe_index_p0[chunk*ProductChunk+:ProductChunk]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else if (advance) begin
      valid_p1 <= valid_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_p0) begin
      window_p1 <= cmd_p0.kind == FetchWindow;
      dest_p1 <= cmd_p0.dest;
      bitdepth10_p1 <= cmd_p0.bitdepth10;
      stripe_p1 <= cmd_p0.stripe;
      last_stripe_p1 <= StripeIndexWidth'(width_last_p0 >> $clog2(WordSamples));
      edge_sample_p1 <= width_last_p0[SampleIndexWidth-1:0];
      row0_p1 <= cmd_p0.row0;
      row_first_p1 <= cmd_p0.row0 < 0 ? '0 : row0_wide_p0;
      row_end_p1 <= row0_wide_p0 + RowSumWidth'(
          cmd_p0.kind == FetchWindow ? WinRowsLast : CurRowsLast);
      height_last_p1 <= RowSumWidth'(cmd_p0.height) - 1'b1;
      base_p1 <= cmd_p0.base[AddrWidth-1:BeatOffsetWidth];
      partial_p1 <= partial_p0;
    end
  end

  // p2 stripe class, last row and stripe offset
  logic valid_p2;
  logic window_p2;
  logic [WinSlotWidth-1:0] dest_p2;
  logic bitdepth10_p2;
  logic pad_left_p2;
  logic pad_right_p2;
  logic edge_left_p2;
  logic edge_right_p2;
  logic [SampleIndexWidth-1:0] edge_sample_p2;
  logic signed [PicRowWidth-1:0] row0_p2;
  logic signed [RowSumWidth-1:0] row_first_p2;
  logic signed [RowSumWidth-1:0] row_last_p2;
  logic [BeatAddrWidth-1:0] base_p2;
  logic [BeatAddrWidth-1:0] product_p2;

  logic signed [StripeWidth-1:0] last_stripe_signed_p1;
  logic [AddrWidth-1:0] product_p1;

  assign last_stripe_signed_p1 = $signed({1'b0, last_stripe_p1});

  always_comb begin
    product_p1 = '0;
    for (int unsigned chunk = 0; chunk < ProductChunks; chunk++) begin
      product_p1 = product_p1 + (AddrWidth'(partial_p1[chunk]) << (chunk * ProductChunk));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else if (advance) begin
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_p1) begin
      window_p2 <= window_p1;
      dest_p2 <= dest_p1;
      bitdepth10_p2 <= bitdepth10_p1;
      pad_left_p2 <= stripe_p1 < 0;
      pad_right_p2 <= stripe_p1 > last_stripe_signed_p1;
      edge_left_p2 <= stripe_p1 == '0;
      edge_right_p2 <= stripe_p1 == last_stripe_signed_p1;
      edge_sample_p2 <= edge_sample_p1;
      row0_p2 <= row0_p1;
      row_first_p2 <= row_first_p1;
      row_last_p2 <= row_end_p1 < height_last_p1 ? row_end_p1 : height_last_p1;
      base_p2 <= base_p1;
      product_p2 <= product_p1[AddrWidth-1:BeatOffsetWidth];
    end
  end

  // p3 window row limits, row offset and stripe address
  logic valid_p3;
  logic window_p3;
  logic [WinSlotWidth-1:0] dest_p3;
  logic bitdepth10_p3;
  logic padded_p3;
  logic pad_right_p3;
  logic edge_left_p3;
  logic edge_right_p3;
  logic [SampleIndexWidth-1:0] edge_sample_p3;
  logic [WinRowWidth-1:0] row_top_p3;
  logic [WinRowWidth-1:0] row_bottom_p3;
  logic [WinRowWidth-1:0] rows_fetched_p3;
  logic [RowOffsetWidth-1:0] row_offset_p3;
  logic [BeatAddrWidth-1:0] stripe_addr_p3;

  logic signed [RowSumWidth-1:0] row0_wide_p2;
  logic [RowOffsetWidth-1:0] row_first_scaled_p2;

  assign row0_wide_p2 = RowSumWidth'(row0_p2);
  assign row_first_scaled_p2 = RowOffsetWidth'(row_first_p2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
    end else if (advance) begin
      valid_p3 <= valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_p2) begin
      window_p3 <= window_p2;
      dest_p3 <= dest_p2;
      bitdepth10_p3 <= bitdepth10_p2;
      padded_p3 <= window_p2 && (pad_left_p2 || pad_right_p2);
      pad_right_p3 <= pad_right_p2;
      edge_left_p3 <= window_p2 && edge_left_p2;
      edge_right_p3 <= edge_right_p2;
      edge_sample_p3 <= edge_sample_p2;
      row_top_p3 <= WinRowWidth'(row_first_p2 - row0_wide_p2);
      row_bottom_p3 <= WinRowWidth'(row_last_p2 - row0_wide_p2);
      rows_fetched_p3 <= WinRowWidth'(row_last_p2 - row_first_p2 + 1'b1);
      row_offset_p3 <= (row_first_scaled_p2 << 4) + (bitdepth10_p2 ? row_first_scaled_p2 << 2 : '0);
      stripe_addr_p3 <= base_p2 + product_p2;
    end
  end

  // p4 burst run and unpack command
  logic valid_p4;
  logic padded_p4;
  fetch_unpack_cmd_t cmd_p4;
  fetch_run_t run_p4;

  logic [ByteCountWidth-1:0] rows_scaled_p3;
  logic [ByteCountWidth-1:0] byte_count_p3;
  logic [ByteCountWidth-1:0] byte_last_p3;
  logic [WinRowWidth-1:0] rows_p3;
  logic [BeatCountWidth-1:0] beats_p3;

  assign rows_scaled_p3 = ByteCountWidth'(rows_fetched_p3);
  assign byte_count_p3 = (rows_scaled_p3 << 4) + (bitdepth10_p3 ? rows_scaled_p3 << 2 : '0);
  assign byte_last_p3 = ByteCountWidth'(row_offset_p3[BeatOffsetWidth-1:0]) + byte_count_p3 - 1'b1;
  assign beats_p3 = BeatCountWidth'(byte_last_p3 >> BeatOffsetWidth) + 1'b1;
  assign rows_p3 = window_p3 ? WinRowWidth'(WinRows) : rows_fetched_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4 <= 1'b0;
    end else if (advance) begin
      valid_p4 <= valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_p3) begin
      padded_p4 <= padded_p3;
      cmd_p4.kind <= window_p3 ? FetchWindow : FetchCurrent;
      cmd_p4.dest <= dest_p3;
      cmd_p4.bitdepth10 <= bitdepth10_p3;
      cmd_p4.padded <= padded_p3;
      cmd_p4.pad_right <= pad_right_p3;
      cmd_p4.edge_left <= edge_left_p3 && !padded_p3;
      cmd_p4.edge_right <= window_p3 && edge_right_p3 && !padded_p3;
      cmd_p4.replicate <= edge_right_p3 && !padded_p3;
      cmd_p4.edge_sample <= edge_sample_p3;
      cmd_p4.offset <= row_offset_p3[BeatOffsetWidth-1:$clog2(ChunkBytes)];
      cmd_p4.beats <= padded_p3 ? '0 : beats_p3;
      cmd_p4.row_top <= row_top_p3;
      cmd_p4.row_bottom <= row_bottom_p3;
      cmd_p4.rows <= rows_p3;
      cmd_p4.second_new <= row_top_p3 == '0 && row_bottom_p3 != '0;
      cmd_p4.lane1_valid <= rows_p3 >= WinRowWidth'(2);
      cmd_p4.last_pair <= rows_p3 <= WinRowWidth'(2);
      run_p4.beat_addr <= stripe_addr_p3 +
          BeatAddrWidth'(row_offset_p3[RowOffsetWidth-1:BeatOffsetWidth]);
      run_p4.beats <= beats_p3;
    end
  end

  // handoff, every stage moves together
  assign handoff_p4 = valid_p4 && unpack_plan_cmd_ready && (padded_p4 || issue_plan_run_ready);
  assign advance = !valid_p4 || handoff_p4;

  assign plan_ctrl_cmd_ready = advance && fetch_plan_running;
  assign plan_unpack_cmd_valid = valid_p4 && (padded_p4 || issue_plan_run_ready);
  assign plan_unpack_cmd = cmd_p4;
  assign plan_issue_run_valid = valid_p4 && !padded_p4 && unpack_plan_cmd_ready;
  assign plan_issue_run = run_p4;

endmodule
