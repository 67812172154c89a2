module alt_me_fme_tree #(
    parameter  int unsigned COUNT     = 16,
    parameter  int unsigned IN_WIDTH  = 10,
    parameter  int unsigned TAG_WIDTH = 1,
    localparam int unsigned Levels    = $clog2(COUNT),
    localparam int unsigned OutWidth  = IN_WIDTH + Levels
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic [TAG_WIDTH-1:0]               in_tag,
    input  logic [    COUNT-1:0][IN_WIDTH-1:0] in_terms,
    output logic                               out_valid,
    output logic [TAG_WIDTH-1:0]               out_tag,
    output logic [ OutWidth-1:0]               out_sum
);

  // two adder levels a stage, and a register after the last level
  localparam int unsigned Stages = (Levels + 1) / 2;

  function automatic int unsigned nodes(input int unsigned level);
    return (COUNT + (1 << level) - 1) >> level;
  endfunction

  if (Levels == 0) begin : g_single
    assign out_valid = in_valid;
    assign out_tag   = in_tag;
    assign out_sum   = in_terms[0];
  end else begin : g_tree
    logic [Stages-1:0] valid_q;
    logic [Stages-1:0][TAG_WIDTH-1:0] tag_q;
    logic [Stages-1:0] enable;

    for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
      logic [TAG_WIDTH-1:0] previous_tag;

      if (stage == 0) begin : g_first
        assign enable[stage] = in_valid;
        assign previous_tag  = in_tag;
      end else begin : g_next
        assign enable[stage] = valid_q[stage-1];
        assign previous_tag  = tag_q[stage-1];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid_q[stage] <= 1'b0;
        else valid_q[stage] <= enable[stage];
      end

      always_ff @(posedge clk) begin
        if (enable[stage]) tag_q[stage] <= previous_tag;
      end
    end

    for (genvar level = 1; level <= Levels; level++) begin : g_level
      localparam int unsigned Width = IN_WIDTH + level;
      localparam int unsigned Nodes = nodes(level);
      localparam int unsigned Inputs = nodes(level - 1);
      localparam bit Registered = level % 2 == 0 || level == Levels;
      logic [Inputs-1:0][Width-2:0] terms;
      logic [ Nodes-1:0][Width-1:0] sum;
      logic [ Nodes-1:0][Width-1:0] value;

      if (level == 1) begin : g_inputs
        assign terms = in_terms;
      end else begin : g_inner
        assign terms = g_level[level-1].value;
      end

      for (genvar node = 0; node < Nodes; node++) begin : g_node
        if (2 * node + 1 < Inputs) begin : g_pair
          assign sum[node] = Width'(terms[2*node]) + Width'(terms[2*node+1]);
        end else begin : g_pass
          assign sum[node] = Width'(terms[2*node]);
        end
      end

      if (Registered) begin : g_register
        always_ff @(posedge clk) begin
          if (enable[(level-1)/2]) value <= sum;
        end
      end else begin : g_wire
        assign value = sum;
      end
    end

    assign out_valid = valid_q[Stages-1];
    assign out_tag   = tag_q[Stages-1];
    assign out_sum   = g_level[Levels].value[0];
  end

endmodule
