module alt_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             mark
);

  localparam int POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic                   in_ready;
  logic                   out_valid;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  alt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // occupancy from the handshakes
  logic push;
  logic pop;
  logic [COUNT_WIDTH-1:0] held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (push != pop) begin
      held <= push ? held + 1'b1 : held - 1'b1;
    end
  end

  // One push chosen by the solver carries the token. It must leave after exactly the entries
  // that were held when it went in, which covers loss, duplication and reordering of any entry.
  logic tracking;
  logic tracked;
  logic take;
  logic [COUNT_WIDTH-1:0] ahead;
  logic [WIDTH-1:0] token;

  assign take = push && mark && !tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked  <= 1'b0;
      ahead    <= '0;
    end else if (take) begin
      tracking <= 1'b1;
      tracked  <= 1'b1;
      ahead    <= held - COUNT_WIDTH'(pop);
    end else if (tracking && pop) begin
      tracking <= ahead != '0;
      ahead    <= ahead - COUNT_WIDTH'(ahead != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (take) token <= in_data;
  end

  // properties
  always_comb begin
    if (rst_n) begin
      a_count_is_occupancy : assert (count == held);
      a_in_ready : assert (in_ready == (held != FULL_COUNT));
      a_out_valid : assert (out_valid == (held != '0));
      a_token_inside : assert (!tracking || ahead < held);
      a_token_in_order : assert (!tracking || ahead != '0 || (out_valid && out_data == token));
    end
  end

  // reachability of the token leaving a fifo that was full meanwhile
  logic seen_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_full <= 1'b0;
    end else if (tracking && held == FULL_COUNT) begin
      seen_full <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_token_out : cover (tracked && !tracking && seen_full);
    end
  end

  // internal state, for the induction
  logic [POINTER_WIDTH:0] token_place;
  logic [POINTER_WIDTH:0] write_place;

  assign token_place = (POINTER_WIDTH + 1)'(u_fifo.read_pointer) + (POINTER_WIDTH + 1)'(ahead);
  assign write_place = (POINTER_WIDTH + 1)'(u_fifo.read_pointer) + (POINTER_WIDTH + 1)'(held);

  always_comb begin
    if (rst_n) begin
      a_count_range : assert (held <= FULL_COUNT);
      a_token_stored :
      assert (!tracking ||
          u_fifo.storage[POINTER_WIDTH'(token_place % (POINTER_WIDTH + 1)'(DEPTH))] == token);
      a_write_pointer :
      assert (u_fifo.write_pointer == POINTER_WIDTH'(write_place % (POINTER_WIDTH + 1)'(DEPTH)));
      a_read_pointer :
      assert ((POINTER_WIDTH + 1)'(u_fifo.read_pointer) < (POINTER_WIDTH + 1)'(DEPTH));
    end
  end

endmodule
