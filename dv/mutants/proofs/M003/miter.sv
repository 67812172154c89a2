module miter
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 8,
    parameter int unsigned Contexts = 2,
    localparam int unsigned ContextWidth = Contexts > 1 ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic issue_sad_valid,
    input logic issue_sad_first,
    input logic issue_sad_last,
    input logic [ContextWidth-1:0] issue_sad_context,
    input logic issue_sad_feed,
    input logic [WinBanks-1:0] issue_sad_bank_valid,
    input logic [WinBanks-1:0][PointWidth-1:0] issue_sad_bank_delay,
    input logic [N*SampleWidth-1:0] cur_eng_data,
    input logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data,
    input tz_cand_t [Contexts-1:0][PassCandidates-1:0] ctl_sad_cand,
    input logic [Contexts-1:0][PassCandidates-1:0][RateWidth-1:0] ctl_sad_rate
);

  logic original_valid;
  logic [ContextWidth-1:0] original_context;
  tz_key_t [PassCandidates-1:0] original_key;
  logic mutant_valid;
  logic [ContextWidth-1:0] mutant_context;
  tz_key_t [PassCandidates-1:0] mutant_key;

  alt_me_tz_sad #(
      .N(N),
      .Contexts(Contexts)
  ) u_original (
      .clk                 (clk),
      .rst_n               (rst_n),
      .issue_sad_valid     (issue_sad_valid),
      .issue_sad_first     (issue_sad_first),
      .issue_sad_last      (issue_sad_last),
      .issue_sad_context   (issue_sad_context),
      .issue_sad_feed      (issue_sad_feed),
      .issue_sad_bank_valid(issue_sad_bank_valid),
      .issue_sad_bank_delay(issue_sad_bank_delay),
      .cur_eng_data        (cur_eng_data),
      .win_eng_data        (win_eng_data),
      .ctl_sad_cand        (ctl_sad_cand),
      .ctl_sad_rate        (ctl_sad_rate),
      .sad_cmp_valid       (original_valid),
      .sad_cmp_context     (original_context),
      .sad_cmp_key         (original_key)
  );

  alt_me_tz_sad_mutant #(
      .N(N),
      .Contexts(Contexts)
  ) u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .issue_sad_valid     (issue_sad_valid),
      .issue_sad_first     (issue_sad_first),
      .issue_sad_last      (issue_sad_last),
      .issue_sad_context   (issue_sad_context),
      .issue_sad_feed      (issue_sad_feed),
      .issue_sad_bank_valid(issue_sad_bank_valid),
      .issue_sad_bank_delay(issue_sad_bank_delay),
      .cur_eng_data        (cur_eng_data),
      .win_eng_data        (win_eng_data),
      .ctl_sad_cand        (ctl_sad_cand),
      .ctl_sad_rate        (ctl_sad_rate),
      .sad_cmp_valid       (mutant_valid),
      .sad_cmp_context     (mutant_context),
      .sad_cmp_key         (mutant_key)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The flops without reset power up with the same values in both copies. Any start state of
  // the original is then matched by the same state of the mutant.
  always_comb begin
    if (!started_q) begin
      assume (u_original.bank_delay_q == u_mutant.bank_delay_q);
      assume (u_original.line_q == u_mutant.line_q);
      assume (u_original.current_row_q == u_mutant.current_row_q);
      assume (u_original.accumulator_q == u_mutant.accumulator_q);
      assume (u_original.sad_cmp_key == u_mutant.sad_cmp_key);
    end
  end

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_tree_start
    always_comb begin
      if (!started_q) begin
        assume (u_original.g_tree[bank].u_tree.g_level[0].node ==
                u_mutant.g_tree[bank].u_tree.g_level[0].node);
        assume (u_original.g_tree[bank].u_tree.g_level[2].node ==
                u_mutant.g_tree[bank].u_tree.g_level[2].node);
        assume (u_original.g_tree[bank].u_tree.g_level[3].node ==
                u_mutant.g_tree[bank].u_tree.g_level[3].node);
      end
    end
  end

  // the context register has been loaded since reset
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (original_valid) loaded_q <= 1'b1;
  end

  // outputs, the context and keys only with valid
  always_comb begin
    assert (original_valid == mutant_valid);
    if (original_valid) begin
      assert (original_context == mutant_context);
      assert (original_key == mutant_key);
    end
  end

  // every other flop agrees, so the induction closes
  always_comb begin
    assert (u_original.info_q == u_mutant.info_q);
    assert (u_original.bank_valid_q == u_mutant.bank_valid_q);
    assert (u_original.bank_delay_q == u_mutant.bank_delay_q);
    assert (u_original.line_q == u_mutant.line_q);
    assert (u_original.current_row_q == u_mutant.current_row_q);
    assert (u_original.accumulator_q == u_mutant.accumulator_q);
    assert (u_original.sad_cmp_key == u_mutant.sad_cmp_key);
    if (loaded_q) assert (original_context == mutant_context);
  end

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_tree_agree
    always_comb begin
      assert (u_original.g_tree[bank].u_tree.valid_q == u_mutant.g_tree[bank].u_tree.valid_q);
      assert (u_original.g_tree[bank].u_tree.g_level[0].node ==
              u_mutant.g_tree[bank].u_tree.g_level[0].node);
      assert (u_original.g_tree[bank].u_tree.g_level[2].node ==
              u_mutant.g_tree[bank].u_tree.g_level[2].node);
      assert (u_original.g_tree[bank].u_tree.g_level[3].node ==
              u_mutant.g_tree[bank].u_tree.g_level[3].node);
    end
  end

  // the outputs are exercised, with a context other than the mutant's reset value
  always_comb begin
    cover (started_q && original_valid && original_context == '0);
  end

endmodule
