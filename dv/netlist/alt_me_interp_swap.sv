module alt_me_interp
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter  int unsigned N      = 16,
    localparam int unsigned Phases = fme_phases(N)
) (
    input logic clk,
    input logic rst_n,
    output logic interp_busy,
    input logic eng_fme_job_valid,
    input me_fme_job_t eng_fme_job,
    output logic fme_eng_job_ready,
    input logic eng_fme_block_valid,
    input logic [2:0] eng_fme_block_beat,
    input logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] eng_fme_block_rows,
    output logic interp_cost_job_valid,
    output me_fme_job_t interp_cost_job,
    output logic interp_cost_job_parity,
    input logic cost_interp_job_ready,
    output logic interp_cost_row_valid,
    output me_fme_row_t interp_cost_row,
    output logic [Phases-1:0][FracSteps-1:0][N-1:0][SampleWidth-1:0] interp_cost_pred
);

  // the netlist was built for one parameter set, and the other instances keep the RTL
  if (N == `ALT_NETLIST_N) begin : g_netlist
    alt_me_interp_netlist u_netlist (
        .clk(clk),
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
  end else begin : g_rtl
    alt_me_interp_rtl #(
        .N(N)
    ) u_rtl (
        .clk(clk),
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
  end

endmodule
