module alt_me_tz_control_formal
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 64,
    parameter int unsigned Contexts = 1,
    parameter int unsigned CapLimit = CapMax,
    parameter bit Timed = 1'b0,
    parameter int unsigned DecisionDelay = 4,
    parameter int unsigned ReadyWait = 1,
    localparam int unsigned ContextWidth = Contexts > 1 ? $clog2(Contexts) : 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       eng_ctl_pu_start_valid,
    input logic    [ContextWidth-1:0] eng_ctl_pu_start_context,
    input tz_pu_t                     eng_ctl_pu_start,
    input logic                       issue_ctl_pass_valid,
    input logic    [ContextWidth-1:0] issue_ctl_pass_context,
    input logic                       issue_ctl_copy_valid,
    input logic    [ContextWidth-1:0] issue_ctl_copy_context,
    input logic                       issue_ctl_rate_valid,
    input logic    [ContextWidth-1:0] issue_ctl_rate_context,
    input logic    [  PointWidth-1:0] issue_ctl_rate_point,
    input logic                       cmp_ctl_valid,
    input logic    [ContextWidth-1:0] cmp_ctl_context,
    input logic                       cmp_ctl_hit,
    input tz_key_t                    cmp_ctl_winner
);

  localparam int unsigned CountWidth = 6;
  localparam int unsigned WideWidth = 12;
  localparam int unsigned PassBound = 1 + (CapLimit - 1 + PassCandidates - 1) / PassCandidates;
  localparam int unsigned PassCycles = ReadyWait + DecisionDelay + 2;

  logic [Contexts-1:0] ctl_eng_idle;
  logic [Contexts-1:0] ctl_eng_ready;
  logic [Contexts-1:0] ctl_eng_copy;
  logic [Contexts-1:0] ctl_eng_centre_pass;
  tz_cand_t [Contexts-1:0][PassCandidates-1:0] ctl_eng_cand;
  logic [Contexts-1:0][PassCandidates-1:0][RateWidth-1:0] ctl_sad_rate;
  tz_key_t [Contexts-1:0] ctl_cmp_best;
  tz_pu_t [Contexts-1:0] ctl_eng_pu;
  logic [Contexts-1:0][CapWidth-1:0] ctl_eng_charged;
  logic [Contexts-1:0][CapWidth-1:0] ctl_eng_evaluated;
  logic [Contexts-1:0][WinRowWidth-1:0] ctl_eng_copy_row;
  logic [Contexts-1:0][WinColumnWidth-1:0] ctl_eng_copy_column;

  alt_me_tz_control #(
      .N       (N),
      .Contexts(Contexts)
  ) u_control (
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
      .ctl_eng_idle            (ctl_eng_idle),
      .ctl_eng_ready           (ctl_eng_ready),
      .ctl_eng_copy            (ctl_eng_copy),
      .ctl_eng_centre_pass     (ctl_eng_centre_pass),
      .ctl_eng_cand            (ctl_eng_cand),
      .ctl_sad_rate            (ctl_sad_rate),
      .ctl_cmp_best            (ctl_cmp_best),
      .ctl_eng_pu              (ctl_eng_pu),
      .ctl_eng_charged         (ctl_eng_charged),
      .ctl_eng_evaluated       (ctl_eng_evaluated),
      .ctl_eng_copy_row        (ctl_eng_copy_row),
      .ctl_eng_copy_column     (ctl_eng_copy_column)
  );

  // start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  // the charge of the pass in the second generation stage
  logic [ChargeWidth-1:0] gen1_charge_q;

  always_ff @(posedge clk) begin
    if (u_control.gen_valid_q) gen1_charge_q <= u_control.gen_charge_q;
  end

  // The dispatch starts a pu on an idle context with a cap of 1 to the limit, the issue starts
  // a pass of a ready context and a copy of a finished one, and the comparator decides only a
  // context whose pass is in flight.
  always_comb begin
    if (first) assume (!rst_n);
    if (rst_n && eng_ctl_pu_start_valid) begin
      assume (int'(eng_ctl_pu_start_context) < int'(Contexts));
      assume (ctl_eng_idle[eng_ctl_pu_start_context]);
      assume (eng_ctl_pu_start.cap != '0 && eng_ctl_pu_start.cap <= CapWidth'(CapLimit));
    end
    if (rst_n && issue_ctl_pass_valid) begin
      assume (int'(issue_ctl_pass_context) < int'(Contexts));
      assume (ctl_eng_ready[issue_ctl_pass_context]);
    end
    if (rst_n && issue_ctl_copy_valid) begin
      assume (int'(issue_ctl_copy_context) < int'(Contexts));
      assume (ctl_eng_copy[issue_ctl_copy_context]);
    end
    if (rst_n && cmp_ctl_valid) begin
      assume (int'(cmp_ctl_context) < int'(Contexts));
      assume (u_control.phase_q[cmp_ctl_context] == CtxBusy);
    end
  end

  for (genvar context_index = 0; context_index < Contexts; context_index++) begin : g_context
    logic pu_start;
    logic pass_start;
    logic decide;
    logic gen0;
    logic gen1;
    logic active;
    tz_phase_e phase;
    logic [WideWidth-1:0] cap;
    logic [WideWidth-1:0] charged;
    logic [WideWidth-1:0] evaluated;
    logic [WideWidth-1:0] passes;
    logic [WideWidth-1:0] charges;
    logic [CountWidth-1:0] passes_q;
    logic [CountWidth-1:0] charges_q;
    logic [WideWidth-1:0] pass_bound;
    logic [WideWidth-1:0] cycle_bound;
    logic [WideWidth-1:0] ready_age_q;
    logic [WideWidth-1:0] busy_age_q;
    logic [WideWidth-1:0] age_q;

    assign pu_start = eng_ctl_pu_start_valid &&
        eng_ctl_pu_start_context == ContextWidth'(context_index);
    assign pass_start = issue_ctl_pass_valid &&
        issue_ctl_pass_context == ContextWidth'(context_index);
    assign decide = cmp_ctl_valid && cmp_ctl_context == ContextWidth'(context_index);
    assign gen0 = u_control.gen_valid_q && u_control.gen_context_q == ContextWidth'(context_index);
    assign gen1 = u_control.gen1_valid_q &&
        u_control.gen1_context_q == ContextWidth'(context_index);

    assign phase = u_control.phase_q[context_index];
    assign active = phase != CtxIdle && phase != CtxStart && phase != CtxCentre;
    assign cap = WideWidth'(ctl_eng_pu[context_index].cap);
    assign charged = WideWidth'(ctl_eng_charged[context_index]);
    assign evaluated = WideWidth'(ctl_eng_evaluated[context_index]);
    assign passes = WideWidth'(passes_q);
    assign charges = WideWidth'(charges_q);

    // 1 + ceil((cap - 1) / 16) passes, and the cycles of that many under the timed neighbours
    assign pass_bound = 1 + ((cap + WideWidth'(PassCandidates - 2)) >> 4);
    assign cycle_bound = 2 + pass_bound * WideWidth'(PassCycles);

    // passes issued and passes charged since the pu started, the centre pass included
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passes_q  <= '0;
        charges_q <= '0;
      end else if (pu_start) begin
        passes_q  <= '0;
        charges_q <= '0;
      end else begin
        if (phase == CtxCentre) charges_q <= CountWidth'(1);
        if (pass_start) passes_q <= passes_q + 1'b1;
        if (decide && u_control.dec_next) charges_q <= charges_q + 1'b1;
      end
    end

    // cycles since the start, waiting for the pass and with the pass in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
        ready_age_q <= '0;
        busy_age_q <= '0;
      end else begin
        age_q <= pu_start ? WideWidth'(1) : phase == CtxIdle ? '0 : age_q + 1'b1;
        ready_age_q <= phase == CtxReady ? ready_age_q + 1'b1 : '0;
        busy_age_q <= phase == CtxBusy ? busy_age_q + 1'b1 : '0;
      end
    end

    // Timed neighbours issue a pass within ReadyWait cycles of its context becoming ready,
    // decide it DecisionDelay cycles after it starts and take a copy at once.
    if (Timed) begin : g_timed
      always_comb begin
        if (rst_n) begin
          assume (!ctl_eng_ready[context_index] || pass_start ||
              ready_age_q < WideWidth'(ReadyWait - 1));
          assume (decide == (phase == CtxBusy && busy_age_q == WideWidth'(DecisionDelay - 1)));
          assume (!ctl_eng_copy[context_index] ||
              (issue_ctl_copy_valid && issue_ctl_copy_context == ContextWidth'(context_index)));
        end
      end
    end

    // properties
    always_comb begin
      if (rst_n) begin
        a_charge_within_cap : assert (!active || charged <= cap);
        a_evaluated_within_charge : assert (!active || evaluated <= charged);
        a_pass_bound : assert (!active || passes <= pass_bound);
      end
    end

    if (Timed) begin : g_cycles
      always_comb begin
        if (rst_n) begin
          a_cycle_bound : assert (phase == CtxIdle || age_q <= cycle_bound);
          c_longest_pu :
          cover (phase == CtxCopy && passes == WideWidth'(PassBound) &&
              age_q == 2 + WideWidth'(PassBound * PassCycles) && charged == cap);
        end
      end
    end

    // Internal state, for the induction. Every charge but the last is 16 points, and the last
    // one reaches the cap. The generation stages hold the pass of a context in CtxGen.
    always_comb begin
      if (rst_n) begin
        h_cap : assert (phase == CtxIdle || (cap != '0 && cap <= WideWidth'(CapLimit)));
        h_counts_start :
        assert (!(phase == CtxStart || phase == CtxCentre) || (passes == '0 && charges == '0));
        h_counts_waiting :
        assert (!(phase == CtxReady || phase == CtxGen) || passes + 1 == charges);
        h_counts_in_flight :
        assert (!(phase == CtxBusy || phase == CtxFinish || phase == CtxCopy) || passes == charges);
        h_charges :
        assert (!active || (charges != '0 && (charged + 15 == charges << 4 ||
            (charged == cap && charged + 30 >= charges << 4))));
        h_gen_phase : assert ((phase == CtxGen) == (gen0 || gen1) && !(gen0 && gen1));
        h_gen0 : assert (!gen0 || evaluated + WideWidth'(u_control.gen_charge_q) <= charged);
        h_gen1 :
        assert (!gen1 || (evaluated + WideWidth'(gen1_charge_q) <= charged &&
            (u_control.gen1_point_valid_q >> gen1_charge_q) == '0));
      end
    end

    if (Timed) begin : g_timed_state
      always_comb begin
        if (rst_n) begin
          h_age_start : assert (phase != CtxStart || age_q == WideWidth'(1));
          h_age_centre : assert (phase != CtxCentre || age_q == WideWidth'(2));
          h_age_ready :
          assert (phase != CtxReady || (ready_age_q < WideWidth'(ReadyWait) &&
              age_q <= 3 + passes * WideWidth'(PassCycles) + ready_age_q));
          h_age_busy :
          assert (phase != CtxBusy || (busy_age_q < WideWidth'(DecisionDelay) &&
              age_q <= WideWidth'(ReadyWait + 3) + (passes - 1) * WideWidth'(PassCycles) +
              busy_age_q));
          h_age_gen :
          assert (phase != CtxGen || age_q <= WideWidth'(ReadyWait + DecisionDelay + 3) +
              (passes - 1) * WideWidth'(PassCycles) + WideWidth'(gen1));
          h_age_finish :
          assert (phase != CtxFinish || age_q <= WideWidth'(ReadyWait + DecisionDelay + 3) +
              (passes - 1) * WideWidth'(PassCycles));
          h_age_copy :
          assert (phase != CtxCopy || age_q <= WideWidth'(ReadyWait + DecisionDelay + 4) +
              (passes - 1) * WideWidth'(PassCycles));
        end
      end
    end
  end

  // gen contexts name a context
  always_comb begin
    if (rst_n) begin
      h_gen0_context :
      assert (!u_control.gen_valid_q || int'(u_control.gen_context_q) < int'(Contexts));
      h_gen1_context :
      assert (!u_control.gen1_valid_q || int'(u_control.gen1_context_q) < int'(Contexts));
    end
  end

endmodule
