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

  localparam int POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);

  logic push;
  logic pop;
  logic [COUNT_WIDTH-1:0] count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  // entries in push order, each expected out once and in turn
  logic [WIDTH-1:0] expected[DEPTH];
  logic [POINTER_WIDTH-1:0] expected_write;
  logic [POINTER_WIDTH-1:0] expected_read;
  logic [COUNT_WIDTH-1:0] expected_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_write <= '0;
      expected_read  <= '0;
      expected_count <= '0;
    end else begin
      if (push) expected_write <= expected_write == LAST_ENTRY ? '0 : expected_write + 1'b1;
      if (pop) expected_read <= expected_read == LAST_ENTRY ? '0 : expected_read + 1'b1;
      expected_count <= expected_count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) expected[expected_write] <= in_data;
  end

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

  a_count_is_occupancy :
  assert property (count == expected_count);

  // nothing lost, nothing duplicated, order kept
  a_out_in_order :
  assert property (out_valid |-> out_data == expected[expected_read]);

  // output handshake
  a_out_held_until_taken :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  c_full :
  cover property (count == COUNT_WIDTH'(DEPTH));

  c_push_and_pop :
  cover property (push && pop);

endmodule
