module alt_me_tz_sad
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 16,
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
    input logic [Contexts-1:0][PassCandidates-1:0][RateWidth-1:0] ctl_sad_rate,
    output logic sad_cmp_valid,
    output logic [ContextWidth-1:0] sad_cmp_context,
    output tz_key_t [PassCandidates-1:0] sad_cmp_key
);

  localparam int unsigned RowWidth = N * SampleWidth;
  localparam int unsigned Levels = $clog2(N);
  localparam int unsigned SumWidth = SampleWidth + Levels;
  localparam int unsigned TreeLatency = 1 + (Levels + 1) / 2;
  localparam int unsigned SelectStage = WinReadLatency - 1;
  localparam int unsigned AccumulateStage = WinReadLatency + TreeLatency;
  localparam int unsigned Period = bank_period(N);

  // the line holds rows t-15 to t, and up to 16x16 it rotates the whole pu after the centre pass
  localparam bit WholePu = N <= WinBanks;
  localparam int unsigned LineDepth = WholePu ? N : WinBanks - 1;
  localparam int unsigned PeriodWidth = $clog2(Period);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [ContextWidth-1:0] context_index;
    logic feed;
  } row_info_t;

  row_info_t info_s0;
  row_info_t info_q[1:AccumulateStage];
  logic [WinBanks-1:0] bank_valid_q[1:WinReadLatency];
  logic [PointWidth-1:0] bank_delay_q[1:SelectStage][WinBanks];

  // current rows
  logic [RowWidth-1:0] line_q[Contexts][LineDepth];
  logic [RowWidth-1:0] line_view[LineDepth];
  logic [RowWidth-1:0] line_incoming;
  logic [RowWidth-1:0] line_select[Period];
  logic [WinBanks-1:0][RowWidth-1:0] current_row_q;

  // trees and accumulators
  logic [SumWidth-1:0] tree_sum[WinBanks];
  logic [DistWidth-1:0] accumulator_q[WinBanks];

  // context number as an array index, constant for one context so that no read leaves an array
  function automatic logic [ContextWidth-1:0] context_entry(input logic [ContextWidth-1:0] value);
    return Contexts < 2 || int'(value) >= int'(Contexts) ? '0 : value;
  endfunction

  // stage control
  assign info_s0 = '{
          valid: issue_sad_valid,
          first: issue_sad_first,
          last: issue_sad_last,
          context_index: issue_sad_context,
          feed: issue_sad_feed
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= AccumulateStage; stage++) info_q[stage] <= '0;
      for (int unsigned stage = 1; stage <= WinReadLatency; stage++) bank_valid_q[stage] <= '0;
    end else begin
      info_q[1] <= info_s0;
      for (int unsigned stage = 2; stage <= AccumulateStage; stage++) begin
        info_q[stage] <= info_q[stage-1];
      end
      bank_valid_q[1] <= issue_sad_valid ? issue_sad_bank_valid : '0;
      for (int unsigned stage = 2; stage <= WinReadLatency; stage++) begin
        bank_valid_q[stage] <= bank_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_sad_valid) begin
      for (int unsigned bank = 0; bank < WinBanks; bank++) begin
        bank_delay_q[1][bank] <= issue_sad_bank_delay[bank];
      end
    end
    for (int unsigned stage = 2; stage <= SelectStage; stage++) begin
      if (info_q[stage-1].valid) bank_delay_q[stage] <= bank_delay_q[stage-1];
    end
  end

  // line of the context in this row
  always_comb begin
    for (int unsigned depth = 0; depth < LineDepth; depth++) begin
      line_view[depth] = line_q[context_entry(info_q[SelectStage].context_index)][depth];
    end
  end

  if (WholePu) begin : g_rotate
    assign line_incoming = info_q[SelectStage].feed ? cur_eng_data : line_view[LineDepth-1];
  end else begin : g_feed
    assign line_incoming = cur_eng_data;
  end

  for (genvar context_index = 0; context_index < Contexts; context_index++) begin : g_line
    logic shift;

    assign shift = info_q[SelectStage].valid &&
        info_q[SelectStage].context_index == ContextWidth'(context_index);

    always_ff @(posedge clk) begin
      if (shift) begin
        line_q[context_index][0] <= line_incoming;
        for (int unsigned depth = 1; depth < LineDepth; depth++) begin
          line_q[context_index][depth] <= line_q[context_index][depth-1];
        end
      end
    end
  end

  // row t - d of the candidate on each bank, d below the period, and row t is the incoming one
  if (LineDepth + 1 < Period) begin : g_line_check
    $error("alt_me_tz_sad needs a line of at least Period - 1 rows");
  end

  assign line_select[0] = line_incoming;

  for (genvar delay = 1; delay < Period; delay++) begin : g_line_select
    assign line_select[delay] = line_view[delay-1];
  end

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_select
    logic [PeriodWidth-1:0] delay;

    assign delay = bank_delay_q[SelectStage][bank][PeriodWidth-1:0];

    always_ff @(posedge clk) begin
      if (bank_valid_q[SelectStage][bank]) current_row_q[bank] <= line_select[delay];
    end
  end

  // one tree per bank
  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_tree
    alt_me_tz_sad_tree #(
        .N(N)
    ) u_tree (
        .clk                (clk),
        .rst_n              (rst_n),
        .sad_tree_valid     (info_q[WinReadLatency].valid),
        .sad_tree_bank_valid(bank_valid_q[WinReadLatency][bank]),
        .sad_tree_reference (win_eng_data[bank][RowWidth-1:0]),
        .sad_tree_current   (current_row_q[bank]),
        .tree_sad_sum       (tree_sum[bank])
    );
  end

  // the accumulators rotate with the candidates, one bank per row
  logic accumulate_valid;
  logic accumulate_first;
  logic accumulate_last;
  logic [ContextWidth-1:0] accumulate_context;

  assign accumulate_valid = info_q[AccumulateStage].valid;
  assign accumulate_first = info_q[AccumulateStage].first;
  assign accumulate_last = info_q[AccumulateStage].last;
  assign accumulate_context = info_q[AccumulateStage].context_index;

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_accumulate
    localparam int unsigned GroupBase = (bank / Period) * Period;
    localparam int unsigned Previous = GroupBase + (bank + Period - 1) % Period;
    localparam int unsigned Candidate = GroupBase + (bank + 1) % Period;

    logic [DistWidth-1:0] partial;
    logic [RateWidth-1:0] rate;

    assign partial = accumulator_q[Previous] + DistWidth'(tree_sum[bank]);
    assign rate = ctl_sad_rate[context_entry(accumulate_context)][Candidate];

    always_ff @(posedge clk) begin
      if (accumulate_valid) begin
        accumulator_q[bank] <= accumulate_first ? DistWidth'(tree_sum[bank]) : partial;
      end
    end

    // on the last row tree b holds candidate b + 1 of its ring
    always_ff @(posedge clk) begin
      if (accumulate_valid && accumulate_last) begin
        sad_cmp_key[Candidate] <= '{
            invalid: !ctl_sad_cand[context_entry(accumulate_context)][Candidate].valid,
            cost: CostWidth'(partial) + CostWidth'(rate),
            norm: ctl_sad_cand[context_entry(accumulate_context)][Candidate].norm,
            mv_y_biased: ctl_sad_cand[context_entry(accumulate_context)][Candidate].mv_y ^ MvBias,
            mv_x_biased: ctl_sad_cand[context_entry(accumulate_context)][Candidate].mv_x ^ MvBias
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sad_cmp_valid   <= 1'b0;
      sad_cmp_context <= '0;
    end else begin
      sad_cmp_valid <= accumulate_valid && accumulate_last;
      if (accumulate_valid && accumulate_last) begin
        sad_cmp_context <= accumulate_context;
      end
    end
  end

endmodule
