module alt_me_tz_compare
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned Contexts = 2,
    localparam int unsigned ContextWidth = Contexts > 1 ? $clog2(Contexts) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sad_cmp_valid,
    input  logic    [  ContextWidth-1:0] sad_cmp_context,
    input  tz_key_t [PassCandidates-1:0] sad_cmp_key,
    input  tz_key_t [      Contexts-1:0] ctl_cmp_best,
    output logic                         cmp_ctl_valid,
    output logic    [  ContextWidth-1:0] cmp_ctl_context,
    output logic                         cmp_ctl_hit,
    output tz_key_t                      cmp_ctl_winner
);

  // keys are unique per vector, so an equal pair holds the same candidate twice
  function automatic tz_key_t lower(input tz_key_t key_a, input tz_key_t key_b);
    return key_b < key_a ? key_b : key_a;
  endfunction

  logic [3:1] valid_q;
  logic [ContextWidth-1:0] context_q[1:3];
  tz_key_t best;
  tz_key_t level1_q[8];
  tz_key_t level2_q[4];
  tz_key_t level3_q[2];
  logic [PassCandidates-1:0] improves_q;
  logic hit_q[2:3];

  // context number as an array index, constant for one context so that no read leaves an array
  function automatic logic [ContextWidth-1:0] context_entry(input logic [ContextWidth-1:0] value);
    return Contexts < 2 || int'(value) >= int'(Contexts) ? '0 : value;
  endfunction

  assign best = ctl_cmp_best[context_entry(sad_cmp_context)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      cmp_ctl_valid <= 1'b0;
    end else begin
      valid_q <= {valid_q[2:1], sad_cmp_valid};
      cmp_ctl_valid <= valid_q[3];
    end
  end

  // level 1, and every candidate against the best so far
  always_ff @(posedge clk) begin
    if (sad_cmp_valid) begin
      context_q[1] <= sad_cmp_context;
      for (int unsigned index = 0; index < 8; index++) begin
        level1_q[index] <= lower(sad_cmp_key[2*index], sad_cmp_key[2*index+1]);
      end
      for (int unsigned index = 0; index < PassCandidates; index++) begin
        improves_q[index] <= sad_cmp_key[index] < best;
      end
    end
  end

  // level 2, and the hit
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      context_q[2] <= context_q[1];
      hit_q[2] <= |improves_q;
      for (int unsigned index = 0; index < 4; index++) begin
        level2_q[index] <= lower(level1_q[2*index], level1_q[2*index+1]);
      end
    end
  end

  // level 3
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      context_q[3] <= context_q[2];
      hit_q[3] <= hit_q[2];
      for (int unsigned index = 0; index < 2; index++) begin
        level3_q[index] <= lower(level2_q[2*index], level2_q[2*index+1]);
      end
    end
  end

  // level 4
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      cmp_ctl_context <= context_q[3];
      cmp_ctl_hit <= hit_q[3];
      cmp_ctl_winner <= lower(level3_q[0], level3_q[1]);
    end
  end

endmodule
