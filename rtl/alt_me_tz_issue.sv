module alt_me_tz_issue
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned Contexts = 2,
    localparam int unsigned ContextWidth = Contexts > 1 ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [Contexts-1:0] ctl_eng_ready,
    input logic [Contexts-1:0] ctl_eng_copy,
    input logic [Contexts-1:0] ctl_eng_centre_pass,
    input tz_cand_t [Contexts-1:0][PassCandidates-1:0] ctl_eng_cand,
    input tz_pu_t [Contexts-1:0] ctl_eng_pu,
    input logic [Contexts-1:0][WinRowWidth-1:0] ctl_eng_copy_row,
    input logic [Contexts-1:0][WinColumnWidth-1:0] ctl_eng_copy_column,
    input logic fme_eng_job_ready,
    input logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data,
    output logic issue_ctl_pass_valid,
    output logic [ContextWidth-1:0] issue_ctl_pass_context,
    output logic issue_ctl_copy_valid,
    output logic [ContextWidth-1:0] issue_ctl_copy_context,
    output logic issue_ctl_rate_valid,
    output logic [ContextWidth-1:0] issue_ctl_rate_context,
    output logic [PointWidth-1:0] issue_ctl_rate_point,
    output logic issue_sad_valid,
    output logic issue_sad_first,
    output logic issue_sad_last,
    output logic [ContextWidth-1:0] issue_sad_context,
    output logic issue_sad_feed,
    output logic [WinBanks-1:0] issue_sad_bank_valid,
    output logic [WinBanks-1:0][PointWidth-1:0] issue_sad_bank_delay,
    output logic issue_eng_copy_done,
    output logic issue_eng_copy_slot,
    output me_win_rd_t [WinBanks-1:0] eng_win_rd,
    output me_cur_rd_t eng_cur_rd,
    output logic eng_fme_block_valid,
    output logic [2:0] eng_fme_block_beat,
    output logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] eng_fme_block_rows
);

  localparam int unsigned CycleWidth = $clog2(N);
  localparam int unsigned BlockRows = N + 2 * FilterMargin;
  localparam int unsigned CopyBeats = (BlockRows + WinBanks - 1) / WinBanks;
  localparam int unsigned BeatWidth = 3;
  localparam int unsigned BankWidth = $clog2(WinBanks);
  localparam int unsigned Period = bank_period(N);
  localparam logic [PointWidth-1:0] RingMask = PointWidth'(Period - 1);

  // up to 16x16 the delay line holds the whole pu, so only the centre pass reads current rows
  localparam bit FeedEveryPass = N > WinBanks;

  // issue
  tz_issue_e issue_kind_q;
  logic [CycleWidth-1:0] issue_count_q;
  logic [ContextWidth-1:0] issue_context_q;
  logic [ContextWidth-1:0] issue_previous_q;
  logic issue_feed_q;
  logic issue_last;
  logic issue_free;
  logic copy_found;
  logic [ContextWidth-1:0] copy_context;
  logic pass_found;
  logic [ContextWidth-1:0] pass_context;
  tz_cand_t [PassCandidates-1:0] pass_cand;
  logic pass_centre;
  logic [WinRowWidth-1:0] copy_row;
  logic [WinColumnWidth-1:0] copy_column;
  logic copy_go;
  logic pass_go;
  logic issue_pass;
  logic issue_first;
  logic issue_pass_last;
  logic issue_rate;
  logic [BeatWidth-1:0] issue_beat;
  logic [WinBanks-1:0] ring_valid_q;
  tz_ring_t ring_q[WinBanks];
  logic [WinBanks-1:0][PointWidth-1:0] ring_delay;
  logic [PointWidth-1:0] copy_rotate_q;
  logic copy_slot_q;
  logic cur_valid_q;
  logic cur_half_q;
  logic [5:0] cur_row_q;
  logic [2:0] cur_column8_q;

  // copy beats
  typedef struct packed {
    logic valid;
    logic [BeatWidth-1:0] beat;
    logic last;
    logic [PointWidth-1:0] rotate;
    logic slot;
  } copy_info_t;

  copy_info_t copy_info_s0;
  copy_info_t copy_info_q[1:WinReadLatency];
  copy_info_t copy_info_data;
  logic copy_done;

  // context number as an array index, constant for one context so that no read leaves an array
  function automatic logic [ContextWidth-1:0] context_entry(input logic [ContextWidth-1:0] value);
    return Contexts < 2 || int'(value) >= int'(Contexts) ? '0 : value;
  endfunction

  // issue, a refinement block copy goes ahead of the next pass
  assign issue_last = (issue_kind_q == IssuePass && issue_count_q == CycleWidth'(N - 1)) ||
      (issue_kind_q == IssueCopy && issue_count_q == CycleWidth'(CopyBeats - 1));
  assign issue_free = issue_kind_q == IssueIdle || issue_last;

  always_comb begin
    copy_found   = 1'b0;
    copy_context = '0;
    for (int unsigned context_index = 0; context_index < Contexts; context_index++) begin
      if (!copy_found && ctl_eng_copy[context_index]) begin
        copy_found   = 1'b1;
        copy_context = ContextWidth'(context_index);
      end
    end
  end

  always_comb begin
    logic [ContextWidth:0] candidate;
    pass_found   = 1'b0;
    pass_context = '0;
    for (int unsigned offset = 1; offset <= Contexts; offset++) begin
      candidate = (ContextWidth + 1)'(issue_previous_q) + (ContextWidth + 1)'(offset);
      if (candidate >= (ContextWidth + 1)'(Contexts)) begin
        candidate = candidate - (ContextWidth + 1)'(Contexts);
      end
      if (!pass_found && ctl_eng_ready[context_entry(ContextWidth'(candidate))]) begin
        pass_found   = 1'b1;
        pass_context = ContextWidth'(candidate);
      end
    end
  end

  assign pass_cand = ctl_eng_cand[context_entry(pass_context)];
  assign pass_centre = ctl_eng_centre_pass[context_entry(pass_context)];
  assign copy_row = ctl_eng_copy_row[context_entry(copy_context)];
  assign copy_column = ctl_eng_copy_column[context_entry(copy_context)];

  assign issue_pass = issue_kind_q == IssuePass;
  assign issue_first = issue_count_q == '0;
  assign issue_pass_last = issue_count_q == CycleWidth'(N - 1);

  // copy beat and rate point from the row count
  if (CycleWidth > BeatWidth) begin : g_beat_low
    assign issue_beat = issue_count_q[BeatWidth-1:0];
  end else begin : g_beat_all
    assign issue_beat = issue_count_q;
  end

  if (CycleWidth >= PointWidth) begin : g_point_low
    assign issue_ctl_rate_point = issue_count_q[PointWidth-1:0];
  end else begin : g_point_wide
    assign issue_ctl_rate_point = PointWidth'(issue_count_q);
  end

  // each rate lane takes one candidate in each of the first 16 rows
  if (N > PassCandidates) begin : g_rate_window
    assign issue_rate = issue_pass && issue_count_q < CycleWidth'(PassCandidates);
  end else begin : g_rate_all
    assign issue_rate = issue_pass;
  end

  assign copy_go = issue_free && copy_found && fme_eng_job_ready;
  assign pass_go = issue_free && !copy_go && pass_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_kind_q <= IssueIdle;
      issue_count_q <= '0;
      issue_context_q <= '0;
      issue_previous_q <= '0;
      issue_feed_q <= 1'b0;
    end else if (copy_go) begin
      issue_kind_q <= IssueCopy;
      issue_count_q <= '0;
      issue_context_q <= copy_context;
    end else if (pass_go) begin
      issue_kind_q <= IssuePass;
      issue_count_q <= '0;
      issue_context_q <= pass_context;
      issue_previous_q <= pass_context;
      issue_feed_q <= FeedEveryPass || pass_centre;
    end else if (issue_last) begin
      issue_kind_q <= IssueIdle;
    end else if (issue_kind_q != IssueIdle) begin
      issue_count_q <= issue_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_go) begin
      copy_rotate_q <= copy_row[PointWidth-1:0];
      copy_slot_q   <= ctl_eng_pu[context_entry(copy_context)].slot;
    end
  end

  // bank b serves candidate (b - t) mod 16, so the ring turns by one bank per row, and for
  // 8x8 pus each copy of eight banks is a ring of its own
  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_ring
    localparam int unsigned GroupBase = (bank / Period) * Period;
    localparam int unsigned Previous = GroupBase + (bank + Period - 1) % Period;

    tz_ring_t pass_entry;
    tz_ring_t copy_entry;
    tz_ring_t step_entry;
    tz_ring_t beat_entry;
    logic step_wrap;
    logic [WinRowWidth-1:0] step_row;
    logic [RowOffsetWidth-1:0] step_offset;
    logic [PointWidth-1:0] copy_offset;
    logic [BeatWidth+PointWidth:0] beat_row;

    assign pass_entry = '{
            row: pass_cand[bank].row,
            row_offset: pass_cand[bank].row_offset,
            column: pass_cand[bank].column,
            delay: pass_cand[bank].delay
        };

    // block row (b - top) mod 16 of each beat sits on bank b, for 8x8 pus copy 1 takes the
    // second eight rows
    assign copy_offset = PointWidth'(GroupBase) +
        ((PointWidth'(bank) - copy_row[PointWidth-1:0]) & RingMask);
    assign copy_entry = '{
            row: copy_row + WinRowWidth'(copy_offset),
            row_offset: RowOffsetWidth'(copy_offset),
            column: copy_column,
            delay: '0
        };

    assign step_wrap = ring_q[Previous].row_offset == RowOffsetWidth'(N - 1);
    assign step_row = step_wrap ? ring_q[Previous].row - WinRowWidth'(N - 1) :
        ring_q[Previous].row + 1'b1;
    assign step_offset = step_wrap ? '0 : ring_q[Previous].row_offset + 1'b1;
    assign step_entry = '{
            row: step_row,
            row_offset: step_offset,
            column: ring_q[Previous].column,
            delay: ring_q[Previous].delay
        };

    assign beat_row = {issue_beat + 1'b1, PointWidth'(0)} +
        (BeatWidth + PointWidth + 1)'(ring_q[bank].row_offset);
    assign beat_entry = '{
            row: ring_q[bank].row + WinRowWidth'(WinBanks),
            row_offset: ring_q[bank].row_offset,
            column: ring_q[bank].column,
            delay: '0
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_valid_q[bank] <= 1'b0;
      end else if (copy_go) begin
        ring_valid_q[bank] <= 1'b1;
      end else if (pass_go) begin
        ring_valid_q[bank] <= pass_cand[bank].valid;
      end else if (issue_kind_q == IssuePass && !issue_last) begin
        ring_valid_q[bank] <= ring_valid_q[Previous];
      end else if (issue_kind_q == IssueCopy && !issue_last) begin
        ring_valid_q[bank] <= beat_row < (BeatWidth + PointWidth + 1)'(BlockRows);
      end else begin
        ring_valid_q[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (copy_go) ring_q[bank] <= copy_entry;
      else if (pass_go) ring_q[bank] <= pass_entry;
      else if (issue_kind_q == IssuePass && !issue_last) ring_q[bank] <= step_entry;
      else if (issue_kind_q == IssueCopy && !issue_last) ring_q[bank] <= beat_entry;
    end

    assign ring_delay[bank] = ring_q[bank].delay;

    assign eng_win_rd[bank] = '{
            valid: ring_valid_q[bank],
            row: ring_q[bank].row,
            column: ring_q[bank].column
        };
  end

  // current rows of the pu in step with the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (pass_go) begin
      cur_valid_q <= FeedEveryPass || pass_centre;
    end else if (!(issue_kind_q == IssuePass && !issue_last)) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_go) begin
      cur_half_q <= ctl_eng_pu[context_entry(pass_context)].slot;
      cur_row_q <= {ctl_eng_pu[context_entry(pass_context)].pu_y8, 3'd0};
      cur_column8_q <= ctl_eng_pu[context_entry(pass_context)].pu_x8;
    end else if (issue_kind_q == IssuePass && !issue_last) begin
      cur_row_q <= cur_row_q + 1'b1;
    end
  end

  assign eng_cur_rd = '{
          valid: cur_valid_q,
          half: cur_half_q,
          row: cur_row_q,
          column8: cur_column8_q
      };

  // block beats, rows rotated into block order
  assign copy_info_s0 = '{
          valid: issue_kind_q == IssueCopy,
          beat: issue_beat,
          last: issue_kind_q == IssueCopy && issue_count_q == CycleWidth'(CopyBeats - 1),
          rotate: copy_rotate_q,
          slot: copy_slot_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= WinReadLatency; stage++) copy_info_q[stage] <= '0;
    end else begin
      copy_info_q[1] <= copy_info_s0;
      for (int unsigned stage = 2; stage <= WinReadLatency; stage++) begin
        copy_info_q[stage] <= copy_info_q[stage-1];
      end
    end
  end

  assign copy_info_data = copy_info_q[WinReadLatency];
  assign copy_done = copy_info_data.valid && copy_info_data.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_fme_block_valid <= 1'b0;
    end else begin
      eng_fme_block_valid <= copy_info_data.valid;
    end
  end

  for (genvar block_row = 0; block_row < WinBanks; block_row++) begin : g_block_row
    localparam int unsigned GroupBase = (block_row / Period) * Period;

    logic [BankWidth-1:0] bank;

    assign bank = BankWidth'(GroupBase) +
        ((copy_info_data.rotate + BankWidth'(block_row)) & RingMask);

    always_ff @(posedge clk) begin
      if (copy_info_data.valid) eng_fme_block_rows[block_row] <= win_eng_data[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (copy_info_data.valid) eng_fme_block_beat <= copy_info_data.beat;
  end

  // outputs
  assign issue_ctl_pass_valid = pass_go;
  assign issue_ctl_pass_context = pass_context;
  assign issue_ctl_copy_valid = copy_go;
  assign issue_ctl_copy_context = copy_context;
  assign issue_ctl_rate_valid = issue_rate;
  assign issue_ctl_rate_context = issue_context_q;
  assign issue_sad_valid = issue_pass;
  assign issue_sad_first = issue_first;
  assign issue_sad_last = issue_pass_last;
  assign issue_sad_context = issue_context_q;
  assign issue_sad_feed = issue_feed_q;
  assign issue_sad_bank_valid = ring_valid_q;
  assign issue_sad_bank_delay = ring_delay;
  assign issue_eng_copy_done = copy_done;
  assign issue_eng_copy_slot = copy_info_data.slot;

endmodule
