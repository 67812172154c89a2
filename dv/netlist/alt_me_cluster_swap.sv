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

`ifndef ALT_NETLIST_Part
  `define ALT_NETLIST_Part 0
`endif

  // the netlist was built for one parameter set, and the other instances keep the RTL
  if (N == `ALT_NETLIST_N && Part == `ALT_NETLIST_Part) begin : g_netlist
    alt_me_cluster_netlist u_netlist (
        .clk(clk),
        .rst_n(rst_n),
        .test_en(test_en),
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
        .fme_cur_rd(fme_cur_rd),
        .cur_fme_data(cur_fme_data),
        .fme_part_result_valid(fme_part_result_valid),
        .fme_part_result(fme_part_result)
    );
  end else begin : g_rtl
    alt_me_cluster_rtl #(
        .N(N),
        .Part(Part)
    ) u_rtl (
        .clk(clk),
        .rst_n(rst_n),
        .test_en(test_en),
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
        .fme_cur_rd(fme_cur_rd),
        .cur_fme_data(cur_fme_data),
        .fme_part_result_valid(fme_part_result_valid),
        .fme_part_result(fme_part_result)
    );
  end

endmodule
