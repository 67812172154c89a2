module alt_me_tz_engine
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned Part = 0,
    parameter int unsigned Contexts = (N == 64) ? 1 : (N == 8) ? 4 : 2
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    output logic                                                   eng_clock_request,
    input  logic                                                   ctrl_eng_start_valid,
    input  me_ctu_job_t                                            ctrl_eng_job,
    output logic                                                   eng_ctrl_win_release_valid,
    output logic                                                   eng_ctrl_win_release_slot,
    output logic                                                   eng_ctrl_done_valid,
    output logic                                                   eng_ctrl_done_slot,
    output me_win_rd_t  [     WinBanks-1:0]                        eng_win_rd,
    input  logic        [     WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data,
    output me_cur_rd_t                                             eng_cur_rd,
    input  logic        [N*SampleWidth-1:0]                        cur_eng_data,
    output logic                                                   eng_fme_job_valid,
    output me_fme_job_t                                            eng_fme_job,
    input  logic                                                   fme_eng_job_ready,
    output logic                                                   eng_fme_block_valid,
    output logic        [              2:0]                        eng_fme_block_beat,
    output logic        [     WinBanks-1:0][(N+8)*SampleWidth-1:0] eng_fme_block_rows,
    input  logic                                                   fme_eng_done_valid,
    input  logic                                                   fme_eng_done_slot
);

`ifndef ALT_NETLIST_Part
  `define ALT_NETLIST_Part 0
`endif

  // the netlist was built for one parameter set, and the other instances keep the RTL
  if (N == `ALT_NETLIST_N && Part == `ALT_NETLIST_Part) begin : g_netlist
    alt_me_tz_engine_netlist u_netlist (
        .clk(clk),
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
  end else begin : g_rtl
    alt_me_tz_engine_rtl #(
        .N(N),
        .Part(Part),
        .Contexts(Contexts)
    ) u_rtl (
        .clk(clk),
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
  end

endmodule
