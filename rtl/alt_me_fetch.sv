module alt_me_fetch
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             ctrl_fetch_cmd_valid,
    input  me_fetch_cmd_t                    ctrl_fetch_cmd,
    output logic                             fetch_ctrl_cmd_ready,
    output logic                             fetch_ctrl_done_valid,
    output logic                             fetch_ctrl_done_error,
    output logic          [  AxiIdWidth-1:0] axi_arid,
    output logic          [   AddrWidth-1:0] axi_araddr,
    output logic          [             7:0] axi_arlen,
    output logic          [             2:0] axi_arsize,
    output logic          [             1:0] axi_arburst,
    output logic                             axi_arlock,
    output logic          [             3:0] axi_arcache,
    output logic          [             2:0] axi_arprot,
    output logic          [             3:0] axi_arqos,
    output logic                             axi_arvalid,
    input  logic                             axi_arready,
    input  logic          [  AxiIdWidth-1:0] axi_rid,
    input  logic          [AxiDataWidth-1:0] axi_rdata,
    input  logic          [             1:0] axi_rresp,
    input  logic                             axi_rlast,
    input  logic                             axi_rvalid,
    output logic                             axi_rready,
    output logic                             fetch_win_wr_valid,
    output me_win_wr_t                       fetch_win_wr,
    output logic                             fetch_cur_wr_valid,
    output me_cur_wr_t                       fetch_cur_wr
);

  localparam logic [2:0] ArSizeBeat = 3'(BeatOffsetWidth);
  localparam logic [1:0] ArBurstIncr = 2'b01;
  localparam logic [3:0] ArCacheBufferable = 4'b0011;

  // ports that never accept a transfer in reset wait for this
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // fixed address fields
  assign axi_arid = '0;
  assign axi_arsize = ArSizeBeat;
  assign axi_arburst = ArBurstIncr;
  assign axi_arlock = 1'b0;
  assign axi_arcache = ArCacheBufferable;
  assign axi_arprot = '0;
  assign axi_arqos = '0;

  // the id is ignored because data returns in order, and rresp[0] only tells okay from exokay
  logic unused_response;

  assign unused_response = ^{axi_rid, axi_rresp[0]};

  // planning
  logic plan_unpack_cmd_valid;
  fetch_unpack_cmd_t plan_unpack_cmd;
  logic plan_fifo_cmd_ready;
  logic plan_issue_run_valid;
  fetch_run_t plan_issue_run;
  logic issue_plan_run_ready;

  alt_me_fetch_plan u_plan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fetch_plan_running   (running),
      .ctrl_plan_cmd_valid  (ctrl_fetch_cmd_valid),
      .ctrl_plan_cmd        (ctrl_fetch_cmd),
      .plan_ctrl_cmd_ready  (fetch_ctrl_cmd_ready),
      .plan_unpack_cmd_valid(plan_unpack_cmd_valid),
      .plan_unpack_cmd      (plan_unpack_cmd),
      .unpack_plan_cmd_ready(plan_fifo_cmd_ready),
      .plan_issue_run_valid (plan_issue_run_valid),
      .plan_issue_run       (plan_issue_run),
      .issue_plan_run_ready (issue_plan_run_ready)
  );

  // address channel
  alt_me_fetch_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .plan_issue_run_valid(plan_issue_run_valid),
      .plan_issue_run      (plan_issue_run),
      .issue_plan_run_ready(issue_plan_run_ready),
      .axi_araddr          (axi_araddr),
      .axi_arlen           (axi_arlen),
      .axi_arvalid         (axi_arvalid),
      .axi_arready         (axi_arready),
      .axi_rvalid          (axi_rvalid),
      .axi_rready          (axi_rready),
      .axi_rlast           (axi_rlast)
  );

  // commands waiting for their data
  logic fifo_unpack_cmd_valid;
  fetch_unpack_cmd_t fifo_unpack_cmd;
  logic unpack_fifo_cmd_ready;
  logic [$clog2(CmdFifoDepth+1)-1:0] unused_cmd_count;

  alt_fifo #(
      .WIDTH($bits(fetch_unpack_cmd_t)),
      .DEPTH(CmdFifoDepth)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_unpack_cmd_valid),
      .in_ready (plan_fifo_cmd_ready),
      .in_data  (plan_unpack_cmd),
      .out_valid(fifo_unpack_cmd_valid),
      .out_ready(unpack_fifo_cmd_ready),
      .out_data (fifo_unpack_cmd),
      .count    (unused_cmd_count)
  );

  // read data
  logic beat_fifo_in_ready;
  fetch_beat_t axi_fifo_beat;
  logic fifo_unpack_beat_valid;
  fetch_beat_t fifo_unpack_beat;
  logic unpack_fifo_beat_ready;
  logic [$clog2(BeatFifoDepth+1)-1:0] unused_beat_count;

  assign axi_rready = running && beat_fifo_in_ready;
  assign axi_fifo_beat.error = axi_rresp[1];
  assign axi_fifo_beat.data = axi_rdata;

  alt_fifo #(
      .WIDTH($bits(fetch_beat_t)),
      .DEPTH(BeatFifoDepth)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_rvalid && running),
      .in_ready (beat_fifo_in_ready),
      .in_data  (axi_fifo_beat),
      .out_valid(fifo_unpack_beat_valid),
      .out_ready(unpack_fifo_beat_ready),
      .out_data (fifo_unpack_beat),
      .count    (unused_beat_count)
  );

  // rows out of the beats
  logic unpack_edge_rd_en;
  logic [EdgeGroupWidth-1:0] unpack_edge_rd_addr;
  logic unpack_write_valid;
  fetch_row_pair_t unpack_write_pair;

  alt_me_fetch_unpack u_unpack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .plan_unpack_cmd_valid(fifo_unpack_cmd_valid),
      .plan_unpack_cmd      (fifo_unpack_cmd),
      .unpack_plan_cmd_ready(unpack_fifo_cmd_ready),
      .beat_unpack_valid    (fifo_unpack_beat_valid),
      .beat_unpack_beat     (fifo_unpack_beat),
      .unpack_beat_ready    (unpack_fifo_beat_ready),
      .unpack_edge_rd_en    (unpack_edge_rd_en),
      .unpack_edge_rd_addr  (unpack_edge_rd_addr),
      .unpack_write_valid   (unpack_write_valid),
      .unpack_write_pair    (unpack_write_pair)
  );

  // store writes and completion
  alt_me_fetch_write u_write (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unpack_edge_rd_en    (unpack_edge_rd_en),
      .unpack_edge_rd_addr  (unpack_edge_rd_addr),
      .unpack_write_valid   (unpack_write_valid),
      .unpack_write_pair    (unpack_write_pair),
      .fetch_ctrl_done_valid(fetch_ctrl_done_valid),
      .fetch_ctrl_done_error(fetch_ctrl_done_error),
      .fetch_win_wr_valid   (fetch_win_wr_valid),
      .fetch_win_wr         (fetch_win_wr),
      .fetch_cur_wr_valid   (fetch_cur_wr_valid),
      .fetch_cur_wr         (fetch_cur_wr)
  );

endmodule
