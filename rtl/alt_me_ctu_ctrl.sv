module alt_me_ctu_ctrl
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = '1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        regs_ctrl_desc_valid,
    input  me_desc_t                    regs_ctrl_desc,
    output logic                        ctrl_regs_desc_ready,
    input  logic                        regs_ctrl_stop,
    output logic                        ctrl_regs_idle,
    output logic                        ctrl_fetch_cmd_valid,
    output me_fetch_cmd_t               ctrl_fetch_cmd,
    input  logic                        fetch_ctrl_cmd_ready,
    input  logic                        fetch_ctrl_done_valid,
    input  logic                        fetch_ctrl_done_error,
    output logic                        ctrl_eng_start_valid,
    output me_ctu_job_t                 ctrl_eng_job,
    input  logic          [Engines-1:0] eng_ctrl_win_release_valid,
    input  logic          [Engines-1:0] eng_ctrl_win_release_slot,
    input  logic          [Engines-1:0] eng_ctrl_done_valid,
    input  logic          [Engines-1:0] eng_ctrl_done_slot,
    output logic                        ctrl_part_job_valid,
    output me_part_job_t                ctrl_part_job,
    input  logic                        part_ctrl_job_ready,
    input  logic                        part_ctrl_done_valid,
    input  logic                        part_ctrl_done_bad,
    input  logic                        part_ctrl_done_slot
);

  localparam int unsigned Slots = 2;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned TrackDepth = 16;
  localparam int unsigned InflightWidth = 5;
  localparam int unsigned ContinueWords = 4;
  localparam int unsigned CurrentColumns = CtuWords;
  localparam logic signed [PicRowWidth-1:0] TopMargin = PicRowWidth'(WinTopMargin);
  localparam logic [WinSlotWidth-1:0] LastSlot = WinSlotWidth'(WinSlots - 1);

  // a reload issues its first four window stripes and its current block into slots that the
  // previous ctu does not read, then holds the rest until that ctu releases its window
  typedef enum logic [2:0] {
    IssueIdle,
    IssueWindow,
    IssueCurrent,
    IssueHold,
    IssueRest
  } issue_state_e;

  typedef logic signed [StripeWidth-1:0] stripe_t;
  typedef logic [WinSlotWidth-1:0] win_slot_t;
  typedef logic [WinSlots-1:0] win_slot_mask_t;

  // descriptors in pop order, fetched ones by slot
  typedef struct packed {
    logic bad;
    logic slot;
    logic [TagWidth-1:0] tag;
    logic [CtuIndexWidth-1:0] ctu_x;
    logic [CtuIndexWidth-1:0] ctu_y;
  } order_entry_t;

  // one entry per fetch command, retired by the done pulses in command order
  typedef struct packed {
    fetch_kind_e kind;
    win_slot_t dest;
    logic first;
    logic last;
    logic slot;
  } fetch_track_t;

  typedef struct packed {
    logic valid;
    logic [AddrWidth-1:0] ref_base;
    logic [PitchWidth-1:0] pitch;
    logic [PicDimWidth-1:0] width;
    logic [PicDimWidth-1:0] height;
    logic bitdepth10;
    logic [CtuIndexWidth-1:0] ctu_x;
    logic [CtuIndexWidth-1:0] ctu_y;
    win_slot_t base_slot;
  } window_record_t;

  typedef struct packed {
    logic continues;
    stripe_t ctu_stripe;
    stripe_t base_stripe;
    stripe_t first_stripe;
    win_slot_t base_slot;
    win_slot_t first_slot;
    logic [1:0] current_last_column;
  } ctu_plan_t;

  typedef struct packed {
    me_ctu_job_t engine;
    size_mask_t sizes;
    me_block_map_t in_picture;
    win_slot_mask_t win_mask;
  } slot_job_t;

  function automatic logic [Slots-1:0] slot_decode(input logic valid, input logic slot);
    return valid ? Slots'(1) << slot : '0;
  endfunction

  // pipeline stage state
  logic                               valid_p1_q;
  logic                               valid_p2_q;
  logic                               valid_p3_q;
  me_desc_t                           desc_p1_q;
  me_desc_t                           desc_p2_q;
  me_desc_t                           desc_p3_q;
  size_mask_t                         sizes_p1;
  logic                               pop;
  logic                               load_p2;
  logic                               load_p3;
  logic                               consume_p3;

  // plan of the ctu entering p3
  window_record_t                     record_q;
  ctu_plan_t                          plan_p2;
  ctu_plan_t                          plan_p3_q;
  logic           [              9:0] ctu_stripe_p2;
  logic           [             10:0] stripes_p2;
  stripe_t                            last_stripe_p2;
  stripe_t                            current_span_p2;
  logic           [              3:0] lead_p2;
  win_slot_t                          free_slot_p2;
  win_slot_t                          next_slot_p2;
  win_slot_t                          reload_slot_p2;
  logic           [   2*WinSlots-1:0] win_mask_wide_p3;
  slot_job_t                          slot_job_next;
  me_block_map_t                      inside_p3;
  me_block_map_t                      search_p3;

  // issue
  issue_state_e                       issue_state_q;
  issue_state_e                       issue_state_d;
  logic                               begin_fetch;
  logic                               begin_bad;
  logic                               slot_next_q;
  logic                               issue_slot_q;
  stripe_t                            issue_stripe_q;
  win_slot_t                          issue_dest_q;
  logic           [              3:0] issue_left_q;
  logic           [              1:0] issue_column_q;
  logic                               issue_wrap;
  logic                               issue_last_current;
  logic                               window_free;
  logic                               previous_free;
  logic                               issue_window;
  logic                               issue_final;
  logic                               cmd_room;
  logic                               cmd_load;
  me_fetch_cmd_t                      cmd_next;
  fetch_track_t                       track_next;

  // fetch tracking
  logic                               track_in_ready;
  logic                               track_out_valid;
  fetch_track_t                       track_head;
  win_slot_mask_t                     poison_win_q;
  win_slot_mask_t                     poison_win_d;
  logic           [        Slots-1:0] poison_cur_q;
  logic           [        Slots-1:0] poison_cur_d;

  // slots
  logic           [        Slots-1:0] slot_busy_q;
  logic           [        Slots-1:0] slot_fetched_q;
  logic           [        Slots-1:0] slot_read_error_q;
  logic           [        Slots-1:0] slot_started_q;
  logic           [      Engines-1:0] win_pending_q      [Slots];
  logic           [      Engines-1:0] done_pending_q     [Slots];
  slot_job_t                          slot_job_q         [Slots];
  logic           [        Slots-1:0] slot_begin;
  logic           [        Slots-1:0] slot_dispatch;
  logic           [        Slots-1:0] slot_fetch_done;
  logic           [        Slots-1:0] slot_part_done;
  logic                               fetch_error_d;

  // dispatch
  logic                               order_in_ready;
  logic                               order_out_valid;
  order_entry_t                       order_in;
  order_entry_t                       order_head;
  logic                               head_ready;
  logic                               part_room;
  logic                               dispatch;
  logic                               dispatch_fetched;
  logic                               part_valid_q;
  me_part_job_t                       part_job_q;
  logic                               start_q;
  me_ctu_job_t                        eng_job_q;
  logic           [InflightWidth-1:0] inflight_q;

  // pop into p1, each stage holds one descriptor
  assign ctrl_regs_desc_ready = !valid_p1_q && !regs_ctrl_stop && inflight_q != '1;
  assign pop = regs_ctrl_desc_valid && ctrl_regs_desc_ready;
  assign load_p2 = valid_p1_q && !valid_p2_q;
  assign load_p3 = valid_p2_q && !valid_p3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1_q <= 1'b0;
    end else if (pop || load_p2) begin
      valid_p1_q <= pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2_q <= 1'b0;
    end else if (load_p2 || load_p3) begin
      valid_p2_q <= load_p2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3_q <= 1'b0;
    end else if (load_p3 || consume_p3) begin
      valid_p3_q <= load_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) desc_p1_q <= regs_ctrl_desc;
    if (load_p2) desc_p2_q <= desc_p1_q;
    if (load_p3) desc_p3_q <= desc_p2_q;
  end

  // only the sizes whose engines are built compete
  assign sizes_p1 = desc_p1_q.mode.sizes;

  alt_me_ctu_maps u_maps (
      .clk                 (clk),
      .ctrl_maps_load_p2   (load_p2),
      .ctrl_maps_load_p3   (load_p3),
      .ctrl_maps_width8_p1 (desc_p1_q.picture.width[PicDimWidth-1:3]),
      .ctrl_maps_height8_p1(desc_p1_q.picture.height[PicDimWidth-1:3]),
      .ctrl_maps_ctu_x_p1  (desc_p1_q.ctu_x),
      .ctrl_maps_ctu_y_p1  (desc_p1_q.ctu_y),
      .ctrl_maps_sizes_p1  (sizes_p1),
      .maps_ctrl_inside_p3 (inside_p3),
      .maps_ctrl_search_p3 (search_p3)
  );

  // window plan, the record is stable from here until this descriptor begins
  assign ctu_stripe_p2 = {1'b0, desc_p2_q.ctu_x, 2'b0};
  assign stripes_p2 = 11'(({1'b0, desc_p2_q.picture.width} + 15'(WordSamples - 1)) >> 4);
  assign last_stripe_p2 = stripe_t'(stripes_p2) - stripe_t'(1);
  assign current_span_p2 = last_stripe_p2 - stripe_t'(ctu_stripe_p2);

  // Every ctu first writes the four slots after the recorded window, which the ctu before it
  // does not read. A reload rotates its window so that its first fetched stripe, after the lead
  // of left-padded stripes, lands in the first of them.
  assign lead_p2 = desc_p2_q.ctu_x == '0 ? 4'(WinLeftWords) :
      desc_p2_q.ctu_x == CtuIndexWidth'(1) ? 4'(WinLeftWords - CtuWords) : '0;
  assign free_slot_p2 = record_q.base_slot >= win_slot_t'(WinSlots - WinWords) ?
      record_q.base_slot - win_slot_t'(WinSlots - WinWords) :
      record_q.base_slot + win_slot_t'(WinWords);
  assign next_slot_p2 = record_q.base_slot >= win_slot_t'(WinSlots - ContinueWords) ?
      record_q.base_slot - win_slot_t'(WinSlots - ContinueWords) :
      record_q.base_slot + win_slot_t'(ContinueWords);
  assign reload_slot_p2 = free_slot_p2 >= win_slot_t'(lead_p2) ?
      free_slot_p2 - win_slot_t'(lead_p2) :
      free_slot_p2 + win_slot_t'(WinSlots) - win_slot_t'(lead_p2);

  always_comb begin
    plan_p2.continues = record_q.valid &&
        record_q.ref_base == desc_p2_q.picture.ref_base &&
        record_q.pitch == desc_p2_q.picture.pitch &&
        record_q.width == desc_p2_q.picture.width &&
        record_q.height == desc_p2_q.picture.height &&
        record_q.bitdepth10 == desc_p2_q.mode.bitdepth10 &&
        record_q.ctu_y == desc_p2_q.ctu_y &&
        {1'b0, record_q.ctu_x} + 1'b1 == {1'b0, desc_p2_q.ctu_x};
    plan_p2.ctu_stripe = stripe_t'(ctu_stripe_p2);
    plan_p2.base_stripe = stripe_t'(ctu_stripe_p2) - stripe_t'(WinLeftWords);
    plan_p2.base_slot = plan_p2.continues ? next_slot_p2 : reload_slot_p2;
    plan_p2.first_slot = free_slot_p2;
    plan_p2.current_last_column = current_span_p2 >= stripe_t'(CurrentColumns - 1) ?
        2'(CurrentColumns - 1) : current_span_p2[1:0];

    // a reload writes the stripes inside the picture first, so the edge samples are captured
    // before the padded stripes need them
    if (plan_p2.continues) begin
      plan_p2.first_stripe = stripe_t'(ctu_stripe_p2) + stripe_t'(WinWords - WinLeftWords -
                                                                   ContinueWords);
    end else if (plan_p2.base_stripe < 0) begin
      plan_p2.first_stripe = '0;
    end else begin
      plan_p2.first_stripe = plan_p2.base_stripe;
    end
  end

  always_ff @(posedge clk) begin
    if (load_p3) plan_p3_q <= plan_p2;
  end

  // issue, the slot of the ctu before the one in issue is the other slot
  assign window_free = !slot_busy_q[!issue_slot_q] ||
      (slot_started_q[!issue_slot_q] && win_pending_q[!issue_slot_q] == '0);
  assign begin_bad = issue_state_q == IssueIdle && valid_p3_q && desc_p3_q.bad && order_in_ready;
  // a ctu begins with the command register empty, so a reload's last window command never waits
  // there while the next ctu begins
  assign begin_fetch = issue_state_q == IssueIdle && valid_p3_q && !desc_p3_q.bad &&
      order_in_ready && !slot_busy_q[slot_next_q] && cmd_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_free <= 1'b0;
    end else begin
      previous_free <= issue_state_q == IssueHold && window_free;
    end
  end

  assign issue_window = issue_state_q == IssueWindow || issue_state_q == IssueRest;
  assign cmd_room = !ctrl_fetch_cmd_valid || fetch_ctrl_cmd_ready;
  assign cmd_load = (issue_window || issue_state_q == IssueCurrent) && cmd_room && track_in_ready;
  assign issue_wrap = issue_stripe_q == plan_p3_q.base_stripe + stripe_t'(WinWords - 1);
  assign issue_last_current = issue_column_q == plan_p3_q.current_last_column;
  assign issue_final = issue_state_q == IssueRest ? issue_left_q == '0 :
      issue_state_q == IssueCurrent && issue_last_current && plan_p3_q.continues;
  assign consume_p3 = begin_bad || (cmd_load && issue_final);

  always_comb begin
    issue_state_d = issue_state_q;
    case (issue_state_q)
      IssueIdle: if (begin_fetch) issue_state_d = IssueWindow;
      IssueWindow: if (cmd_load && issue_left_q == '0) issue_state_d = IssueCurrent;
      IssueCurrent: begin
        if (cmd_load && issue_last_current) begin
          issue_state_d = plan_p3_q.continues ? IssueIdle : IssueHold;
        end
      end
      IssueHold: if (previous_free) issue_state_d = IssueRest;
      IssueRest: if (cmd_load && issue_left_q == '0) issue_state_d = IssueIdle;
      default: issue_state_d = IssueIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_state_q <= IssueIdle;
    end else if (issue_state_d != issue_state_q) begin
      issue_state_q <= issue_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_next_q  <= 1'b0;
      issue_slot_q <= 1'b0;
    end else if (begin_fetch) begin
      slot_next_q  <= !slot_next_q;
      issue_slot_q <= slot_next_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_stripe_q <= '0;
      issue_dest_q   <= '0;
      issue_left_q   <= '0;
    end else if (begin_fetch) begin
      issue_stripe_q <= plan_p3_q.first_stripe;
      issue_dest_q   <= plan_p3_q.first_slot;
      issue_left_q   <= 4'(ContinueWords - 1);
    end else if (issue_state_q == IssueHold) begin
      issue_left_q <= 4'(WinWords - ContinueWords - 1);
    end else if (cmd_load && issue_window) begin
      issue_left_q <= issue_left_q - 1'b1;
      if (issue_wrap) begin
        issue_stripe_q <= plan_p3_q.base_stripe;
        issue_dest_q   <= plan_p3_q.base_slot;
      end else begin
        issue_stripe_q <= issue_stripe_q + 1'b1;
        issue_dest_q   <= issue_dest_q == LastSlot ? '0 : issue_dest_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_column_q <= '0;
    end else if (begin_fetch || (cmd_load && issue_state_q == IssueCurrent)) begin
      issue_column_q <= begin_fetch || issue_last_current ? '0 : issue_column_q + 1'b1;
    end
  end

  // window record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (begin_fetch) begin
      record_q.valid <= 1'b1;
      record_q.ref_base <= desc_p3_q.picture.ref_base;
      record_q.pitch <= desc_p3_q.picture.pitch;
      record_q.width <= desc_p3_q.picture.width;
      record_q.height <= desc_p3_q.picture.height;
      record_q.bitdepth10 <= desc_p3_q.mode.bitdepth10;
      record_q.ctu_x <= desc_p3_q.ctu_x;
      record_q.ctu_y <= desc_p3_q.ctu_y;
      record_q.base_slot <= plan_p3_q.base_slot;
    end
  end

  // fetch commands
  always_comb begin
    cmd_next = '0;
    cmd_next.pitch = desc_p3_q.picture.pitch;
    cmd_next.width = desc_p3_q.picture.width;
    cmd_next.height = desc_p3_q.picture.height;
    cmd_next.bitdepth10 = desc_p3_q.mode.bitdepth10;
    track_next = '0;
    track_next.slot = issue_slot_q;
    if (issue_window) begin
      cmd_next.kind   = FetchWindow;
      cmd_next.stripe = issue_stripe_q;
      cmd_next.dest   = issue_dest_q;
      cmd_next.row0   = $signed({2'b0, desc_p3_q.ctu_y, 6'b0}) - TopMargin;
      cmd_next.base   = desc_p3_q.picture.ref_base;
      track_next.kind = FetchWindow;
      track_next.dest = issue_dest_q;
      if (issue_state_q == IssueRest) track_next.last = issue_left_q == '0;
    end else begin
      cmd_next.kind = FetchCurrent;
      cmd_next.stripe = plan_p3_q.ctu_stripe + stripe_t'(issue_column_q);
      cmd_next.dest = WinSlotWidth'({issue_slot_q, issue_column_q});
      cmd_next.row0 = $signed({2'b0, desc_p3_q.ctu_y, 6'b0});
      cmd_next.base = desc_p3_q.picture.cur_base;
      track_next.kind = FetchCurrent;
      track_next.dest = WinSlotWidth'({issue_slot_q, issue_column_q});
      track_next.first = issue_column_q == '0;
      track_next.last = issue_final;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_fetch_cmd_valid <= 1'b0;
    end else if (cmd_room) begin
      ctrl_fetch_cmd_valid <= cmd_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) ctrl_fetch_cmd <= cmd_next;
  end

  // a command is tracked from the cycle it is loaded, so its done pulse always finds it
  alt_fifo #(
      .WIDTH($bits(fetch_track_t)),
      .DEPTH(TrackDepth)
  ) u_fetch_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_load),
      .in_ready (track_in_ready),
      .in_data  (track_next),
      .out_valid(track_out_valid),
      .out_ready(fetch_ctrl_done_valid),
      .out_data (track_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // poison, a current half collects the errors of every command of its ctu
  always_comb begin
    poison_win_d = poison_win_q;
    poison_cur_d = poison_cur_q;
    if (fetch_ctrl_done_valid && track_out_valid) begin
      if (track_head.kind == FetchWindow) begin
        poison_win_d[track_head.dest] = fetch_ctrl_done_error;
      end else begin
        poison_cur_d[track_head.slot] = fetch_ctrl_done_error ||
            (poison_cur_q[track_head.slot] && !track_head.first);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_win_q <= '0;
      poison_cur_q <= '0;
    end else if (fetch_ctrl_done_valid) begin
      poison_win_q <= poison_win_d;
      poison_cur_q <= poison_cur_d;
    end
  end

  assign fetch_error_d = |(poison_win_d & slot_job_q[track_head.slot].win_mask) ||
      poison_cur_d[track_head.slot];

  // slot events
  assign slot_begin = slot_decode(begin_fetch, slot_next_q);
  assign slot_fetch_done = slot_decode(
      fetch_ctrl_done_valid && track_out_valid && track_head.last, track_head.slot
  );
  assign slot_dispatch = slot_decode(dispatch_fetched, order_head.slot);
  assign slot_part_done = slot_decode(
      part_ctrl_done_valid && !part_ctrl_done_bad, part_ctrl_done_slot
  );

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic [Engines-1:0] release_hit;
    logic [Engines-1:0] done_hit;

    assign release_hit = eng_ctrl_win_release_valid &
        (slot == 1 ? eng_ctrl_win_release_slot : ~eng_ctrl_win_release_slot);
    assign done_hit = eng_ctrl_done_valid & (slot == 1 ? eng_ctrl_done_slot : ~eng_ctrl_done_slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_busy_q[slot] <= 1'b0;
      end else if (slot_begin[slot] || slot_part_done[slot]) begin
        slot_busy_q[slot] <= slot_begin[slot];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_fetched_q[slot] <= 1'b0;
        slot_read_error_q[slot] <= 1'b0;
      end else if (slot_fetch_done[slot] || slot_dispatch[slot]) begin
        slot_fetched_q[slot] <= slot_fetch_done[slot];
        slot_read_error_q[slot] <= slot_fetch_done[slot] && fetch_error_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_started_q[slot] <= 1'b0;
      end else if (slot_dispatch[slot] || slot_part_done[slot]) begin
        slot_started_q[slot] <= slot_dispatch[slot];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_pending_q[slot] <= '0;
      end else if (slot_dispatch[slot] || release_hit != '0) begin
        win_pending_q[slot] <= slot_dispatch[slot] ? EnginesPresent :
            win_pending_q[slot] & ~release_hit;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_pending_q[slot] <= '0;
      end else if (slot_dispatch[slot] || done_hit != '0) begin
        done_pending_q[slot] <= slot_dispatch[slot] ? EnginesPresent :
            done_pending_q[slot] & ~done_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_begin[slot]) slot_job_q[slot] <= slot_job_next;
    end
  end

  assign win_mask_wide_p3 = {WinSlots'(0), WinSlots'((1 << WinWords) - 1)} << plan_p3_q.base_slot;

  always_comb begin
    slot_job_next.engine.slot = slot_next_q;
    slot_job_next.engine.ctu_x = desc_p3_q.ctu_x;
    slot_job_next.engine.ctu_y = desc_p3_q.ctu_y;
    slot_job_next.engine.win_base_slot = plan_p3_q.base_slot;
    slot_job_next.engine.lambda = desc_p3_q.lambda;
    slot_job_next.engine.mvp_x = desc_p3_q.mvp_x;
    slot_job_next.engine.mvp_y = desc_p3_q.mvp_y;
    slot_job_next.engine.mode = desc_p3_q.mode;
    slot_job_next.engine.mode.sizes = desc_p3_q.mode.sizes;
    slot_job_next.engine.search = search_p3;
    slot_job_next.sizes = desc_p3_q.mode.sizes;
    slot_job_next.in_picture = inside_p3;
    slot_job_next.win_mask = win_mask_wide_p3[WinSlots-1:0] |
        win_mask_wide_p3[2*WinSlots-1:WinSlots];
  end

  // descriptor order, a bad descriptor waits behind every earlier fetched ctu
  always_comb begin
    order_in = '0;
    order_in.bad = desc_p3_q.bad;
    order_in.slot = slot_next_q;
    order_in.tag = desc_p3_q.tag;
    order_in.ctu_x = desc_p3_q.ctu_x;
    order_in.ctu_y = desc_p3_q.ctu_y;
  end

  alt_fifo #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (begin_bad || begin_fetch),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_out_valid),
      .out_ready(dispatch),
      .out_data (order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head_ready = order_head.bad || (slot_fetched_q[order_head.slot] &&
      win_pending_q[order_head.slot] == '0 && done_pending_q[order_head.slot] == '0);
  assign part_room = !ctrl_part_job_valid || part_ctrl_job_ready;
  assign dispatch = order_out_valid && head_ready && part_room;
  assign dispatch_fetched = dispatch && !order_head.bad;

  // start pulse and partition job leave together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
    end else if (part_room) begin
      part_valid_q <= dispatch;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) begin
      part_job_q <= '0;
      part_job_q.tag <= order_head.tag;
      part_job_q.ctu_x <= order_head.ctu_x;
      part_job_q.ctu_y <= order_head.ctu_y;
      if (order_head.bad) begin
        part_job_q.bad <= 1'b1;
      end else begin
        part_job_q.read_error <= slot_read_error_q[order_head.slot];
        part_job_q.slot <= order_head.slot;
        part_job_q.sizes <= slot_job_q[order_head.slot].sizes;
        part_job_q.in_picture <= slot_job_q[order_head.slot].in_picture;
        part_job_q.search <= slot_job_q[order_head.slot].engine.search;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else if (start_q || dispatch_fetched) begin
      start_q <= dispatch_fetched;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_fetched) eng_job_q <= slot_job_q[order_head.slot].engine;
  end

  assign ctrl_part_job_valid = part_valid_q;
  assign ctrl_part_job = part_job_q;
  assign ctrl_eng_start_valid = start_q;
  assign ctrl_eng_job = eng_job_q;

  // descriptors between pop and last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (pop != part_ctrl_done_valid) begin
      inflight_q <= pop ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  assign ctrl_regs_idle = inflight_q == '0;

endmodule
