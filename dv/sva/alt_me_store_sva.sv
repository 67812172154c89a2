module alt_me_win_store_sva
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned RowFirst = 0,
    parameter int unsigned RowCount = WinRows
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             fetch_win_wr_valid,
    input me_win_wr_t                                       fetch_win_wr,
    input me_win_rd_t [WinBanks-1:0]                        eng_win_rd,
    input logic       [WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data
);

  localparam int unsigned BankPeriod = N == 8 ? 8 : 16;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic row_held(input int unsigned row);
    return row >= RowFirst && row < RowFirst + RowCount;
  endfunction

  // fill writes
  a_write_known :
  assert property (fetch_win_wr_valid |-> !$isunknown(
      {fetch_win_wr.slot, fetch_win_wr.row, fetch_win_wr.fill, fetch_win_wr.lane_valid}
  ));

  a_write_slot_in_range :
  assert property (fetch_win_wr_valid |-> fetch_win_wr.slot < WinSlotWidth'(WinSlots));

  a_write_lane0_in_range :
  assert property (fetch_win_wr_valid && fetch_win_wr.lane_valid[0] |->
                   fetch_win_wr.row < WinRowWidth'(WinRows));

  a_write_lane1_in_range :
  assert property (fetch_win_wr_valid && fetch_win_wr.lane_valid[1] |->
                   int'(fetch_win_wr.row) + 1 < WinRows);

  // a fill covers eight whole rows from a multiple of eight
  a_write_fill_rows :
  assert property (fetch_win_wr_valid && fetch_win_wr.fill |->
                   fetch_win_wr.lane_valid == 2'b01 && int'(fetch_win_wr.row) % FillRows == 0 &&
                   int'(fetch_win_wr.row) + FillRows <= WinRows);

  // engine reads
  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_bank
    a_read_known :
    assert property (!$isunknown(eng_win_rd[bank].valid));

    a_read_bank_row :
    assert property (eng_win_rd[bank].valid |->
                     int'(eng_win_rd[bank].row) % BankPeriod == bank % BankPeriod);

    a_read_row_held :
    assert property (eng_win_rd[bank].valid |-> row_held(int'(eng_win_rd[bank].row)));

    a_read_column_in_range :
    assert property (eng_win_rd[bank].valid |->
                     eng_win_rd[bank].column < WinColumnWidth'(WinSlotColumns));

    // The read data of the last edge is kept in a register, because the simulator runs the
    // comparison several times faster than $stable on the whole bank width.
    logic [(N+8)*SampleWidth-1:0] data_q;
    logic data_held;

    always_ff @(posedge clk) data_q <= win_eng_data[bank];
    assign data_held = win_eng_data[bank] === data_q;

    a_data_held_between_reads :
    assert property (!$past(
        eng_win_rd[bank].valid, WinReadLatency
    ) && $past(
        rst_n, WinReadLatency
    ) |-> data_held);
  end

endmodule

module alt_me_cur_store_sva
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fetch_cur_wr_valid,
    input me_cur_wr_t                     fetch_cur_wr,
    input me_cur_rd_t                     eng_cur_rd,
    input logic       [N*SampleWidth-1:0] cur_eng_data,
    input me_cur_rd_t                     fme_cur_rd,
    input logic       [N*SampleWidth-1:0] cur_fme_data
);

  localparam logic [2:0] AlignMask = 3'(N / 8 - 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // fill writes
  a_write_known :
  assert property (fetch_cur_wr_valid |-> !$isunknown(
      {fetch_cur_wr.half, fetch_cur_wr.column, fetch_cur_wr.row, fetch_cur_wr.lane_valid}
  ));

  a_write_lane1_in_range :
  assert property (fetch_cur_wr_valid && fetch_cur_wr.lane_valid[1] |-> fetch_cur_wr.row != 6'd63);

  // reads are aligned to the block size
  a_eng_read_aligned :
  assert property (eng_cur_rd.valid |-> (eng_cur_rd.column8 & AlignMask) == '0);

  a_fme_read_aligned :
  assert property (fme_cur_rd.valid |-> (fme_cur_rd.column8 & AlignMask) == '0);

  a_eng_read_known :
  assert property (!$isunknown(eng_cur_rd.valid));

  a_fme_read_known :
  assert property (!$isunknown(fme_cur_rd.valid));

  // read data of the last edge, kept as in the window store checker
  logic [N*SampleWidth-1:0] eng_data_q;
  logic [N*SampleWidth-1:0] fme_data_q;
  logic eng_data_held;
  logic fme_data_held;

  always_ff @(posedge clk) begin
    eng_data_q <= cur_eng_data;
    fme_data_q <= cur_fme_data;
  end

  assign eng_data_held = cur_eng_data === eng_data_q;
  assign fme_data_held = cur_fme_data === fme_data_q;

  a_eng_data_held_between_reads :
  assert property (!$past(
      eng_cur_rd.valid, CurReadLatency
  ) && $past(
      rst_n, CurReadLatency
  ) |-> eng_data_held);

  a_fme_data_held_between_reads :
  assert property (!$past(
      fme_cur_rd.valid, CurReadLatency
  ) && $past(
      rst_n, CurReadLatency
  ) |-> fme_data_held);

endmodule

bind alt_me_win_store alt_me_win_store_sva #(
    .N       (N),
    .RowFirst(RowFirst),
    .RowCount(RowCount)
) u_win_store_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .fetch_win_wr_valid(fetch_win_wr_valid),
    .fetch_win_wr      (fetch_win_wr),
    .eng_win_rd        (eng_win_rd),
    .win_eng_data      (win_eng_data)
);

bind alt_me_cur_store alt_me_cur_store_sva #(
    .N(N)
) u_cur_store_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .fetch_cur_wr_valid(fetch_cur_wr_valid),
    .fetch_cur_wr      (fetch_cur_wr),
    .eng_cur_rd        (eng_cur_rd),
    .cur_eng_data      (cur_eng_data),
    .fme_cur_rd        (fme_cur_rd),
    .cur_fme_data      (cur_fme_data)
);
