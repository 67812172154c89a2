module alt_me_interp
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter  int unsigned N           = 16,
    parameter  int unsigned PassRepeats = 1,
    localparam int unsigned Phases      = fme_phases(N)
) (
    input logic clk,
    input logic rst_n,
    output logic interp_busy,
    input logic eng_fme_job_valid,
    input me_fme_job_t eng_fme_job,
    output logic fme_eng_job_ready,
    input logic eng_fme_block_valid,
    input logic [2:0] eng_fme_block_beat,
    input logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] eng_fme_block_rows,
    output logic interp_cost_job_valid,
    output me_fme_job_t interp_cost_job,
    output logic interp_cost_job_parity,
    input logic cost_interp_job_ready,
    output logic interp_cost_row_valid,
    output me_fme_row_t interp_cost_row,
    output logic [Phases-1:0][FracSteps-1:0][N-1:0][SampleWidth-1:0] interp_cost_pred
);

  localparam int unsigned Rows = N + 8;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned CountWidth = $clog2(Rows + 1);
  localparam int unsigned Beats = (Rows + WinBanks - 1) / WinBanks;
  localparam int unsigned RawAddrWidth = Beats > 1 ? $clog2(Beats) : 1;
  localparam int unsigned BankBits = $clog2(WinBanks);
  localparam int unsigned BeatSlots = 1 << (CountWidth - BankBits);
  localparam int unsigned HorzBanks = fme_buffer_banks(N);
  localparam int unsigned HorzShift = $clog2(HorzBanks);
  localparam int unsigned HorzBankBits = HorzBanks > 1 ? HorzShift : 1;
  localparam int unsigned HorzDepth = Rows / HorzBanks;
  localparam int unsigned HorzAddrWidth = HorzDepth > 1 ? $clog2(HorzDepth) : 1;
  localparam int unsigned FillSteps = FilterTaps / HorzBanks;
  localparam int unsigned PassSteps = N + FillSteps - 1;
  localparam int unsigned FracRowWidth = FracKinds * (N + 1) * HorzWidth;
  localparam int unsigned HorzRowWidth = FracRowWidth + N * SampleWidth;
  localparam int unsigned Passes = fme_passes(N);
  localparam int unsigned PassWidth = $clog2(Passes);
  localparam int unsigned PuRowWidth = $clog2(N);
  // the stream starts once nine intermediate rows are written and every beat is in. from then on
  // the horizontal pass writes a row each cycle and stays ahead of the newest row the stream
  // reads, also while a fill reads several rows a cycle.
  localparam int unsigned StreamLead = 9;

  typedef enum logic [1:0] {
    InterpIdle   = 2'd0,
    InterpFilter = 2'd1,
    InterpStream = 2'd2
  } interp_state_e;

  // stream control through the tap registers
  typedef struct packed {
    logic bitdepth10;
    vert_mode_e [MaxPhases-1:0] phase_mode;
    me_fme_row_t header;
  } stream_tag_t;

  typedef logic [FracKinds-1:0][N:0][HorzWidth-1:0] frac_row_t;
  typedef logic [N-1:0][SampleWidth-1:0] whole_row_t;
  typedef logic [HorzRowWidth-1:0] horz_row_t;

  interp_state_e state_q;
  interp_state_e state_next;
  logic job_ready_q;
  logic job_accept;
  logic bitdepth10_q;
  logic parity_q;
  logic [Beats-1:0] beat_seen_q;
  logic [BeatSlots-1:0] beat_ready;
  logic [Beats-1:0] beat_arrival;
  logic beats_complete;

  // raw block rows
  logic [WinBanks-1:0] raw_wr_en;
  logic [WinBanks-1:0][Rows*SampleWidth-1:0] raw_rd_data;
  logic [CountWidth-1:0] horz_issue_row_q;
  logic horz_issue;
  logic horz_read_valid_q;
  logic [RowWidth-1:0] horz_read_row_q;
  logic [BankBits-1:0] horz_read_bank_q;
  logic [Rows-1:0][SampleWidth-1:0] horz_read_samples;

  // intermediate rows
  logic horz_out_valid;
  logic [RowWidth-1:0] horz_out_row;
  frac_row_t horz_out_frac;
  whole_row_t horz_out_whole;
  logic horz_busy;
  logic [CountWidth-1:0] horz_written_q;
  logic [HorzBanks-1:0] vert_rd_en;
  logic [HorzBanks-1:0][HorzAddrWidth-1:0] vert_rd_addr;
  horz_row_t [HorzBanks-1:0] vert_rd_data;
  horz_row_t [FilterTaps-1:0] vert_fill_rows;
  horz_row_t vert_shift_row;

  // stream
  logic [PassWidth-1:0] stream_pass_q;
  logic [RowWidth-1:0] stream_step_q;
  logic stream_issue;
  logic stream_fill;
  logic stream_emit;
  logic stream_last;
  logic pass_advance;
  logic [PuRowWidth-1:0] stream_pu_row;
  me_fme_pass_t stream_info;
  logic [RowWidth-1:0] stream_offset;
  logic [RowWidth-1:0] stream_read_row;
  logic [HorzBankBits-1:0] stream_rotate;
  stream_tag_t stream_tag_s0;
  logic stream_valid_s1;
  logic fill_s1;
  logic emit_s1;
  logic [RowWidth-1:0] group_s1;
  logic [HorzBankBits-1:0] rotate_s1;
  logic lower_s1;
  logic reversed_s1;
  stream_tag_t stream_tag_s1;
  logic stream_valid_s2;
  stream_tag_t stream_tag_s2;
  horz_row_t [FilterTaps-1:0] window_q;
  frac_row_t [FilterTaps-1:0] taps_frac_s2;
  whole_row_t [FilterTaps-1:0] taps_whole_s2;
  logic [Phases-1:0] vert_head_valid;
  logic [Phases-1:0] vert_out_valid;
  me_fme_row_t vert_head_tag;

  assign job_accept = eng_fme_job_valid && fme_eng_job_ready;
  assign fme_eng_job_ready = job_ready_q && cost_interp_job_ready;

  // job and state
  always_comb begin
    state_next = state_q;
    case (state_q)
      InterpIdle: if (job_accept) state_next = InterpFilter;
      InterpFilter:
      if (beats_complete && horz_written_q >= CountWidth'(StreamLead)) state_next = InterpStream;
      InterpStream: if (stream_last) state_next = InterpIdle;
      default: state_next = InterpIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= InterpIdle;
      job_ready_q <= 1'b0;
      parity_q <= 1'b0;
      interp_cost_job_valid <= 1'b0;
    end else begin
      state_q <= state_next;
      job_ready_q <= state_next == InterpIdle;
      interp_cost_job_valid <= job_accept;
      if (job_accept) parity_q <= !parity_q;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      bitdepth10_q <= eng_fme_job.bitdepth10;
      interp_cost_job <= eng_fme_job;
      interp_cost_job_parity <= !parity_q;
    end
  end

  // block beats, in any order from the cycle of the job on
  for (genvar beat = 0; beat < Beats; beat++) begin : g_beat
    assign beat_arrival[beat] = eng_fme_block_valid && eng_fme_block_beat == 3'(beat);
  end

  assign beats_complete = &beat_seen_q;
  always_comb begin
    beat_ready = '0;
    beat_ready[Beats-1:0] = beat_seen_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_seen_q <= '0;
    end else if (job_accept) begin
      beat_seen_q <= beat_arrival;
    end else if (eng_fme_block_valid) begin
      beat_seen_q <= beat_seen_q | beat_arrival;
    end
  end

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_raw
    assign raw_wr_en[bank] = eng_fme_block_valid &&
        {eng_fme_block_beat, BankBits'(bank)} < (3 + BankBits)'(Rows);

    alt_ram_1r1w #(
        .WIDTH(Rows * SampleWidth),
        .DEPTH(Beats)
    ) u_raw (
        .clk    (clk),
        .wr_en  (raw_wr_en[bank]),
        .wr_addr(eng_fme_block_beat[RawAddrWidth-1:0]),
        .wr_data(eng_fme_block_rows[bank]),
        .rd_en  (horz_issue && horz_issue_row_q[BankBits-1:0] == BankBits'(bank)),
        .rd_addr(RawAddrWidth'(horz_issue_row_q >> BankBits)),
        .rd_data(raw_rd_data[bank])
    );
  end

  // horizontal pass, one row a cycle once its beat is in
  assign horz_issue = state_q != InterpIdle && horz_issue_row_q < CountWidth'(Rows) &&
      beat_ready[horz_issue_row_q[CountWidth-1:BankBits]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horz_issue_row_q <= '0;
      horz_read_valid_q <= 1'b0;
      horz_written_q <= '0;
    end else begin
      if (job_accept) horz_issue_row_q <= '0;
      else if (horz_issue) horz_issue_row_q <= horz_issue_row_q + 1'b1;
      horz_read_valid_q <= horz_issue;
      if (job_accept) horz_written_q <= '0;
      else if (horz_out_valid) horz_written_q <= horz_written_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (horz_issue) begin
      horz_read_row_q  <= horz_issue_row_q[RowWidth-1:0];
      horz_read_bank_q <= horz_issue_row_q[BankBits-1:0];
    end
  end

  assign horz_read_samples = raw_rd_data[horz_read_bank_q];

  alt_me_interp_horz #(
      .N(N)
  ) u_horz (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (horz_read_valid_q),
      .in_bitdepth10(bitdepth10_q),
      .in_row       (horz_read_row_q),
      .in_samples   (horz_read_samples),
      .out_valid    (horz_out_valid),
      .out_row      (horz_out_row),
      .out_frac     (horz_out_frac),
      .out_whole    (horz_out_whole),
      .busy         (horz_busy)
  );

  // intermediate buffer, bank b holds the rows with r mod banks = b. a fill step reads one row
  // from every bank and a later step reads one row from one bank.
  for (genvar bank = 0; bank < HorzBanks; bank++) begin : g_horz
    logic [RowWidth-1:0] row;

    assign row = stream_read_row + RowWidth'((bank - 32'(stream_rotate)) & (HorzBanks - 1));
    assign vert_rd_addr[bank] = row[RowWidth-1:HorzShift];
    assign vert_rd_en[bank] = stream_issue && (stream_fill || stream_rotate == HorzBankBits'(bank));

    // the low bits of the row are the bank
    if (HorzShift > 0) begin : g_bank_bits
      logic [HorzShift-1:0] row_bank_unused;
      assign row_bank_unused = row[HorzShift-1:0];
    end

    alt_ram_1r1w #(
        .WIDTH(HorzRowWidth),
        .DEPTH(HorzDepth)
    ) u_buffer (
        .clk    (clk),
        .wr_en  (horz_out_valid && (32'(horz_out_row) & (HorzBanks - 1)) == bank),
        .wr_addr(horz_out_row[RowWidth-1:HorzShift]),
        .wr_data({horz_out_frac, horz_out_whole}),
        .rd_en  (vert_rd_en[bank]),
        .rd_addr(vert_rd_addr[bank]),
        .rd_data(vert_rd_data[bank])
    );
  end

  // vertical stream. each pass fills the eight-row window in FillSteps steps, the last of which
  // gives pu row 0, and then takes one row a step for the other pu rows.
  assign stream_issue = state_q == InterpStream;
  assign stream_fill = stream_step_q < RowWidth'(FillSteps);
  assign stream_pu_row = PuRowWidth'(stream_step_q - RowWidth'(FillSteps - 1));
  assign stream_last = stream_issue && pass_advance && stream_pass_q == PassWidth'(Passes - 1) &&
      stream_step_q == RowWidth'(PassSteps - 1);
  assign stream_info = fme_pass(N, 32'(stream_pass_q));

  if (FillSteps > 1) begin : g_fill
    assign stream_emit = stream_step_q >= RowWidth'(FillSteps - 1);
  end else begin : g_no_fill
    assign stream_emit = 1'b1;
  end

  always_comb begin
    if (stream_fill) stream_offset = stream_step_q << HorzShift;
    else stream_offset = stream_step_q + RowWidth'(FilterTaps - FillSteps);
    stream_read_row = stream_offset + RowWidth'(stream_info.lower);
    stream_rotate   = HorzBankBits'(32'(stream_read_row) & (HorzBanks - 1));
  end

  // a cost unit built with fewer lanes than steps takes each pass several times in a row
  if (PassRepeats > 1) begin : g_repeat
    localparam int unsigned RepeatWidth = $clog2(PassRepeats);
    logic [RepeatWidth-1:0] repeat_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        repeat_q <= '0;
      end else if (stream_issue && stream_step_q == RowWidth'(PassSteps - 1)) begin
        repeat_q <= pass_advance ? '0 : repeat_q + 1'b1;
      end
    end

    assign pass_advance = repeat_q == RepeatWidth'(PassRepeats - 1);
  end else begin : g_once
    assign pass_advance = 1'b1;
  end

  always_comb begin
    stream_tag_s0 = '0;
    stream_tag_s0.bitdepth10 = bitdepth10_q;
    stream_tag_s0.phase_mode = stream_info.phase_mode;
    stream_tag_s0.header.parity = parity_q;
    stream_tag_s0.header.last_pass = stream_pass_q == PassWidth'(Passes - 1);
    stream_tag_s0.header.row[PuRowWidth-1:0] = stream_pu_row;
    stream_tag_s0.header.phase_valid = stream_info.phase_valid;
    stream_tag_s0.header.phase_fy = stream_info.phase_fy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_pass_q <= '0;
      stream_step_q <= '0;
      stream_valid_s1 <= 1'b0;
      emit_s1 <= 1'b0;
      stream_valid_s2 <= 1'b0;
    end else begin
      if (stream_issue) begin
        if (stream_step_q == RowWidth'(PassSteps - 1)) begin
          stream_step_q <= '0;
          if (pass_advance) stream_pass_q <= stream_last ? '0 : stream_pass_q + 1'b1;
        end else begin
          stream_step_q <= stream_step_q + 1'b1;
        end
      end
      stream_valid_s1 <= stream_issue;
      emit_s1 <= stream_issue && stream_emit;
      stream_valid_s2 <= emit_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_issue) begin
      stream_tag_s1 <= stream_tag_s0;
      fill_s1 <= stream_fill;
      group_s1 <= stream_step_q;
      rotate_s1 <= stream_rotate;
      lower_s1 <= stream_info.lower;
      reversed_s1 <= stream_info.reversed;
    end
    if (emit_s1) stream_tag_s2 <= stream_tag_s1;
  end

  // rows of the window's banks
  if (HorzBanks > 1) begin : g_rotate
    assign vert_shift_row = vert_rd_data[rotate_s1];
    for (genvar position = 0; position < FilterTaps; position++) begin : g_fill_row
      assign vert_fill_rows[position] = vert_rd_data[HorzShift'(32'(lower_s1)+position)];
    end
  end else begin : g_single
    logic rotate_unused;
    assign rotate_unused  = ^{rotate_s1, lower_s1};
    assign vert_shift_row = vert_rd_data[0];
    assign vert_fill_rows = {FilterTaps{vert_rd_data[0]}};
  end

  // window of eight consecutive rows in tap order. a reversed pass, which turns f1 into f3,
  // fills and shifts it from the other end, to keep the mux off the filter's input path. a fill
  // starts at row 0 or 1, so its banks turn by the pass's lower bit alone.
  always_ff @(posedge clk) begin
    if (stream_valid_s1) begin
      if (fill_s1) begin
        for (int position = 0; position < FilterTaps; position++) begin
          if (32'(group_s1) == position >> HorzShift) begin
            if (reversed_s1) window_q[FilterTaps-1-position] <= vert_fill_rows[position];
            else window_q[position] <= vert_fill_rows[position];
          end
        end
      end else if (reversed_s1) begin
        for (int tap = FilterTaps - 1; tap > 0; tap--) window_q[tap] <= window_q[tap-1];
        window_q[0] <= vert_shift_row;
      end else begin
        for (int tap = 0; tap < FilterTaps - 1; tap++) window_q[tap] <= window_q[tap+1];
        window_q[FilterTaps-1] <= vert_shift_row;
      end
    end
  end

  always_comb begin
    for (int tap = 0; tap < FilterTaps; tap++) begin
      {taps_frac_s2[tap], taps_whole_s2[tap]} = window_q[tap];
    end
  end

  for (genvar phase = 0; phase < Phases; phase++) begin : g_phase
    me_fme_row_t head_tag;

    if (phase == 0) begin : g_lead
      assign vert_head_tag = head_tag;
    end else begin : g_follow
      me_fme_row_t head_tag_unused;
      assign head_tag_unused = head_tag;
    end

    alt_me_interp_vert #(
        .N        (N),
        .TAG_WIDTH($bits(me_fme_row_t))
    ) u_vert (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (stream_valid_s2),
        .in_tag       (stream_tag_s2.header),
        .in_mode      (stream_tag_s2.phase_mode[phase]),
        .in_bitdepth10(stream_tag_s2.bitdepth10),
        .in_frac      (taps_frac_s2),
        .in_whole     (taps_whole_s2),
        .head_valid   (vert_head_valid[phase]),
        .head_tag     (head_tag),
        .out_valid    (vert_out_valid[phase]),
        .out_pred     (interp_cost_pred[phase])
    );
  end

  assign interp_cost_row_valid = vert_head_valid[0];
  assign interp_cost_row = vert_head_tag;

  assign interp_busy = state_q != InterpIdle || interp_cost_job_valid || horz_read_valid_q ||
      horz_busy || stream_valid_s1 || stream_valid_s2 || (|vert_head_valid) ||
      (|vert_out_valid);

endmodule
