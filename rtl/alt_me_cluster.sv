module alt_me_cluster
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned Part = 0
) (
    input logic clk,
    input logic rst_n,
    input logic test_en,

    input logic ctrl_eng_start_valid,
    input me_ctu_job_t ctrl_eng_job,
    output logic eng_ctrl_win_release_valid,
    output logic eng_ctrl_win_release_slot,
    output logic eng_ctrl_done_valid,
    output logic eng_ctrl_done_slot,

    output me_win_rd_t [WinBanks-1:0] eng_win_rd,
    input logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data,
    output me_cur_rd_t eng_cur_rd,
    input logic [N*SampleWidth-1:0] cur_eng_data,
    output me_cur_rd_t fme_cur_rd,
    input logic [N*SampleWidth-1:0] cur_fme_data,

    output logic fme_part_result_valid,
    output me_pu_result_t fme_part_result
);

  logic clk_cluster;
  logic cluster_clock_enable;
  logic eng_clock_request;
  logic interp_busy;
  logic fme_busy;

  // engine to refinement
  logic eng_fme_job_valid;
  me_fme_job_t eng_fme_job;
  logic fme_eng_job_ready;
  logic eng_fme_block_valid;
  logic [2:0] eng_fme_block_beat;
  logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] eng_fme_block_rows;
  logic fme_eng_done_valid;
  logic fme_eng_done_slot;

  // interpolation to cost
  localparam int unsigned Phases = alt_me_fme_pkg::fme_phases(N);

  logic interp_cost_job_valid;
  me_fme_job_t interp_cost_job;
  logic interp_cost_job_parity;
  logic cost_interp_job_ready;
  logic interp_cost_row_valid;
  alt_me_fme_pkg::me_fme_row_t interp_cost_row;
  logic [Phases-1:0][alt_me_fme_pkg::FracSteps-1:0][N-1:0][SampleWidth-1:0] interp_cost_pred;

  // the start pulse opens the gate for the edge that captures it
  assign cluster_clock_enable = ctrl_eng_start_valid | eng_clock_request | interp_busy | fme_busy;

  alt_clock_gate u_clock_gate (
      .clk(clk),
      .en(cluster_clock_enable),
      .test_en(test_en),
      .clk_gated(clk_cluster)
  );

  alt_me_tz_engine #(
      .N(N),
      .Part(Part)
  ) u_engine (
      .clk(clk_cluster),
      .rst_n(rst_n),
      .eng_clock_request(eng_clock_request),
      .ctrl_eng_start_valid(ctrl_eng_start_valid),
      .ctrl_eng_job(ctrl_eng_job),
      .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid),
      .eng_ctrl_win_release_slot(eng_ctrl_win_release_slot),
      .eng_ctrl_done_valid(eng_ctrl_done_valid),
      .eng_ctrl_done_slot(eng_ctrl_done_slot),
      .eng_win_rd(eng_win_rd),
      .win_eng_data(win_eng_data),
      .eng_cur_rd(eng_cur_rd),
      .cur_eng_data(cur_eng_data),
      .eng_fme_job_valid(eng_fme_job_valid),
      .eng_fme_job(eng_fme_job),
      .fme_eng_job_ready(fme_eng_job_ready),
      .eng_fme_block_valid(eng_fme_block_valid),
      .eng_fme_block_beat(eng_fme_block_beat),
      .eng_fme_block_rows(eng_fme_block_rows),
      .fme_eng_done_valid(fme_eng_done_valid),
      .fme_eng_done_slot(fme_eng_done_slot)
  );

  alt_me_interp #(
      .N(N)
  ) u_interp (
      .clk(clk_cluster),
      .rst_n(rst_n),
      .interp_busy(interp_busy),
      .eng_fme_job_valid(eng_fme_job_valid),
      .eng_fme_job(eng_fme_job),
      .fme_eng_job_ready(fme_eng_job_ready),
      .eng_fme_block_valid(eng_fme_block_valid),
      .eng_fme_block_beat(eng_fme_block_beat),
      .eng_fme_block_rows(eng_fme_block_rows),
      .interp_cost_job_valid(interp_cost_job_valid),
      .interp_cost_job(interp_cost_job),
      .interp_cost_job_parity(interp_cost_job_parity),
      .cost_interp_job_ready(cost_interp_job_ready),
      .interp_cost_row_valid(interp_cost_row_valid),
      .interp_cost_row(interp_cost_row),
      .interp_cost_pred(interp_cost_pred)
  );

  alt_me_fme_cost #(
      .N(N)
  ) u_fme_cost (
      .clk(clk_cluster),
      .rst_n(rst_n),
      .fme_busy(fme_busy),
      .interp_cost_job_valid(interp_cost_job_valid),
      .interp_cost_job(interp_cost_job),
      .interp_cost_job_parity(interp_cost_job_parity),
      .cost_interp_job_ready(cost_interp_job_ready),
      .interp_cost_row_valid(interp_cost_row_valid),
      .interp_cost_row(interp_cost_row),
      .interp_cost_pred(interp_cost_pred),
      .fme_cur_rd(fme_cur_rd),
      .cur_fme_data(cur_fme_data),
      .fme_part_result_valid(fme_part_result_valid),
      .fme_part_result(fme_part_result),
      .fme_eng_done_valid(fme_eng_done_valid),
      .fme_eng_done_slot(fme_eng_done_slot)
  );

endmodule
