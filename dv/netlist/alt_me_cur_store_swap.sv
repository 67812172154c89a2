module alt_me_cur_store
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16
) (
    input logic clk,
    input logic rst_n,

    input logic       fetch_cur_wr_valid,
    input me_cur_wr_t fetch_cur_wr,

    input  me_cur_rd_t                     eng_cur_rd,
    output logic       [N*SampleWidth-1:0] cur_eng_data,

    input  me_cur_rd_t                     fme_cur_rd,
    output logic       [N*SampleWidth-1:0] cur_fme_data
);

  // the netlist was built for one parameter set, and the other instances keep the RTL
  if (N == `ALT_NETLIST_N) begin : g_netlist
    alt_me_cur_store_netlist u_netlist (
        .clk(clk),
        .rst_n(rst_n),
        .fetch_cur_wr_valid(fetch_cur_wr_valid),
        .fetch_cur_wr(fetch_cur_wr),
        .eng_cur_rd(eng_cur_rd),
        .cur_eng_data(cur_eng_data),
        .fme_cur_rd(fme_cur_rd),
        .cur_fme_data(cur_fme_data)
    );
  end else begin : g_rtl
    alt_me_cur_store_rtl #(
        .N(N)
    ) u_rtl (
        .clk(clk),
        .rst_n(rst_n),
        .fetch_cur_wr_valid(fetch_cur_wr_valid),
        .fetch_cur_wr(fetch_cur_wr),
        .eng_cur_rd(eng_cur_rd),
        .cur_eng_data(cur_eng_data),
        .fme_cur_rd(fme_cur_rd),
        .cur_fme_data(cur_fme_data)
    );
  end

endmodule
