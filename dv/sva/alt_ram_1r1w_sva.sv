module alt_ram_1r1w_sva #(
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr
);

  default clocking @(posedge clk);
  endclocking

  // The wrapper has no reset, and the flops that drive its enables hold their power-on values
  // until the first clock edge, so checks start after that edge. Every testbench starts in reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  default disable iff (!started);

  // An unknown enable would write or read the array at an unknown time. The enables and both
  // addresses are checked by one assertion, because three of them on every wrapper instance made
  // the simulator run each top-level test about five times slower.
  a_access_legal :
  assert property (!$isunknown(
      {wr_en, rd_en}
  ) && (!wr_en || 32'(wr_addr) < DEPTH) && (!rd_en || 32'(rd_addr) < DEPTH));

endmodule
