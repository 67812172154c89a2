module alt_me_tz_sad_tree
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16,
    localparam int unsigned Levels = $clog2(N),
    localparam int unsigned SumWidth = SampleWidth + Levels
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     sad_tree_valid,
    input  logic                     sad_tree_bank_valid,
    input  logic [N*SampleWidth-1:0] sad_tree_reference,
    input  logic [N*SampleWidth-1:0] sad_tree_current,
    output logic [     SumWidth-1:0] tree_sad_sum
);

  // one flop stage for the differences, then one per two adder levels
  localparam int unsigned TreeStages = (Levels + 1) / 2;

  logic [TreeStages-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[TreeStages-2:0], sad_tree_valid};
  end

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Width = SampleWidth + level;
    localparam int unsigned Nodes = N >> level;

    logic [Width-1:0] node[Nodes];

    if (level == 0) begin : g_difference
      for (genvar sample = 0; sample < N; sample ++) begin : g_sample
        logic [SampleWidth-1:0] reference;
        logic [SampleWidth-1:0] current;

        assign reference = sad_tree_reference[sample*SampleWidth+:SampleWidth];
        assign current   = sad_tree_current[sample*SampleWidth+:SampleWidth];

        // an idle bank feeds zero, so its partial sums stay defined
        always_ff @(posedge clk) begin
          if (sad_tree_valid) begin
            if (!sad_tree_bank_valid) node[sample] <= '0;
            else if (reference > current) node[sample] <= reference - current;
            else node[sample] <= current - reference;
          end
        end
      end
    end else begin : g_sum
      for (genvar index = 0; index < Nodes; index++) begin : g_node
        logic [Width-1:0] sum;

        assign sum = Width'(g_level[level-1].node[2*index]) +
            Width'(g_level[level-1].node[2*index+1]);

        if (level % 2 == 0 || level == Levels) begin : g_flop
          always_ff @(posedge clk) begin
            if (valid_q[(level-1)/2]) node[index] <= sum;
          end
        end else begin : g_wire
          assign node[index] = sum;
        end
      end
    end
  end

  assign tree_sad_sum = g_level[Levels].node[0];

endmodule
