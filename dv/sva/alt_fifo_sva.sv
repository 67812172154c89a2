module alt_fifo_sva #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;
  logic [COUNT_WIDTH-1:0] count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // occupancy
  a_count_range :
  assert property (count <= COUNT_WIDTH'(DEPTH));

  a_no_push_when_full :
  assert property (count == COUNT_WIDTH'(DEPTH) |-> !in_ready);

  a_ready_when_not_full :
  assert property (count != COUNT_WIDTH'(DEPTH) |-> in_ready);

  a_no_pop_when_empty :
  assert property (count == '0 |-> !out_valid);

  a_valid_when_not_empty :
  assert property (count != '0 |-> out_valid);

  a_count_follows_transfers :
  assert property (1'b1 |=> count == $past(count_next));

  // output handshake
  a_out_held_until_taken :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  c_full :
  cover property (count == COUNT_WIDTH'(DEPTH));

  c_push_and_pop :
  cover property (push && pop);

endmodule
