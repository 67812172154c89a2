module miter
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned Contexts = 2,
    localparam int unsigned ContextWidth = Contexts > 1 ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic eng_ctl_pu_start_valid,
    input logic [ContextWidth-1:0] eng_ctl_pu_start_context,
    input tz_pu_t eng_ctl_pu_start,
    input logic issue_ctl_pass_valid,
    input logic [ContextWidth-1:0] issue_ctl_pass_context,
    input logic issue_ctl_copy_valid,
    input logic [ContextWidth-1:0] issue_ctl_copy_context,
    input logic issue_ctl_rate_valid,
    input logic [ContextWidth-1:0] issue_ctl_rate_context,
    input logic [PointWidth-1:0] issue_ctl_rate_point,
    input logic cmp_ctl_valid,
    input logic [ContextWidth-1:0] cmp_ctl_context,
    input logic cmp_ctl_hit,
    input tz_key_t cmp_ctl_winner
);

  localparam int unsigned RateLanes = rate_lanes(N);

  typedef struct packed {
    logic [Contexts-1:0] idle;
    logic [Contexts-1:0] ready;
    logic [Contexts-1:0] copy;
    logic [Contexts-1:0] centre_pass;
    tz_cand_t [Contexts-1:0][PassCandidates-1:0] cand;
    logic [Contexts-1:0][PassCandidates-1:0][RateWidth-1:0] rate;
    tz_key_t [Contexts-1:0] best;
    tz_pu_t [Contexts-1:0] pu;
    logic [Contexts-1:0][CapWidth-1:0] charged;
    logic [Contexts-1:0][CapWidth-1:0] evaluated;
    logic [Contexts-1:0][WinRowWidth-1:0] copy_row;
    logic [Contexts-1:0][WinColumnWidth-1:0] copy_column;
  } control_outputs_t;

  control_outputs_t original;
  control_outputs_t mutant;

  alt_me_tz_control #(
      .N(N),
      .Contexts(Contexts)
  ) u_original (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eng_ctl_pu_start_valid  (eng_ctl_pu_start_valid),
      .eng_ctl_pu_start_context(eng_ctl_pu_start_context),
      .eng_ctl_pu_start        (eng_ctl_pu_start),
      .issue_ctl_pass_valid    (issue_ctl_pass_valid),
      .issue_ctl_pass_context  (issue_ctl_pass_context),
      .issue_ctl_copy_valid    (issue_ctl_copy_valid),
      .issue_ctl_copy_context  (issue_ctl_copy_context),
      .issue_ctl_rate_valid    (issue_ctl_rate_valid),
      .issue_ctl_rate_context  (issue_ctl_rate_context),
      .issue_ctl_rate_point    (issue_ctl_rate_point),
      .cmp_ctl_valid           (cmp_ctl_valid),
      .cmp_ctl_context         (cmp_ctl_context),
      .cmp_ctl_hit             (cmp_ctl_hit),
      .cmp_ctl_winner          (cmp_ctl_winner),
      .ctl_eng_idle            (original.idle),
      .ctl_eng_ready           (original.ready),
      .ctl_eng_copy            (original.copy),
      .ctl_eng_centre_pass     (original.centre_pass),
      .ctl_eng_cand            (original.cand),
      .ctl_sad_rate            (original.rate),
      .ctl_cmp_best            (original.best),
      .ctl_eng_pu              (original.pu),
      .ctl_eng_charged         (original.charged),
      .ctl_eng_evaluated       (original.evaluated),
      .ctl_eng_copy_row        (original.copy_row),
      .ctl_eng_copy_column     (original.copy_column)
  );

  alt_me_tz_control_mutant #(
      .N(N),
      .Contexts(Contexts)
  ) u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eng_ctl_pu_start_valid  (eng_ctl_pu_start_valid),
      .eng_ctl_pu_start_context(eng_ctl_pu_start_context),
      .eng_ctl_pu_start        (eng_ctl_pu_start),
      .issue_ctl_pass_valid    (issue_ctl_pass_valid),
      .issue_ctl_pass_context  (issue_ctl_pass_context),
      .issue_ctl_copy_valid    (issue_ctl_copy_valid),
      .issue_ctl_copy_context  (issue_ctl_copy_context),
      .issue_ctl_rate_valid    (issue_ctl_rate_valid),
      .issue_ctl_rate_context  (issue_ctl_rate_context),
      .issue_ctl_rate_point    (issue_ctl_rate_point),
      .cmp_ctl_valid           (cmp_ctl_valid),
      .cmp_ctl_context         (cmp_ctl_context),
      .cmp_ctl_hit             (cmp_ctl_hit),
      .cmp_ctl_winner          (cmp_ctl_winner),
      .ctl_eng_idle            (mutant.idle),
      .ctl_eng_ready           (mutant.ready),
      .ctl_eng_copy            (mutant.copy),
      .ctl_eng_centre_pass     (mutant.centre_pass),
      .ctl_eng_cand            (mutant.cand),
      .ctl_sad_rate            (mutant.rate),
      .ctl_cmp_best            (mutant.best),
      .ctl_eng_pu              (mutant.pu),
      .ctl_eng_charged         (mutant.charged),
      .ctl_eng_evaluated       (mutant.evaluated),
      .ctl_eng_copy_row        (mutant.copy_row),
      .ctl_eng_copy_column     (mutant.copy_column)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The compare stage answers the pass that the issue stage started, and the issue stage starts
  // a pass only for a ready context, which stays busy until that answer.
  always_comb begin
    if (cmp_ctl_valid) assume (u_original.phase_q[cmp_ctl_context] == CtxBusy);
  end

  // The flops without reset power up with the same values in both copies. Any start state of
  // the original is then matched by the same state of the mutant.
  always_comb begin
    if (!started_q) begin
      assume (u_original.pu_q == u_mutant.pu_q);
      assume (u_original.row_base_q == u_mutant.row_base_q);
      assume (u_original.column_base_q == u_mutant.column_base_q);
      assume (u_original.copy_row_q == u_mutant.copy_row_q);
      assume (u_original.copy_column_q == u_mutant.copy_column_q);
      assume (u_original.gen_context_q == u_mutant.gen_context_q);
      assume (u_original.gen_centre_x_q == u_mutant.gen_centre_x_q);
      assume (u_original.gen_centre_y_q == u_mutant.gen_centre_y_q);
      assume (u_original.gen_expansion_q == u_mutant.gen_expansion_q);
      assume (u_original.gen_charge_q == u_mutant.gen_charge_q);
      assume (u_original.gen1_context_q == u_mutant.gen1_context_q);
      assume (u_original.gen1_point_valid_q == u_mutant.gen1_point_valid_q);
      assume (u_original.gen1_mv_x_q == u_mutant.gen1_mv_x_q);
      assume (u_original.gen1_mv_y_q == u_mutant.gen1_mv_y_q);
      assume (u_original.gen1_norm_q == u_mutant.gen1_norm_q);
      assume (u_original.gen1_row_q == u_mutant.gen1_row_q);
      assume (u_original.gen1_column_sum_q == u_mutant.gen1_column_sum_q);
    end
  end

  for (genvar context_index = 0; context_index < Contexts; context_index++) begin : g_context
    for (genvar point = 0; point < PassCandidates; point++) begin : g_point
      always_comb begin
        if (!started_q) begin
          assume (u_original.g_context[context_index].g_cand[point].cand_q ==
                  u_mutant.g_context[context_index].g_cand[point].cand_q);
          assume (u_original.g_context[context_index].g_cand[point].rate_q ==
                  u_mutant.g_context[context_index].g_cand[point].rate_q);
        end
      end
    end
  end

  for (genvar lane = 0; lane < RateLanes; lane++) begin : g_lane
    always_comb begin
      if (!started_q) begin
        assume (u_original.g_rate[lane].u_rate.tag_s1 == u_mutant.g_rate[lane].u_rate.tag_s1);
        assume (u_original.g_rate[lane].u_rate.tag_s2 == u_mutant.g_rate[lane].u_rate.tag_s2);
        assume (u_original.g_rate[lane].u_rate.tag_s3 == u_mutant.g_rate[lane].u_rate.tag_s3);
        assume (u_original.g_rate[lane].u_rate.lambda_s1 == u_mutant.g_rate[lane].u_rate.lambda_s1);
        assume (u_original.g_rate[lane].u_rate.lambda_s2 == u_mutant.g_rate[lane].u_rate.lambda_s2);
        assume (u_original.g_rate[lane].u_rate.lambda_s3 == u_mutant.g_rate[lane].u_rate.lambda_s3);
        assume (u_original.g_rate[lane].u_rate.diff_x_s1 == u_mutant.g_rate[lane].u_rate.diff_x_s1);
        assume (u_original.g_rate[lane].u_rate.diff_y_s1 == u_mutant.g_rate[lane].u_rate.diff_y_s1);
        assume (u_original.g_rate[lane].u_rate.magnitude_x_s2 ==
                u_mutant.g_rate[lane].u_rate.magnitude_x_s2);
        assume (u_original.g_rate[lane].u_rate.magnitude_y_s2 ==
                u_mutant.g_rate[lane].u_rate.magnitude_y_s2);
        assume (u_original.g_rate[lane].u_rate.bits_s3 == u_mutant.g_rate[lane].u_rate.bits_s3);
        assume (u_original.g_rate[lane].u_rate.rate_ctl_tag ==
                u_mutant.g_rate[lane].u_rate.rate_ctl_tag);
        assume (u_original.g_rate[lane].u_rate.rate_ctl_rate ==
                u_mutant.g_rate[lane].u_rate.rate_ctl_rate);
      end
    end
  end

  // outputs, the charge only where the engine reads it, which is for the copy
  always_comb begin
    assert (original.idle == mutant.idle);
    assert (original.ready == mutant.ready);
    assert (original.copy == mutant.copy);
    assert (original.centre_pass == mutant.centre_pass);
    assert (original.cand == mutant.cand);
    assert (original.rate == mutant.rate);
    assert (original.best == mutant.best);
    assert (original.pu == mutant.pu);
    assert (original.evaluated == mutant.evaluated);
    assert (original.copy_row == mutant.copy_row);
    assert (original.copy_column == mutant.copy_column);
  end

  for (genvar context_index = 0; context_index < Contexts; context_index++) begin : g_charged
    always_comb begin
      if (original.copy[context_index]) begin
        assert (original.charged[context_index] == mutant.charged[context_index]);
      end

      // the charge agrees once the centre phase has loaded it
      if (u_original.phase_q[context_index] >= CtxReady) begin
        assert (u_original.charged_q[context_index] == u_mutant.charged_q[context_index]);
      end
    end
  end

  // every other flop agrees, so the induction closes
  always_comb begin
    assert (u_original.phase_q == u_mutant.phase_q);
    assert (u_original.centre_pass_q == u_mutant.centre_pass_q);
    assert (u_original.expansion_q == u_mutant.expansion_q);
    assert (u_original.misses_q == u_mutant.misses_q);
    assert (u_original.evaluated_q == u_mutant.evaluated_q);
    assert (u_original.centre_x_q == u_mutant.centre_x_q);
    assert (u_original.centre_y_q == u_mutant.centre_y_q);
    assert (u_original.best_q == u_mutant.best_q);
    assert (u_original.pu_q == u_mutant.pu_q);
    assert (u_original.row_base_q == u_mutant.row_base_q);
    assert (u_original.column_base_q == u_mutant.column_base_q);
    assert (u_original.copy_row_q == u_mutant.copy_row_q);
    assert (u_original.copy_column_q == u_mutant.copy_column_q);
    assert (u_original.gen_valid_q == u_mutant.gen_valid_q);
    assert (u_original.gen_context_q == u_mutant.gen_context_q);
    assert (u_original.gen_centre_x_q == u_mutant.gen_centre_x_q);
    assert (u_original.gen_centre_y_q == u_mutant.gen_centre_y_q);
    assert (u_original.gen_expansion_q == u_mutant.gen_expansion_q);
    assert (u_original.gen_charge_q == u_mutant.gen_charge_q);
    assert (u_original.gen1_valid_q == u_mutant.gen1_valid_q);
    assert (u_original.gen1_context_q == u_mutant.gen1_context_q);
    assert (u_original.gen1_point_valid_q == u_mutant.gen1_point_valid_q);
    assert (u_original.gen1_mv_x_q == u_mutant.gen1_mv_x_q);
    assert (u_original.gen1_mv_y_q == u_mutant.gen1_mv_y_q);
    assert (u_original.gen1_norm_q == u_mutant.gen1_norm_q);
    assert (u_original.gen1_row_q == u_mutant.gen1_row_q);
    assert (u_original.gen1_column_sum_q == u_mutant.gen1_column_sum_q);
  end

  for (genvar lane = 0; lane < RateLanes; lane++) begin : g_lane_agree
    always_comb begin
      assert (u_original.g_rate[lane].u_rate.valid_s1 == u_mutant.g_rate[lane].u_rate.valid_s1);
      assert (u_original.g_rate[lane].u_rate.valid_s2 == u_mutant.g_rate[lane].u_rate.valid_s2);
      assert (u_original.g_rate[lane].u_rate.valid_s3 == u_mutant.g_rate[lane].u_rate.valid_s3);
      assert (u_original.g_rate[lane].u_rate.rate_ctl_valid ==
              u_mutant.g_rate[lane].u_rate.rate_ctl_valid);
      assert (u_original.g_rate[lane].u_rate.tag_s1 == u_mutant.g_rate[lane].u_rate.tag_s1);
      assert (u_original.g_rate[lane].u_rate.tag_s2 == u_mutant.g_rate[lane].u_rate.tag_s2);
      assert (u_original.g_rate[lane].u_rate.tag_s3 == u_mutant.g_rate[lane].u_rate.tag_s3);
      assert (u_original.g_rate[lane].u_rate.lambda_s1 == u_mutant.g_rate[lane].u_rate.lambda_s1);
      assert (u_original.g_rate[lane].u_rate.lambda_s2 == u_mutant.g_rate[lane].u_rate.lambda_s2);
      assert (u_original.g_rate[lane].u_rate.lambda_s3 == u_mutant.g_rate[lane].u_rate.lambda_s3);
      assert (u_original.g_rate[lane].u_rate.diff_x_s1 == u_mutant.g_rate[lane].u_rate.diff_x_s1);
      assert (u_original.g_rate[lane].u_rate.diff_y_s1 == u_mutant.g_rate[lane].u_rate.diff_y_s1);
      assert (u_original.g_rate[lane].u_rate.magnitude_x_s2 ==
              u_mutant.g_rate[lane].u_rate.magnitude_x_s2);
      assert (u_original.g_rate[lane].u_rate.magnitude_y_s2 ==
              u_mutant.g_rate[lane].u_rate.magnitude_y_s2);
      assert (u_original.g_rate[lane].u_rate.bits_s3 == u_mutant.g_rate[lane].u_rate.bits_s3);
      assert (u_original.g_rate[lane].u_rate.rate_ctl_tag ==
              u_mutant.g_rate[lane].u_rate.rate_ctl_tag);
      assert (u_original.g_rate[lane].u_rate.rate_ctl_rate ==
              u_mutant.g_rate[lane].u_rate.rate_ctl_rate);
    end
  end

  // a decision after a fresh centre pass, and a copy, are reached
  always_comb begin
    cover (started_q && cmp_ctl_valid && original.centre_pass[cmp_ctl_context]);
    cover (started_q && original.copy[0]);
  end

endmodule
