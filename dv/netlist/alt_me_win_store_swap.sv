module alt_me_win_store
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned RowFirst = 0,
    parameter int unsigned RowCount = WinRows
) (
    input logic clk,
    input logic rst_n,

    input logic       fetch_win_wr_valid,
    input me_win_wr_t fetch_win_wr,

    input  me_win_rd_t [WinBanks-1:0]                        eng_win_rd,
    output logic       [WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data
);

`ifndef ALT_NETLIST_RowFirst
  `define ALT_NETLIST_RowFirst 0
`endif
`ifndef ALT_NETLIST_RowCount
  `define ALT_NETLIST_RowCount WinRows
`endif

  // the netlist was built for one parameter set, and the other instances keep the RTL
  if (N == `ALT_NETLIST_N && RowFirst == `ALT_NETLIST_RowFirst &&
      RowCount == `ALT_NETLIST_RowCount) begin : g_netlist
    alt_me_win_store_netlist u_netlist (
        .clk(clk),
        .rst_n(rst_n),
        .fetch_win_wr_valid(fetch_win_wr_valid),
        .fetch_win_wr(fetch_win_wr),
        .eng_win_rd(eng_win_rd),
        .win_eng_data(win_eng_data)
    );
  end else begin : g_rtl
    alt_me_win_store_rtl #(
        .N(N),
        .RowFirst(RowFirst),
        .RowCount(RowCount)
    ) u_rtl (
        .clk(clk),
        .rst_n(rst_n),
        .fetch_win_wr_valid(fetch_win_wr_valid),
        .fetch_win_wr(fetch_win_wr),
        .eng_win_rd(eng_win_rd),
        .win_eng_data(win_eng_data)
    );
  end

endmodule
