module alt_me_tz_control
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
    input tz_key_t cmp_ctl_winner,
    output logic [Contexts-1:0] ctl_eng_idle,
    output logic [Contexts-1:0] ctl_eng_ready,
    output logic [Contexts-1:0] ctl_eng_copy,
    output logic [Contexts-1:0] ctl_eng_centre_pass,
    output tz_cand_t [Contexts-1:0][PassCandidates-1:0] ctl_eng_cand,
    output logic [Contexts-1:0][PassCandidates-1:0][RateWidth-1:0] ctl_sad_rate,
    output tz_key_t [Contexts-1:0] ctl_cmp_best,
    output tz_pu_t [Contexts-1:0] ctl_eng_pu,
    output logic [Contexts-1:0][CapWidth-1:0] ctl_eng_charged,
    output logic [Contexts-1:0][CapWidth-1:0] ctl_eng_evaluated,
    output logic [Contexts-1:0][WinRowWidth-1:0] ctl_eng_copy_row,
    output logic [Contexts-1:0][WinColumnWidth-1:0] ctl_eng_copy_column
);

  localparam int unsigned RateTagWidth = ContextWidth + PointWidth;
  localparam int unsigned CountWidth = $clog2(PassCandidates + 1);
  localparam logic signed [WideMvWidth-1:0] RangeLimit = WideMvWidth'(SearchRange);
  localparam int unsigned Period = bank_period(N);
  localparam int unsigned PeriodWidth = $clog2(Period);
  localparam logic [PointWidth-1:0] RingMask = PointWidth'(Period - 1);
  localparam int unsigned RateLanes = rate_lanes(N);
  localparam int unsigned LanePoints = PassCandidates / RateLanes;

  // context state
  tz_phase_e phase_q[Contexts];
  tz_pu_t pu_q[Contexts];
  logic [WinRowWidth-1:0] row_base_q[Contexts];
  logic [WinColumnWidth-1:0] column_base_q[Contexts];
  logic centre_pass_q[Contexts];
  logic [ExpansionWidth-1:0] expansion_q[Contexts];
  logic [1:0] misses_q[Contexts];
  logic [CapWidth-1:0] charged_q[Contexts];
  logic [CapWidth-1:0] evaluated_q[Contexts];
  logic signed [IntMvWidth-1:0] centre_x_q[Contexts];
  logic signed [IntMvWidth-1:0] centre_y_q[Contexts];
  tz_key_t best_q[Contexts];
  logic [WinRowWidth-1:0] copy_row_q[Contexts];
  logic [WinColumnWidth-1:0] copy_column_q[Contexts];

  // decision
  logic dec_valid;
  logic [ContextWidth-1:0] dec_context;
  logic [CapWidth-1:0] dec_cap;
  logic dec_nostop;
  logic dec_centre_pass;
  logic [ExpansionWidth-1:0] dec_expansion;
  logic [CapWidth-1:0] dec_charged;
  logic signed [IntMvWidth-1:0] dec_centre_x;
  logic signed [IntMvWidth-1:0] dec_centre_y;
  tz_key_t dec_best;
  logic signed [IntMvWidth-1:0] dec_mv_x;
  logic signed [IntMvWidth-1:0] dec_mv_y;
  logic [1:0] dec_misses;
  logic dec_cap_reached;
  logic dec_moved;
  logic dec_last_expansion;
  logic dec_stop_rules;
  logic dec_iteration_end;
  logic dec_continue;
  logic dec_restart;
  logic dec_next;
  logic [CapWidth-1:0] dec_left;
  logic [ChargeWidth-1:0] dec_charge;

  // candidate generation
  logic gen_valid_q;
  logic [ContextWidth-1:0] gen_context_q;
  logic signed [IntMvWidth-1:0] gen_centre_x_q;
  logic signed [IntMvWidth-1:0] gen_centre_y_q;
  logic [ExpansionWidth-1:0] gen_expansion_q;
  logic [ChargeWidth-1:0] gen_charge_q;
  logic [WinRowWidth-1:0] gen_row_base;
  logic [WinColumnWidth-1:0] gen_column_base;

  logic gen1_valid_q;
  logic [ContextWidth-1:0] gen1_context_q;
  logic [PassCandidates-1:0] gen1_point_valid_q;
  logic signed [IntMvWidth-1:0] gen1_mv_x_q[PassCandidates];
  logic signed [IntMvWidth-1:0] gen1_mv_y_q[PassCandidates];
  logic [NormWidth-1:0] gen1_norm_q[PassCandidates];
  logic [WinRowWidth-1:0] gen1_row_q[PassCandidates];
  logic signed [WrapWidth-1:0] gen1_column_sum_q[PassCandidates];

  logic [CountWidth-1:0] gen2_evaluated;

  // rate
  logic [RateLanes-1:0] rate_valid;
  logic [RateLanes-1:0][RateTagWidth-1:0] rate_tag;
  logic [RateLanes-1:0][RateWidth-1:0] rate_value;

  // context number as an array index, constant for one context so that no read leaves an array
  function automatic logic [ContextWidth-1:0] context_entry(input logic [ContextWidth-1:0] value);
    return Contexts < 2 || int'(value) >= int'(Contexts) ? '0 : value;
  endfunction

  function automatic logic [NormWidth-1:0] magnitude(input logic signed [WideMvWidth-1:0] value);
    return NormWidth'(value < 0 ? -value : value);
  endfunction

  // decision on the winner of a pass
  assign dec_valid = cmp_ctl_valid;
  assign dec_context = cmp_ctl_context;
  assign dec_cap = pu_q[context_entry(dec_context)].cap;
  assign dec_nostop = pu_q[context_entry(dec_context)].nostop;
  assign dec_centre_pass = centre_pass_q[context_entry(dec_context)];
  assign dec_expansion = expansion_q[context_entry(dec_context)];
  assign dec_charged = charged_q[context_entry(dec_context)];
  assign dec_centre_x = centre_x_q[context_entry(dec_context)];
  assign dec_centre_y = centre_y_q[context_entry(dec_context)];
  assign dec_best = cmp_ctl_hit ? cmp_ctl_winner : best_q[context_entry(dec_context)];
  assign dec_mv_x = dec_best.mv_x_biased ^ MvBias;
  assign dec_mv_y = dec_best.mv_y_biased ^ MvBias;
  assign dec_misses = cmp_ctl_hit ? 2'd0 : misses_q[context_entry(dec_context)] + 2'd1;
  assign dec_cap_reached = dec_charged == dec_cap;
  assign dec_moved = dec_mv_x != dec_centre_x || dec_mv_y != dec_centre_y;
  assign dec_last_expansion = dec_expansion == ExpansionWidth'(LastExpansion);
  assign dec_stop_rules = !dec_nostop;
  assign dec_iteration_end = dec_cap_reached || dec_last_expansion ||
      (dec_stop_rules && dec_misses == 2'(MissLimit));
  assign dec_continue = !dec_centre_pass && !dec_iteration_end;
  assign dec_restart = !dec_cap_reached && (dec_centre_pass ||
      (dec_iteration_end && (!dec_stop_rules || dec_moved)));
  assign dec_next = dec_continue || dec_restart;
  assign dec_left = dec_cap - dec_charged;
  assign dec_charge = dec_left >= CapWidth'(PassCandidates) ? ChargeWidth'(PassCandidates) :
      ChargeWidth'(dec_left);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid_q <= 1'b0;
    end else begin
      gen_valid_q <= dec_valid && dec_next;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid && dec_next) begin
      gen_context_q <= dec_context;
      gen_centre_x_q <= dec_restart ? dec_mv_x : dec_centre_x;
      gen_centre_y_q <= dec_restart ? dec_mv_y : dec_centre_y;
      gen_expansion_q <= dec_restart ? '0 : dec_expansion + 1'b1;
      gen_charge_q <= dec_charge;
    end
  end

  // points, range and addresses
  assign gen_row_base = row_base_q[context_entry(gen_context_q)];
  assign gen_column_base = column_base_q[context_entry(gen_context_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen1_valid_q <= 1'b0;
    end else begin
      gen1_valid_q <= gen_valid_q;
    end
  end

  for (genvar point = 0; point < PassCandidates; point++) begin : g_point
    logic signed [WideMvWidth-1:0] mv_x;
    logic signed [WideMvWidth-1:0] mv_y;
    logic in_range;
    logic charged;
    logic signed [WrapWidth-1:0] column_sum;
    logic [PointWidth-1:0] delay;
    logic [RowOffsetWidth-1:0] row_offset;

    assign mv_x = WideMvWidth'(gen_centre_x_q) + point_offset(
        gen_expansion_q, PointWidth'(point), 1'b0
    );
    assign mv_y = WideMvWidth'(gen_centre_y_q) + point_offset(
        gen_expansion_q, PointWidth'(point), 1'b1
    );
    assign in_range = mv_x >= -RangeLimit && mv_x <= RangeLimit &&
        mv_y >= -RangeLimit && mv_y <= RangeLimit;
    assign charged = ChargeWidth'(point) < gen_charge_q;
    assign column_sum = WrapWidth'(signed'({1'b0, gen_column_base})) + WrapWidth'(mv_x);

    always_ff @(posedge clk) begin
      if (gen_valid_q) begin
        gen1_point_valid_q[point] <= in_range && charged;
        gen1_mv_x_q[point] <= IntMvWidth'(mv_x);
        gen1_mv_y_q[point] <= IntMvWidth'(mv_y);
        gen1_norm_q[point] <= magnitude(mv_x) + magnitude(mv_y);
        gen1_row_q[point] <= gen_row_base + WinRowWidth'(mv_y);
        gen1_column_sum_q[point] <= column_sum;
      end
    end

    // d = (w - k) mod 16 (mod 8 for 8x8 pus), and the first row read is (0 - d) mod N
    assign delay = (gen1_row_q[point][PointWidth-1:0] - PointWidth'(point)) & RingMask;
    assign row_offset = delay == '0 ? '0 : RowOffsetWidth'(N) - RowOffsetWidth'(delay);
  end

  always_ff @(posedge clk) begin
    if (gen_valid_q) gen1_context_q <= gen_context_q;
  end

  always_comb begin
    gen2_evaluated = '0;
    for (int unsigned point = 0; point < PassCandidates; point++) begin
      gen2_evaluated = gen2_evaluated + CountWidth'(gen1_point_valid_q[point]);
    end
  end

  // pass rates, one candidate per lane and issue cycle
  for (genvar lane = 0; lane < RateLanes; lane++) begin : g_rate
    logic [PointWidth-1:0] point;

    assign point = issue_ctl_rate_point + PointWidth'(lane * LanePoints);

    alt_me_tz_rate #(
        .RateTagWidth(RateTagWidth)
    ) u_rate (
        .clk            (clk),
        .rst_n          (rst_n),
        .ctl_rate_valid (issue_ctl_rate_valid),
        .ctl_rate_tag   ({issue_ctl_rate_context, point}),
        .ctl_rate_lambda(pu_q[context_entry(issue_ctl_rate_context)].lambda),
        .ctl_rate_mvp_x (pu_q[context_entry(issue_ctl_rate_context)].mvp_x),
        .ctl_rate_mvp_y (pu_q[context_entry(issue_ctl_rate_context)].mvp_y),
        .ctl_rate_mv_x  (ctl_eng_cand[context_entry(issue_ctl_rate_context)][point].mv_x),
        .ctl_rate_mv_y  (ctl_eng_cand[context_entry(issue_ctl_rate_context)][point].mv_y),
        .rate_ctl_valid (rate_valid[lane]),
        .rate_ctl_tag   (rate_tag[lane]),
        .rate_ctl_rate  (rate_value[lane])
    );
  end

  // contexts
  for (genvar context_index = 0; context_index < Contexts; context_index++) begin : g_context
    logic pu_start;
    logic pass_start;
    logic copy_start;
    logic decide;
    logic generated;
    logic signed [IntMvWidth-1:0] best_x;
    logic signed [IntMvWidth-1:0] best_y;

    assign pu_start = eng_ctl_pu_start_valid &&
        eng_ctl_pu_start_context == ContextWidth'(context_index);
    assign pass_start = issue_ctl_pass_valid &&
        issue_ctl_pass_context == ContextWidth'(context_index);
    assign copy_start = issue_ctl_copy_valid &&
        issue_ctl_copy_context == ContextWidth'(context_index);
    assign decide = dec_valid && dec_context == ContextWidth'(context_index);
    assign generated = gen1_valid_q && gen1_context_q == ContextWidth'(context_index);
    assign best_x = best_q[context_index].mv_x_biased ^ MvBias;
    assign best_y = best_q[context_index].mv_y_biased ^ MvBias;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q[context_index] <= CtxIdle;
      end else begin
        unique case (phase_q[context_index])
          CtxIdle:   if (pu_start) phase_q[context_index] <= CtxStart;
          CtxStart:  phase_q[context_index] <= CtxCentre;
          CtxCentre: phase_q[context_index] <= CtxReady;
          CtxReady:  if (pass_start) phase_q[context_index] <= CtxBusy;
          CtxBusy: begin
            if (decide) phase_q[context_index] <= dec_next ? CtxGen : CtxFinish;
          end
          CtxGen:    if (generated) phase_q[context_index] <= CtxReady;
          CtxFinish: phase_q[context_index] <= CtxCopy;
          CtxCopy:   if (copy_start) phase_q[context_index] <= CtxIdle;
        endcase
      end
    end

    // search state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        centre_pass_q[context_index] <= 1'b0;
        expansion_q[context_index] <= '0;
        misses_q[context_index] <= '0;
        charged_q[context_index] <= '0;
        evaluated_q[context_index] <= '0;
        centre_x_q[context_index] <= '0;
        centre_y_q[context_index] <= '0;
        best_q[context_index] <= WorstKey;
      end else if (phase_q[context_index] == CtxCentre) begin
        centre_pass_q[context_index] <= 1'b1;
        expansion_q[context_index] <= '0;
        misses_q[context_index] <= '0;
        charged_q[context_index] <= CapWidth'(1);
        evaluated_q[context_index] <= CapWidth'(1);
        centre_x_q[context_index] <= '0;
        centre_y_q[context_index] <= '0;
        best_q[context_index] <= WorstKey;
      end else if (decide) begin
        centre_pass_q[context_index] <= 1'b0;
        expansion_q[context_index] <= dec_restart ? '0 : expansion_q[context_index] + 1'b1;
        misses_q[context_index] <= dec_restart ? '0 : dec_misses;
        if (dec_next) charged_q[context_index] <= charged_q[context_index] + CapWidth'(dec_charge);
        if (dec_restart) begin
          centre_x_q[context_index] <= dec_mv_x;
          centre_y_q[context_index] <= dec_mv_y;
        end
        best_q[context_index] <= dec_best;
      end else if (generated) begin
        evaluated_q[context_index] <= evaluated_q[context_index] + CapWidth'(gen2_evaluated);
      end
    end

    // pu and its window origin
    always_ff @(posedge clk) begin
      if (pu_start) pu_q[context_index] <= eng_ctl_pu_start;
      if (phase_q[context_index] == CtxStart) begin
        row_base_q[context_index] <= WinRowWidth'(WinTopMargin) +
            WinRowWidth'({pu_q[context_index].pu_y8, 3'd0});
        column_base_q[context_index] <= wrap_column(
            WrapWidth'({pu_q[context_index].win_base_slot, 4'd0}) + WrapWidth'(WinLeftMargin) +
            WrapWidth'({pu_q[context_index].pu_x8, 3'd0})
        );
      end
    end

    // refinement block origin around the winner
    always_ff @(posedge clk) begin
      if (phase_q[context_index] == CtxFinish) begin
        copy_row_q[context_index] <= row_base_q[context_index] + $unsigned(
            best_y
        ) - WinRowWidth'(FilterMargin);
        copy_column_q[context_index] <= wrap_column(
            WrapWidth'(signed'({1'b0, column_base_q[context_index]})) + WrapWidth'(best_x) -
            WrapWidth'(FilterMargin)
        );
      end
    end

    // candidate set, the centre pass puts its vector on bank w mod 16 (w mod 8 for 8x8 pus) so
    // that d = 0
    for (genvar point = 0; point < PassCandidates; point++) begin : g_cand
      localparam bit FirstGroup = point < Period;
      localparam int unsigned Lane = point / LanePoints;

      tz_cand_t cand_q;
      logic [RateWidth-1:0] rate_q;
      logic centre_point;

      assign centre_point = FirstGroup &&
          row_base_q[context_index][PeriodWidth-1:0] == PeriodWidth'(point);

      always_ff @(posedge clk) begin
        if (phase_q[context_index] == CtxCentre) begin
          cand_q <= '{
              valid: centre_point,
              mv_x: '0,
              mv_y: '0,
              norm: '0,
              row: row_base_q[context_index],
              row_offset: '0,
              column: column_base_q[context_index],
              delay: '0
          };
        end else if (generated) begin
          cand_q <= '{
              valid: gen1_point_valid_q[point],
              mv_x: gen1_mv_x_q[point],
              mv_y: gen1_mv_y_q[point],
              norm: gen1_norm_q[point],
              row: gen1_row_q[point] + WinRowWidth'(g_point[point].row_offset),
              row_offset: g_point[point].row_offset,
              column: wrap_column(gen1_column_sum_q[point]),
              delay: g_point[point].delay
          };
        end
      end

      always_ff @(posedge clk) begin
        if (rate_valid[Lane] &&
            rate_tag[Lane] == {ContextWidth'(context_index), PointWidth'(point)}) begin
          rate_q <= rate_value[Lane];
        end
      end

      assign ctl_eng_cand[context_index][point] = cand_q;
      assign ctl_sad_rate[context_index][point] = rate_q;
    end

    // outputs
    assign ctl_eng_idle[context_index] = phase_q[context_index] == CtxIdle;
    assign ctl_eng_ready[context_index] = phase_q[context_index] == CtxReady;
    assign ctl_eng_copy[context_index] = phase_q[context_index] == CtxCopy;
    assign ctl_eng_centre_pass[context_index] = centre_pass_q[context_index];
    assign ctl_cmp_best[context_index] = best_q[context_index];
    assign ctl_eng_pu[context_index] = pu_q[context_index];
    assign ctl_eng_charged[context_index] = charged_q[context_index];
    assign ctl_eng_evaluated[context_index] = evaluated_q[context_index];
    assign ctl_eng_copy_row[context_index] = copy_row_q[context_index];
    assign ctl_eng_copy_column[context_index] = copy_column_q[context_index];
  end

endmodule
