module alt_me_fme_cost
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter  int unsigned N      = 16,
    localparam int unsigned Phases = fme_phases(N)
) (
    input logic clk,
    input logic rst_n,
    output logic fme_busy,
    input logic interp_cost_job_valid,
    input me_fme_job_t interp_cost_job,
    input logic interp_cost_job_parity,
    output logic cost_interp_job_ready,
    input logic interp_cost_row_valid,
    input me_fme_row_t interp_cost_row,
    input logic [Phases-1:0][FracSteps-1:0][N-1:0][SampleWidth-1:0] interp_cost_pred,
    output me_cur_rd_t fme_cur_rd,
    input logic [N*SampleWidth-1:0] cur_fme_data,
    output logic fme_part_result_valid,
    output me_pu_result_t fme_part_result,
    output logic fme_eng_done_valid,
    output logic fme_eng_done_slot
);

  // the netlist was built for one parameter set, and the other instances keep the RTL
  if (N == `ALT_NETLIST_N) begin : g_netlist
    alt_me_fme_cost_netlist u_netlist (
        .clk(clk),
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
  end else begin : g_rtl
    alt_me_fme_cost_rtl #(
        .N(N)
    ) u_rtl (
        .clk(clk),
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
  end

endmodule
