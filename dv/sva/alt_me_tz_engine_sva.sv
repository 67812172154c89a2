module alt_me_tz_engine_sva
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned Part = 0,
    parameter int unsigned Contexts = 2,
    localparam int unsigned ContextWidth = Contexts > 1 ? $clog2(Contexts) : 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         eng_clock_request,
    input logic                                         ctrl_eng_start_valid,
    input logic                                         ctrl_eng_start_slot,
    input logic        [    CapWidth-1:0]               ctrl_eng_start_cap,
    input logic                                         ctrl_eng_start_nostop,
    input logic                                         eng_ctrl_win_release_valid,
    input logic                                         eng_ctrl_win_release_slot,
    input logic                                         eng_ctrl_done_valid,
    input logic                                         eng_ctrl_done_slot,
    input me_win_rd_t  [    WinBanks-1:0]               eng_win_rd,
    input logic                                         eng_cur_rd_valid,
    input logic                                         eng_cur_rd_half,
    input logic        [             2:0]               eng_cur_rd_column8,
    input logic                                         eng_fme_job_valid,
    input me_fme_job_t                                  eng_fme_job,
    input logic                                         fme_eng_job_ready,
    input logic                                         fme_eng_done_valid,
    input logic                                         fme_eng_done_slot,
    input logic                                         dispatch_valid,
    input logic        [ContextWidth-1:0]               dispatch_context,
    input logic                                         pass_valid,
    input logic        [ContextWidth-1:0]               pass_context,
    input logic                                         copy_valid,
    input logic        [ContextWidth-1:0]               copy_context,
    input logic                                         decision_valid,
    input logic        [ContextWidth-1:0]               decision_context,
    input logic        [    Contexts-1:0]               ctl_eng_idle,
    input logic        [    Contexts-1:0]               ctl_eng_ready,
    input logic        [    Contexts-1:0]               ctl_eng_copy,
    input tz_pu_t      [    Contexts-1:0]               ctl_eng_pu,
    input logic        [    Contexts-1:0][CapWidth-1:0] ctl_eng_charged,
    input logic        [    Contexts-1:0][CapWidth-1:0] ctl_eng_evaluated
);

  localparam int unsigned SequenceWidth = 8;
  localparam logic signed [IntMvWidth-1:0] RangeLimit = IntMvWidth'(SearchRange);
  localparam int unsigned Period = bank_period(N);
  localparam int unsigned CountWidth = 12;

  // cycles from the start of a pass to its decision, through the sad trees and the comparator
  localparam int unsigned DecisionDelay = N == 64 ? 76 : N == 32 ? 44 : N == 16 ? 27 : 19;

  // with one context a pass waits at most for the last beat of the previous pu's copy
  localparam int unsigned ReadyWait = 2;
  localparam int unsigned PassCycles = ReadyWait + DecisionDelay + 2;

  // an 8x8 engine reads only the rows of its quadrant, so its replica may hold just those
  localparam int unsigned RowFirst = N == 8 ? quadrant_row_first(Part) : 0;
  localparam int unsigned RowCount = N == 8 ? quadrant_row_count() : WinRows;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ctu bookkeeping per slot, sequence numbers give the start order
  logic [1:0] started_q;
  logic [1:0] released_q;
  logic [SequenceWidth-1:0] sequence_q;
  logic [SequenceWidth-1:0] slot_sequence_q[2];
  logic [CapWidth-1:0] slot_cap_q[2];
  logic slot_nostop_q[2];

  function automatic logic earlier(input logic [SequenceWidth-1:0] sequence_a,
                                   input logic [SequenceWidth-1:0] sequence_b);
    return $signed(sequence_a - sequence_b) < 0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= '0;
      released_q <= '0;
      sequence_q <= '0;
    end else begin
      if (ctrl_eng_start_valid) begin
        started_q[ctrl_eng_start_slot] <= 1'b1;
        released_q[ctrl_eng_start_slot] <= 1'b0;
        sequence_q <= sequence_q + 1'b1;
      end
      if (eng_ctrl_win_release_valid) released_q[eng_ctrl_win_release_slot] <= 1'b1;
      if (eng_ctrl_done_valid) started_q[eng_ctrl_done_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_eng_start_valid) begin
      slot_sequence_q[ctrl_eng_start_slot] <= sequence_q;
      slot_cap_q[ctrl_eng_start_slot] <= ctrl_eng_start_cap;
      slot_nostop_q[ctrl_eng_start_slot] <= ctrl_eng_start_nostop;
    end
  end

  // start
  a_start_slot_free :
  assert property (ctrl_eng_start_valid |-> !started_q[ctrl_eng_start_slot]);

  a_start_two_outstanding :
  assert property (ctrl_eng_start_valid |-> !(&started_q));

  a_start_cap :
  assert property (ctrl_eng_start_valid |->
      ctrl_eng_start_cap != '0 && ctrl_eng_start_cap <= CapWidth'(CapMax));

  // release and done
  a_release_started :
  assert property (eng_ctrl_win_release_valid |->
      started_q[eng_ctrl_win_release_slot] && !released_q[eng_ctrl_win_release_slot]);

  a_release_in_order :
  assert property (eng_ctrl_win_release_valid |->
      !(started_q[!eng_ctrl_win_release_slot] && !released_q[!eng_ctrl_win_release_slot] &&
        earlier(
      slot_sequence_q[!eng_ctrl_win_release_slot], slot_sequence_q[eng_ctrl_win_release_slot]
  )));

  a_done_after_release :
  assert property (eng_ctrl_done_valid |->
      started_q[eng_ctrl_done_slot] && released_q[eng_ctrl_done_slot]);

  a_done_in_order :
  assert property (eng_ctrl_done_valid |-> !(started_q[!eng_ctrl_done_slot] && earlier(
      slot_sequence_q[!eng_ctrl_done_slot], slot_sequence_q[eng_ctrl_done_slot]
  )));

  a_done_one_slot_per_cycle :
  assert property (eng_ctrl_done_valid |=> !eng_ctrl_done_valid || eng_ctrl_done_slot != $past(
      eng_ctrl_done_slot
  ));

  a_clock_request :
  assert property ((|started_q || eng_ctrl_win_release_valid || eng_ctrl_done_valid ||
      eng_fme_job_valid) |-> eng_clock_request);

  // window and current reads
  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_bank
    a_bank_row :
    assert property (eng_win_rd[bank].valid |->
        int'(eng_win_rd[bank].row) % Period == bank % Period &&
        int'(eng_win_rd[bank].row) >= int'(RowFirst) &&
        int'(eng_win_rd[bank].row) < RowFirst + RowCount &&
        eng_win_rd[bank].column < WinColumnWidth'(WinSlotColumns));

    a_read_of_started_ctu :
    assert property (eng_win_rd[bank].valid |-> |(started_q & ~released_q));
  end

  a_current_row_in_ctu :
  assert property (eng_cur_rd_valid |->
      int'(eng_cur_rd_column8) * 8 + int'(N) <= int'(CtuSize) && started_q[eng_cur_rd_half]);

  // refinement jobs
  a_job_when_ready :
  assert property (eng_fme_job_valid |-> fme_eng_job_ready);

  a_job_known :
  assert property (eng_fme_job_valid |-> !$isunknown(eng_fme_job));

  a_job_counts :
  assert property (eng_fme_job_valid |->
      eng_fme_job.evaluated <= eng_fme_job.charged &&
      eng_fme_job.charged <= slot_cap_q[eng_fme_job.slot] && started_q[eng_fme_job.slot]);

  a_job_nostop_cap :
  assert property (eng_fme_job_valid && slot_nostop_q[eng_fme_job.slot] |->
      eng_fme_job.charged == slot_cap_q[eng_fme_job.slot]);

  a_job_vector_range :
  assert property (eng_fme_job_valid |->
      eng_fme_job.mv_x >= -RangeLimit && eng_fme_job.mv_x <= RangeLimit &&
      eng_fme_job.mv_y >= -RangeLimit && eng_fme_job.mv_y <= RangeLimit);

  a_result_of_started_ctu :
  assert property (fme_eng_done_valid |-> started_q[fme_eng_done_slot]);

  // contexts as the tz control proof drives them
  a_dispatch_idle :
  assert property (dispatch_valid |->
      int'(dispatch_context) < int'(Contexts) && ctl_eng_idle[dispatch_context]);

  a_pass_ready :
  assert property (pass_valid |->
      int'(pass_context) < int'(Contexts) && ctl_eng_ready[pass_context]);

  a_copy_finished :
  assert property (copy_valid |-> int'(copy_context) < int'(Contexts) && ctl_eng_copy[copy_context]);

  // charge, evaluated and pass counts of every context, from the ready state before its centre
  // pass to its copy
  for (genvar context_index = 0; context_index < Contexts; context_index++) begin : g_context
    logic dispatch;
    logic pass;
    logic decision;
    logic active;
    logic searching_q;
    logic [CountWidth-1:0] cap;
    logic [CountWidth-1:0] passes_q;
    logic [CountWidth-1:0] age_q;
    logic [CountWidth-1:0] pass_bound;
    logic [DecisionDelay-1:0] pass_history_q;

    assign dispatch = dispatch_valid && dispatch_context == ContextWidth'(context_index);
    assign pass = pass_valid && pass_context == ContextWidth'(context_index);
    assign decision = decision_valid && decision_context == ContextWidth'(context_index);
    assign active = !ctl_eng_idle[context_index] && (ctl_eng_ready[context_index] || searching_q);
    assign cap = CountWidth'(ctl_eng_pu[context_index].cap);
    assign pass_bound = 1 + ((cap + CountWidth'(PassCandidates - 2)) >> 4);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        searching_q <= 1'b0;
        passes_q <= '0;
        age_q <= '0;
      end else if (dispatch) begin
        searching_q <= 1'b0;
        passes_q <= '0;
        age_q <= CountWidth'(1);
      end else begin
        if (pass) begin
          searching_q <= 1'b1;
          passes_q <= passes_q + 1'b1;
        end
        age_q <= ctl_eng_idle[context_index] ? '0 : age_q + 1'b1;
      end
    end

    // passes of the last cycles
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_history_q <= '0;
      end else begin
        pass_history_q <= {pass_history_q[DecisionDelay-2:0], pass};
      end
    end

    a_charge_within_cap :
    assert property (active |-> ctl_eng_charged[context_index] <= ctl_eng_pu[context_index].cap);

    a_evaluated_within_charge :
    assert property (ctl_eng_evaluated[context_index] <= ctl_eng_charged[context_index]);

    a_pass_bound :
    assert property (active |-> passes_q <= pass_bound);

    // every pass is decided a fixed time after it starts
    a_decision_delay :
    assert property (decision == pass_history_q[DecisionDelay-1]);

    // with one context, a pu enters its copy within the cycles of its pass bound
    if (Contexts == 1) begin : g_cycles
      a_ready_wait :
      assert property (ctl_eng_ready[context_index] && !$past(
          ctl_eng_ready[context_index]
      ) |-> ##[0:ReadyWait-1] pass);

      a_cycle_bound :
      assert property ($rose(
          ctl_eng_copy[context_index]
      ) |-> age_q <= 2 + pass_bound * CountWidth'(PassCycles));
    end
  end

  c_two_outstanding :
  cover property (&started_q);

  c_release_of_younger_slot_waits :
  cover property (&started_q && !released_q[0] && !released_q[1]);

endmodule

bind alt_me_tz_engine alt_me_tz_engine_sva #(
    .N       (N),
    .Part    (Part),
    .Contexts(Contexts)
) u_alt_me_tz_engine_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .eng_clock_request         (eng_clock_request),
    .ctrl_eng_start_valid      (ctrl_eng_start_valid),
    .ctrl_eng_start_slot       (ctrl_eng_job.slot),
    .ctrl_eng_start_cap        (ctrl_eng_job.mode.cap),
    .ctrl_eng_start_nostop     (ctrl_eng_job.mode.nostop),
    .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid),
    .eng_ctrl_win_release_slot (eng_ctrl_win_release_slot),
    .eng_ctrl_done_valid       (eng_ctrl_done_valid),
    .eng_ctrl_done_slot        (eng_ctrl_done_slot),
    .eng_win_rd                (eng_win_rd),
    .eng_cur_rd_valid          (eng_cur_rd.valid),
    .eng_cur_rd_half           (eng_cur_rd.half),
    .eng_cur_rd_column8        (eng_cur_rd.column8),
    .eng_fme_job_valid         (eng_fme_job_valid),
    .eng_fme_job               (eng_fme_job),
    .fme_eng_job_ready         (fme_eng_job_ready),
    .fme_eng_done_valid        (fme_eng_done_valid),
    .fme_eng_done_slot         (fme_eng_done_slot),
    .dispatch_valid            (dispatch_fire),
    .dispatch_context          (dispatch_context),
    .pass_valid                (issue_ctl_pass_valid),
    .pass_context              (issue_ctl_pass_context),
    .copy_valid                (issue_ctl_copy_valid),
    .copy_context              (issue_ctl_copy_context),
    .decision_valid            (cmp_ctl_valid),
    .decision_context          (cmp_ctl_context),
    .ctl_eng_idle              (ctl_eng_idle),
    .ctl_eng_ready             (ctl_eng_ready),
    .ctl_eng_copy              (ctl_eng_copy),
    .ctl_eng_pu                (ctl_eng_pu),
    .ctl_eng_charged           (ctl_eng_charged),
    .ctl_eng_evaluated         (ctl_eng_evaluated)
);
