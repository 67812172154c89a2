module alt_me_tz_engine
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned Part = 0,
    parameter int unsigned Contexts = (N == 64) ? 1 : (N == 8) ? 4 : 2
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    output logic                                                   eng_clock_request,
    input  logic                                                   ctrl_eng_start_valid,
    input  me_ctu_job_t                                            ctrl_eng_job,
    output logic                                                   eng_ctrl_win_release_valid,
    output logic                                                   eng_ctrl_win_release_slot,
    output logic                                                   eng_ctrl_done_valid,
    output logic                                                   eng_ctrl_done_slot,
    output me_win_rd_t  [     WinBanks-1:0]                        eng_win_rd,
    input  logic        [     WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data,
    output me_cur_rd_t                                             eng_cur_rd,
    input  logic        [N*SampleWidth-1:0]                        cur_eng_data,
    output logic                                                   eng_fme_job_valid,
    output me_fme_job_t                                            eng_fme_job,
    input  logic                                                   fme_eng_job_ready,
    output logic                                                   eng_fme_block_valid,
    output logic        [              2:0]                        eng_fme_block_beat,
    output logic        [     WinBanks-1:0][(N+8)*SampleWidth-1:0] eng_fme_block_rows,
    input  logic                                                   fme_eng_done_valid,
    input  logic                                                   fme_eng_done_slot
);

  localparam int unsigned ContextWidth = Contexts > 1 ? $clog2(Contexts) : 1;
  localparam int unsigned PartPus = N == 64 ? 1 : N == 32 ? 4 : N == 16 ? 8 : 16;
  localparam int unsigned PuSelectWidth = PartPus > 1 ? $clog2(PartPus) : 1;
  localparam int unsigned PuCountWidth = $clog2(PartPus + 1);

  if (N != 8 && N != 16 && N != 32 && N != 64) begin : g_size_check
    $error("alt_me_tz_engine is built for N of 8, 16, 32 and 64");
  end

  // the current row must arrive one cycle ahead of the window rows
  if (CurReadLatency + 1 != WinReadLatency) begin : g_latency_check
    $error("alt_me_tz_engine needs CurReadLatency = WinReadLatency - 1");
  end

  // pus of this part, local index in increasing z-order
  function automatic int unsigned part_pu_index(input int unsigned local_index);
    if (N == 16) return (local_index / 4) * 8 + Part * 4 + local_index % 4;
    if (N == 8) return Part * 16 + local_index;
    return local_index;
  endfunction

  function automatic int unsigned pu_x8_of(input int unsigned index);
    return ((index & 1) | ((index >> 1) & 2) | ((index >> 2) & 4)) * (N / 8);
  endfunction

  function automatic int unsigned pu_y8_of(input int unsigned index);
    return (((index >> 1) & 1) | ((index >> 2) & 2) | ((index >> 3) & 4)) * (N / 8);
  endfunction

  // context number as an array index, constant for one context so that no read leaves an array
  function automatic logic [ContextWidth-1:0] context_entry(input logic [ContextWidth-1:0] value);
    return Contexts < 2 || int'(value) >= int'(Contexts) ? '0 : value;
  endfunction

  function automatic logic [PuSelectWidth-1:0] pu_entry(input logic [PuSelectWidth-1:0] value);
    return PartPus < 2 || int'(value) >= int'(PartPus) ? '0 : value;
  endfunction

  // ctu slots
  me_ctu_job_t ctu_job_q[2];
  logic [1:0] ctu_outstanding_q;
  logic [1:0] ctu_released_q;
  logic [PartPus-1:0] ctu_remaining_q[2];
  logic [PuCountWidth-1:0] ctu_copies_left_q[2];
  logic [PuCountWidth-1:0] ctu_results_left_q[2];
  logic ctu_older_q;

  logic [63:0] start_size_map;
  logic [PartPus-1:0] start_mask;
  logic [PuCountWidth-1:0] start_count;
  logic start_slot;

  logic release_slot;
  logic release_fire;
  logic done_fire;

  // dispatch
  logic dispatch_slot;
  logic dispatch_available;
  logic dispatch_found;
  logic [ContextWidth-1:0] dispatch_context;
  logic [PuSelectWidth-1:0] dispatch_index;
  logic dispatch_fire;
  tz_pu_t dispatch_pu;
  logic [5:0] part_index[PartPus];
  logic [2:0] part_x8[PartPus];
  logic [2:0] part_y8[PartPus];

  // issue
  logic issue_ctl_pass_valid;
  logic [ContextWidth-1:0] issue_ctl_pass_context;
  logic issue_ctl_copy_valid;
  logic [ContextWidth-1:0] issue_ctl_copy_context;
  logic issue_ctl_rate_valid;
  logic [ContextWidth-1:0] issue_ctl_rate_context;
  logic [PointWidth-1:0] issue_ctl_rate_point;
  logic issue_sad_valid;
  logic issue_sad_first;
  logic issue_sad_last;
  logic [ContextWidth-1:0] issue_sad_context;
  logic issue_sad_feed;
  logic [WinBanks-1:0] issue_sad_bank_valid;
  logic [WinBanks-1:0][PointWidth-1:0] issue_sad_bank_delay;
  logic issue_eng_copy_done;
  logic issue_eng_copy_slot;

  // units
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
  logic sad_cmp_valid;
  logic [ContextWidth-1:0] sad_cmp_context;
  tz_key_t [PassCandidates-1:0] sad_cmp_key;
  logic cmp_ctl_valid;
  logic [ContextWidth-1:0] cmp_ctl_context;
  logic cmp_ctl_hit;
  tz_key_t cmp_ctl_winner;

  // pu tables
  if (N == 16) begin : g_map16
    assign start_size_map = 64'(ctrl_eng_job.search.map16);
  end else if (N == 32) begin : g_map32
    assign start_size_map = 64'(ctrl_eng_job.search.map32);
  end else if (N == 64) begin : g_map64
    assign start_size_map = 64'(ctrl_eng_job.search.map64);
  end else begin : g_map8
    assign start_size_map = ctrl_eng_job.search.map8;
  end

  for (genvar local_index = 0; local_index < PartPus; local_index++) begin : g_part
    localparam int unsigned Index = part_pu_index(local_index);

    assign part_index[local_index] = 6'(Index);
    assign part_x8[local_index] = 3'(pu_x8_of(Index));
    assign part_y8[local_index] = 3'(pu_y8_of(Index));
    assign start_mask[local_index] = start_size_map[Index];
  end

  assign start_count = PuCountWidth'($countones(start_mask));

  assign start_slot = ctrl_eng_job.slot;

  // release and done leave in start order
  assign release_slot = ctu_released_q[ctu_older_q] ? !ctu_older_q : ctu_older_q;
  assign release_fire = ctu_outstanding_q[release_slot] && !ctu_released_q[release_slot] &&
      ctu_copies_left_q[release_slot] == '0;
  assign done_fire = ctu_outstanding_q[ctu_older_q] && ctu_released_q[ctu_older_q] &&
      ctu_results_left_q[ctu_older_q] == '0;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    logic start;
    logic dispatch;
    logic copied;
    logic resulted;

    assign start = ctrl_eng_start_valid && start_slot == 1'(slot);
    assign dispatch = dispatch_fire && dispatch_slot == 1'(slot);
    assign copied = issue_eng_copy_done && issue_eng_copy_slot == 1'(slot);
    assign resulted = fme_eng_done_valid && fme_eng_done_slot == 1'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctu_outstanding_q[slot] <= 1'b0;
        ctu_released_q[slot] <= 1'b0;
        ctu_remaining_q[slot] <= '0;
        ctu_copies_left_q[slot] <= '0;
        ctu_results_left_q[slot] <= '0;
      end else if (start) begin
        ctu_outstanding_q[slot] <= 1'b1;
        ctu_released_q[slot] <= 1'b0;
        ctu_remaining_q[slot] <= start_mask;
        ctu_copies_left_q[slot] <= start_count;
        ctu_results_left_q[slot] <= start_count;
      end else begin
        if (dispatch) ctu_remaining_q[slot][pu_entry(dispatch_index)] <= 1'b0;
        if (copied) ctu_copies_left_q[slot] <= ctu_copies_left_q[slot] - 1'b1;
        if (resulted) ctu_results_left_q[slot] <= ctu_results_left_q[slot] - 1'b1;
        if (release_fire && release_slot == 1'(slot)) ctu_released_q[slot] <= 1'b1;
        if (done_fire && ctu_older_q == 1'(slot)) ctu_outstanding_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (start) ctu_job_q[slot] <= ctrl_eng_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctu_older_q <= 1'b0;
    end else if (ctrl_eng_start_valid && !ctu_outstanding_q[!start_slot]) begin
      ctu_older_q <= start_slot;
    end else if (done_fire) begin
      ctu_older_q <= !ctu_older_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_ctrl_win_release_valid <= 1'b0;
      eng_ctrl_win_release_slot <= 1'b0;
      eng_ctrl_done_valid <= 1'b0;
      eng_ctrl_done_slot <= 1'b0;
    end else begin
      eng_ctrl_win_release_valid <= release_fire;
      if (release_fire) eng_ctrl_win_release_slot <= release_slot;
      eng_ctrl_done_valid <= done_fire;
      if (done_fire) eng_ctrl_done_slot <= ctu_older_q;
    end
  end

  assign eng_clock_request = |ctu_outstanding_q || eng_ctrl_win_release_valid ||
      eng_ctrl_done_valid;

  // a free context takes the next pu, from the younger ctu once the older has none left
  assign dispatch_slot = ctu_remaining_q[ctu_older_q] != '0 ? ctu_older_q : !ctu_older_q;
  assign dispatch_available = ctu_outstanding_q[dispatch_slot] &&
      ctu_remaining_q[dispatch_slot] != '0;

  always_comb begin
    dispatch_found   = 1'b0;
    dispatch_context = '0;
    for (int unsigned context_index = 0; context_index < Contexts; context_index++) begin
      if (!dispatch_found && ctl_eng_idle[context_index]) begin
        dispatch_found   = 1'b1;
        dispatch_context = ContextWidth'(context_index);
      end
    end
  end

  always_comb begin
    dispatch_index = '0;
    for (int local_index = PartPus - 1; local_index >= 0; local_index--) begin
      if (ctu_remaining_q[dispatch_slot][local_index]) dispatch_index = PuSelectWidth'(local_index);
    end
  end

  assign dispatch_fire = dispatch_available && dispatch_found;

  assign dispatch_pu = '{
          slot: dispatch_slot,
          pu_index: part_index[pu_entry(dispatch_index)],
          pu_x8: part_x8[pu_entry(dispatch_index)],
          pu_y8: part_y8[pu_entry(dispatch_index)],
          win_base_slot: ctu_job_q[dispatch_slot].win_base_slot,
          cap: ctu_job_q[dispatch_slot].mode.cap,
          nostop: ctu_job_q[dispatch_slot].mode.nostop,
          lambda: ctu_job_q[dispatch_slot].lambda,
          mvp_x: ctu_job_q[dispatch_slot].mvp_x,
          mvp_y: ctu_job_q[dispatch_slot].mvp_y,
          bitdepth10: ctu_job_q[dispatch_slot].mode.bitdepth10,
          fme_satd: ctu_job_q[dispatch_slot].mode.fme_satd,
          fme_half_quarter: ctu_job_q[dispatch_slot].mode.fme_half_quarter
      };

  // refinement job, sent with the first block read
  assign eng_fme_job_valid = issue_ctl_copy_valid;

  assign eng_fme_job = '{
          slot: ctl_eng_pu[context_entry(issue_ctl_copy_context)].slot,
          pu_index: ctl_eng_pu[context_entry(issue_ctl_copy_context)].pu_index,
          pu_x8: ctl_eng_pu[context_entry(issue_ctl_copy_context)].pu_x8,
          pu_y8: ctl_eng_pu[context_entry(issue_ctl_copy_context)].pu_y8,
          mv_x: ctl_cmp_best[context_entry(issue_ctl_copy_context)].mv_x_biased ^ MvBias,
          mv_y: ctl_cmp_best[context_entry(issue_ctl_copy_context)].mv_y_biased ^ MvBias,
          evaluated: ctl_eng_evaluated[context_entry(issue_ctl_copy_context)],
          charged: ctl_eng_charged[context_entry(issue_ctl_copy_context)],
          lambda: ctl_eng_pu[context_entry(issue_ctl_copy_context)].lambda,
          mvp_x: ctl_eng_pu[context_entry(issue_ctl_copy_context)].mvp_x,
          mvp_y: ctl_eng_pu[context_entry(issue_ctl_copy_context)].mvp_y,
          bitdepth10: ctl_eng_pu[context_entry(issue_ctl_copy_context)].bitdepth10,
          fme_satd: ctl_eng_pu[context_entry(issue_ctl_copy_context)].fme_satd,
          fme_half_quarter: ctl_eng_pu[context_entry(issue_ctl_copy_context)].fme_half_quarter
      };

  alt_me_tz_issue #(
      .N       (N),
      .Contexts(Contexts)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_eng_ready         (ctl_eng_ready),
      .ctl_eng_copy          (ctl_eng_copy),
      .ctl_eng_centre_pass   (ctl_eng_centre_pass),
      .ctl_eng_cand          (ctl_eng_cand),
      .ctl_eng_pu            (ctl_eng_pu),
      .ctl_eng_copy_row      (ctl_eng_copy_row),
      .ctl_eng_copy_column   (ctl_eng_copy_column),
      .fme_eng_job_ready     (fme_eng_job_ready),
      .win_eng_data          (win_eng_data),
      .issue_ctl_pass_valid  (issue_ctl_pass_valid),
      .issue_ctl_pass_context(issue_ctl_pass_context),
      .issue_ctl_copy_valid  (issue_ctl_copy_valid),
      .issue_ctl_copy_context(issue_ctl_copy_context),
      .issue_ctl_rate_valid  (issue_ctl_rate_valid),
      .issue_ctl_rate_context(issue_ctl_rate_context),
      .issue_ctl_rate_point  (issue_ctl_rate_point),
      .issue_sad_valid       (issue_sad_valid),
      .issue_sad_first       (issue_sad_first),
      .issue_sad_last        (issue_sad_last),
      .issue_sad_context     (issue_sad_context),
      .issue_sad_feed        (issue_sad_feed),
      .issue_sad_bank_valid  (issue_sad_bank_valid),
      .issue_sad_bank_delay  (issue_sad_bank_delay),
      .issue_eng_copy_done   (issue_eng_copy_done),
      .issue_eng_copy_slot   (issue_eng_copy_slot),
      .eng_win_rd            (eng_win_rd),
      .eng_cur_rd            (eng_cur_rd),
      .eng_fme_block_valid   (eng_fme_block_valid),
      .eng_fme_block_beat    (eng_fme_block_beat),
      .eng_fme_block_rows    (eng_fme_block_rows)
  );

  alt_me_tz_control #(
      .N       (N),
      .Contexts(Contexts)
  ) u_control (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eng_ctl_pu_start_valid  (dispatch_fire),
      .eng_ctl_pu_start_context(dispatch_context),
      .eng_ctl_pu_start        (dispatch_pu),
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

  alt_me_tz_sad #(
      .N       (N),
      .Contexts(Contexts)
  ) u_sad (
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
      .ctl_sad_cand        (ctl_eng_cand),
      .ctl_sad_rate        (ctl_sad_rate),
      .sad_cmp_valid       (sad_cmp_valid),
      .sad_cmp_context     (sad_cmp_context),
      .sad_cmp_key         (sad_cmp_key)
  );

  alt_me_tz_compare #(
      .Contexts(Contexts)
  ) u_compare (
      .clk            (clk),
      .rst_n          (rst_n),
      .sad_cmp_valid  (sad_cmp_valid),
      .sad_cmp_context(sad_cmp_context),
      .sad_cmp_key    (sad_cmp_key),
      .ctl_cmp_best   (ctl_cmp_best),
      .cmp_ctl_valid  (cmp_ctl_valid),
      .cmp_ctl_context(cmp_ctl_context),
      .cmp_ctl_hit    (cmp_ctl_hit),
      .cmp_ctl_winner (cmp_ctl_winner)
  );

endmodule
