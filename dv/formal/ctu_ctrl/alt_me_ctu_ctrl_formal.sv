module alt_me_ctu_ctrl_formal
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = 8'b0000_0001
) (
    input logic               clk,
    input logic               rst_n,
    input logic               desc_valid,
    input logic               desc_bad,
    input logic [        2:0] desc_ctu_x,
    input logic [        1:0] desc_ctu_y,
    input logic [        5:0] desc_width8,
    input logic [        4:0] desc_height8,
    input logic               desc_ref_page,
    input logic               desc_bitdepth10,
    input logic               regs_ctrl_stop,
    input logic               fetch_ctrl_cmd_ready,
    input logic               fetch_ctrl_done_valid,
    input logic               fetch_ctrl_done_error,
    input logic [Engines-1:0] eng_ctrl_win_release_valid,
    input logic [Engines-1:0] eng_ctrl_win_release_slot,
    input logic [Engines-1:0] eng_ctrl_done_valid,
    input logic [Engines-1:0] eng_ctrl_done_slot,
    input logic               part_ctrl_job_ready,
    input logic               part_ctrl_done_valid,
    input logic               mark
);

  localparam int unsigned Slots = 2;
  localparam int unsigned SeqWidth = 4;
  localparam int unsigned CountWidth = 6;
  localparam int unsigned PartQueueDepth = 4;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [WinSlots-1:0] win_slot_mask_t;

  typedef enum logic [1:0] {
    EngineIdle,
    EngineSearching,
    EngineReleased
  } engine_state_e;

  function automatic win_slot_mask_t window_slots(input logic [WinSlotWidth-1:0] base_slot);
    win_slot_mask_t mask;
    logic [5:0] slot;
    mask = '0;
    for (int word = 0; word < WinWords; word++) begin
      slot = 6'(base_slot) + 6'(word);
      if (slot >= 6'(2 * WinSlots)) slot = slot - 6'(2 * WinSlots);
      else if (slot >= 6'(WinSlots)) slot = slot - 6'(WinSlots);
      mask[slot[4:0]] = 1'b1;
    end
    return mask;
  endfunction

  // descriptors numbered in pop order, the number travels in the tag and the lambda
  logic          regs_ctrl_desc_valid;
  me_desc_t      regs_ctrl_desc;
  logic          ctrl_regs_desc_ready;
  logic          ctrl_regs_idle;
  logic          ctrl_fetch_cmd_valid;
  me_fetch_cmd_t ctrl_fetch_cmd;
  logic          ctrl_eng_start_valid;
  me_ctu_job_t   ctrl_eng_job;
  logic          ctrl_part_job_valid;
  me_part_job_t  ctrl_part_job;
  logic          part_ctrl_done_bad;
  logic          part_ctrl_done_slot;
  seq_t          pop_seq;

  always_comb begin
    regs_ctrl_desc = '0;
    regs_ctrl_desc.bad = desc_bad;
    regs_ctrl_desc.tag = TagWidth'(pop_seq);
    regs_ctrl_desc.lambda = LambdaWidth'(pop_seq);
    regs_ctrl_desc.ctu_x = CtuIndexWidth'(desc_ctu_x);
    regs_ctrl_desc.ctu_y = CtuIndexWidth'(desc_ctu_y);
    regs_ctrl_desc.mode.cap = 8'd1;
    regs_ctrl_desc.mode.sizes = 4'hF;
    regs_ctrl_desc.mode.bitdepth10 = desc_bitdepth10;
    regs_ctrl_desc.picture.ref_base = {desc_ref_page, 12'b0};
    regs_ctrl_desc.picture.pitch = 32'd4096;
    regs_ctrl_desc.picture.width = {desc_width8, 3'b0};
    regs_ctrl_desc.picture.height = {desc_height8, 3'b0};
  end

  assign regs_ctrl_desc_valid = desc_valid;

  alt_me_ctu_ctrl #(
      .EnginesPresent(EnginesPresent)
  ) u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_ctrl_desc_valid      (regs_ctrl_desc_valid),
      .regs_ctrl_desc            (regs_ctrl_desc),
      .ctrl_regs_desc_ready      (ctrl_regs_desc_ready),
      .regs_ctrl_stop            (regs_ctrl_stop),
      .ctrl_regs_idle            (ctrl_regs_idle),
      .ctrl_fetch_cmd_valid      (ctrl_fetch_cmd_valid),
      .ctrl_fetch_cmd            (ctrl_fetch_cmd),
      .fetch_ctrl_cmd_ready      (fetch_ctrl_cmd_ready),
      .fetch_ctrl_done_valid     (fetch_ctrl_done_valid),
      .fetch_ctrl_done_error     (fetch_ctrl_done_error),
      .ctrl_eng_start_valid      (ctrl_eng_start_valid),
      .ctrl_eng_job              (ctrl_eng_job),
      .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid),
      .eng_ctrl_win_release_slot (eng_ctrl_win_release_slot),
      .eng_ctrl_done_valid       (eng_ctrl_done_valid),
      .eng_ctrl_done_slot        (eng_ctrl_done_slot),
      .ctrl_part_job_valid       (ctrl_part_job_valid),
      .ctrl_part_job             (ctrl_part_job),
      .part_ctrl_job_ready       (part_ctrl_job_ready),
      .part_ctrl_done_valid      (part_ctrl_done_valid),
      .part_ctrl_done_bad        (part_ctrl_done_bad),
      .part_ctrl_done_slot       (part_ctrl_done_slot)
  );

  // start in reset, then stay out of it
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    assume (rst_n == !first);
  end

  // handshakes
  logic pop;
  logic command_accept;
  logic part_accept;

  assign pop = regs_ctrl_desc_valid && ctrl_regs_desc_ready;
  assign command_accept = ctrl_fetch_cmd_valid && fetch_ctrl_cmd_ready;
  assign part_accept = ctrl_part_job_valid && part_ctrl_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_seq <= '0;
    end else if (pop) begin
      pop_seq <= pop_seq + 1'b1;
    end
  end

  // the register unit marks every descriptor that breaks a picture rule as bad
  always_comb begin
    if (desc_valid && !desc_bad) begin
      assume (desc_width8 != '0 && desc_height8 != '0);
      assume ({desc_ctu_x, 3'b0} < desc_width8);
      assume ({desc_ctu_y, 3'b0} < {1'b0, desc_height8});
    end
  end

  // fetcher, done pulses in command order for accepted commands only
  logic [CountWidth-1:0] commands;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commands <= '0;
    end else if (command_accept != fetch_ctrl_done_valid) begin
      commands <= command_accept ? commands + 1'b1 : commands - 1'b1;
    end
  end

  always_comb begin
    if (fetch_ctrl_done_valid) assume (commands != '0);
  end

  // One window command chosen by the solver is followed from its offer to its done pulse, and
  // no ctu may start on a window that holds its slot meanwhile.
  logic                    watch_offered;
  logic                    watch_accepted;
  logic                    watch_taken;
  logic [WinSlotWidth-1:0] watch_dest;
  logic [  CountWidth-1:0] watch_ahead;
  logic                    watch_pick;

  assign watch_pick = ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchWindow && mark &&
      !watch_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_taken <= 1'b0;
      watch_offered <= 1'b0;
      watch_accepted <= 1'b0;
      watch_dest <= '0;
      watch_ahead <= '0;
    end else begin
      if (watch_pick) begin
        watch_taken <= 1'b1;
        watch_dest  <= ctrl_fetch_cmd.dest;
      end
      if (watch_pick && !fetch_ctrl_cmd_ready) watch_offered <= 1'b1;
      if ((watch_pick || watch_offered) && fetch_ctrl_cmd_ready) begin
        watch_offered <= 1'b0;
        watch_accepted <= 1'b1;
        watch_ahead <= commands - CountWidth'(fetch_ctrl_done_valid);
      end else if (watch_accepted && fetch_ctrl_done_valid) begin
        watch_accepted <= watch_ahead != '0;
        watch_ahead <= watch_ahead - CountWidth'(watch_ahead != '0);
      end
    end
  end

  // engines, each holds a ctu's window until it releases it and reports it done after that
  engine_state_e engine_state[Slots][Engines];
  win_slot_mask_t window_q[Slots];
  logic [Slots-1:0] slot_searching;
  logic [Slots-1:0] slot_holding;
  win_slot_mask_t window_held;

  always_comb begin
    window_held = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_searching[slot] = 1'b0;
      slot_holding[slot]   = 1'b0;
      for (int engine = 0; engine < Engines; engine++) begin
        if (engine_state[slot][engine] != EngineIdle) slot_searching[slot] = 1'b1;
        if (engine_state[slot][engine] == EngineSearching) slot_holding[slot] = 1'b1;
      end
      if (slot_holding[slot]) window_held |= window_q[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int engine = 0; engine < Engines; engine++) begin
          engine_state[slot][engine] <= EngineIdle;
        end
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int engine = 0; engine < Engines; engine++) begin
          if (ctrl_eng_start_valid && ctrl_eng_job.slot == 1'(slot) && EnginesPresent[engine]) begin
            engine_state[slot][engine] <= EngineSearching;
          end else if (eng_ctrl_done_valid[engine] && eng_ctrl_done_slot[engine] == 1'(slot)) begin
            engine_state[slot][engine] <= EngineIdle;
          end else if (eng_ctrl_win_release_valid[engine] &&
                       eng_ctrl_win_release_slot[engine] == 1'(slot)) begin
            engine_state[slot][engine] <= EngineReleased;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_eng_start_valid)
      window_q[ctrl_eng_job.slot] <= window_slots(ctrl_eng_job.win_base_slot);
  end

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      if (!EnginesPresent[engine]) begin
        assume (!eng_ctrl_win_release_valid[engine] && !eng_ctrl_done_valid[engine]);
      end
      if (eng_ctrl_win_release_valid[engine]) begin
        assume (engine_state[eng_ctrl_win_release_slot[engine]][engine] == EngineSearching);
      end
      if (eng_ctrl_done_valid[engine]) begin
        assume (engine_state[eng_ctrl_done_slot[engine]][engine] == EngineReleased ||
                (eng_ctrl_win_release_valid[engine] &&
                 eng_ctrl_win_release_slot[engine] == eng_ctrl_done_slot[engine]));
      end
    end
  end

  // partition comparator, jobs in a queue, a fetched ctu merged only once every engine is done
  logic [1:0] part_bad_q [PartQueueDepth];
  logic [1:0] part_head;
  logic [1:0] part_tail;
  logic [2:0] part_count;

  assign part_ctrl_done_bad  = part_bad_q[part_head][1];
  assign part_ctrl_done_slot = part_bad_q[part_head][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_head  <= '0;
      part_tail  <= '0;
      part_count <= '0;
    end else begin
      if (part_accept) part_tail <= part_tail + 1'b1;
      if (part_ctrl_done_valid) part_head <= part_head + 1'b1;
      part_count <= part_count + 3'(part_accept) - 3'(part_ctrl_done_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (part_accept) part_bad_q[part_tail] <= {ctrl_part_job.bad, ctrl_part_job.slot};
  end

  always_comb begin
    if (part_count == 3'(PartQueueDepth)) assume (!part_ctrl_job_ready);
    if (part_ctrl_done_valid) begin
      assume (part_count != '0);
      assume (part_ctrl_done_bad || !slot_searching[part_ctrl_done_slot]);
    end
  end

  // starts and partition jobs against the pop order
  seq_t part_seq;
  seq_t start_seq;
  logic started;
  logic [(1<<SeqWidth)-1:0] popped_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_seq  <= '0;
      start_seq <= '0;
      started   <= 1'b0;
    end else begin
      if (part_accept) part_seq <= part_seq + 1'b1;
      if (ctrl_eng_start_valid) begin
        start_seq <= seq_t'(ctrl_eng_job.lambda);
        started   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) popped_bad[pop_seq] <= desc_bad;
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // at most two ctus in search, a start finds its slot idle
      a_start_slot_idle : assert (!ctrl_eng_start_valid || !slot_searching[ctrl_eng_job.slot]);

      // no window write while a started ctu still reads the slot
      a_window_write_free :
      assert (!(ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchWindow) ||
          !window_held[ctrl_fetch_cmd.dest]);

      // no start while a write to its window is offered or in flight
      a_start_window_settled :
      assert (!ctrl_eng_start_valid || !((watch_offered || watch_accepted) && window_slots(
          ctrl_eng_job.win_base_slot
      ) [watch_dest]));

      // partition jobs in pop order, each descriptor once
      a_part_order :
      assert (!part_accept || (seq_t'(ctrl_part_job.tag) == part_seq &&
          ctrl_part_job.tag[TagWidth-1:SeqWidth] == '0));
      a_part_bad : assert (!part_accept || ctrl_part_job.bad == popped_bad[part_seq]);
      a_part_popped : assert (!part_accept || part_seq != pop_seq);

      // a fetched ctu starts in the cycle its partition job is first offered
      a_start_with_part :
      assert (!ctrl_eng_start_valid || (ctrl_part_job_valid &&
          !ctrl_part_job.bad && ctrl_part_job.tag == TagWidth'(ctrl_eng_job.lambda) &&
          ctrl_part_job.slot == ctrl_eng_job.slot));
      a_part_started :
      assert (!part_accept || ctrl_part_job.bad || ctrl_eng_start_valid ||
          (started && start_seq == seq_t'(ctrl_part_job.tag)));
    end
  end

`ifdef COVER_SCENARIO
  // The covers run on one row of descriptors against a fetcher that completes every command in
  // the next cycle, which keeps the search short.
  logic command_accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_accept_q <= 1'b0;
    end else begin
      command_accept_q <= command_accept;
    end
  end

  always_comb begin
    assume (!regs_ctrl_stop && fetch_ctrl_cmd_ready);
    assume (fetch_ctrl_done_valid == command_accept_q);
    assume (desc_width8 == 6'd16 && desc_height8 == 5'd8 && desc_ctu_y == '0);
    assume (!desc_ref_page && !desc_bitdepth10 && desc_ctu_x == 3'(pop_seq[0]));
  end
`endif

  // reachability of the cases above, all in one trace
  logic seen_start;
  logic seen_write_while_searching;
  logic seen_two_in_search;
  logic seen_bad_after_fetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_start <= 1'b0;
      seen_write_while_searching <= 1'b0;
      seen_two_in_search <= 1'b0;
      seen_bad_after_fetched <= 1'b0;
    end else begin
      if (ctrl_eng_start_valid) seen_start <= 1'b1;
      if (ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchWindow && window_held != '0) begin
        seen_write_while_searching <= 1'b1;
      end
      if (slot_searching == '1) seen_two_in_search <= 1'b1;
      if (part_accept && ctrl_part_job.bad && started) seen_bad_after_fetched <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_cases :
      cover (seen_start && seen_write_while_searching && seen_two_in_search &&
                       seen_bad_after_fetched);
    end
  end

  // internal state, for the induction
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned TrackDepth = 16;

  typedef struct packed {
    logic bad;
    logic slot;
    logic [TagWidth-1:0] tag;
    logic [CtuIndexWidth-1:0] ctu_x;
    logic [CtuIndexWidth-1:0] ctu_y;
  } order_entry_t;

  typedef struct packed {
    fetch_kind_e kind;
    logic [WinSlotWidth-1:0] dest;
    logic first;
    logic last;
    logic slot;
  } track_entry_t;

  function automatic logic [WinSlotWidth-1:0] slot_of(input logic [9:0] value);
    logic [9:0] rest;
    rest = value;
    for (int step = 5; step >= 0; step--) begin
      if (rest >= 10'(WinSlots << step)) rest = rest - 10'(WinSlots << step);
    end
    return WinSlotWidth'(rest);
  endfunction

  // left-padded stripes of a window, which a reload fetches last
  function automatic logic [3:0] lead_of(input logic [CtuIndexWidth-1:0] ctu_x);
    return ctu_x == '0 ? 4'(WinLeftWords) : ctu_x == CtuIndexWidth'(1) ? 4'(WinLeftWords - 4) : '0;
  endfunction

  // a descriptor as the wrapper drives it
  function automatic logic shaped(input me_desc_t desc);
    logic fields;
    logic rules;
    fields = desc.ctu_x[CtuIndexWidth-1:3] == '0 && desc.ctu_y[CtuIndexWidth-1:2] == '0 &&
        desc.tag[TagWidth-1:SeqWidth] == '0 && desc.lambda == LambdaWidth'(desc.tag) &&
        desc.picture.width[2:0] == '0 && desc.picture.width[PicDimWidth-1:9] == '0 &&
        desc.picture.height[2:0] == '0 && desc.picture.height[PicDimWidth-1:8] == '0;
    rules = desc.picture.width != '0 && desc.picture.height != '0 &&
        {desc.ctu_x, 6'b0} < 13'(desc.picture.width) &&
        {desc.ctu_y, 6'b0} < 13'(desc.picture.height);
    return fields && (desc.bad || rules);
  endfunction

  order_entry_t                      order_entry       [OrderDepth];
  track_entry_t                      track_entry       [TrackDepth];
  logic           [             2:0] order_count;
  logic           [             4:0] track_count;
  logic                              issuing;
  logic                              early_state;
  logic                              between_state;
  logic                              rest_state;
  logic                              in_window_state;
  logic                              older;
  logic                              latest;
  me_ctu_job_t                       older_job;
  me_ctu_job_t                       latest_job;
  me_desc_t                          issue_desc;
  logic                              plan_continues;
  logic           [WinSlotWidth-1:0] plan_base_slot;
  logic           [WinSlotWidth-1:0] plan_first_slot;
  logic signed    [ StripeWidth-1:0] plan_ctu_stripe;
  logic signed    [ StripeWidth-1:0] plan_base_stripe;
  logic signed    [ StripeWidth-1:0] plan_first_stripe;
  logic                              older_busy;
  logic                              older_released;
  logic                              older_reading;
  win_slot_mask_t                    older_window;
  logic                              command_window;

  assign order_count = u_ctrl.u_order.count;
  assign track_count = u_ctrl.u_fetch_track.count;
  assign issuing = u_ctrl.issue_state_q != 3'd0;
  assign early_state = u_ctrl.issue_state_q == 3'd1;
  assign between_state = u_ctrl.issue_state_q == 3'd2 || u_ctrl.issue_state_q == 3'd3;
  assign rest_state = u_ctrl.issue_state_q == 3'd4;
  assign in_window_state = early_state || rest_state;
  assign latest = !u_ctrl.slot_next_q;
  assign older = u_ctrl.slot_next_q;
  assign older_job = u_ctrl.slot_job_q[older].engine;
  assign latest_job = u_ctrl.slot_job_q[latest].engine;
  assign issue_desc = u_ctrl.desc_p3_q;
  assign plan_continues = u_ctrl.plan_p3_q.continues;
  assign plan_base_slot = u_ctrl.plan_p3_q.base_slot;
  assign plan_first_slot = u_ctrl.plan_p3_q.first_slot;
  assign plan_ctu_stripe = u_ctrl.plan_p3_q.ctu_stripe;
  assign plan_base_stripe = u_ctrl.plan_p3_q.base_stripe;
  assign plan_first_stripe = u_ctrl.plan_p3_q.first_stripe;
  assign command_window = ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchWindow;

  // while the older ctu reads its window, the latest writes only the four slots outside it
  assign older_window = window_slots(older_job.win_base_slot);

  assign older_busy = u_ctrl.slot_busy_q[older];
  assign older_released = u_ctrl.slot_started_q[older] && u_ctrl.win_pending_q[older] == '0;
  assign older_reading = older_busy && !older_released;

  always_comb begin
    for (int entry = 0; entry < OrderDepth; entry++) begin
      order_entry[entry] = u_ctrl.u_order.storage[2'(u_ctrl.u_order.read_pointer+2'(entry))];
    end
    for (int entry = 0; entry < TrackDepth; entry++) begin
      track_entry[entry] =
          u_ctrl.u_fetch_track.storage[4'(u_ctrl.u_fetch_track.read_pointer+4'(entry))];
    end
  end

  // descriptors in flight, the one in issue already has its order entry
  seq_t seq_p3;
  seq_t seq_p2;
  seq_t seq_p1;

  assign seq_p3 = part_seq + seq_t'(u_ctrl.part_valid_q) + seq_t'(order_count) - seq_t'(issuing);
  assign seq_p2 = seq_p3 + seq_t'(u_ctrl.valid_p3_q);
  assign seq_p1 = seq_p2 + seq_t'(u_ctrl.valid_p2_q);

  // fetched ctus per slot, in the partition queue, the partition job and the order queue
  logic [Slots-1:0][3:0] fetched_count;
  logic [Slots-1:0][3:0] dispatched_count;
  logic                  first_found;
  logic                  first_slot;
  logic [Slots-1:0]      track_last;

  always_comb begin
    logic [1:0] job;
    first_found = 1'b0;
    first_slot = 1'b0;
    fetched_count = '0;
    dispatched_count = '0;
    for (int entry = 0; entry < PartQueueDepth; entry++) begin
      job = part_bad_q[2'(part_head+2'(entry))];
      if (3'(entry) < part_count && !job[1]) begin
        dispatched_count[job[0]] = dispatched_count[job[0]] + 1'b1;
        if (!first_found) first_slot = job[0];
        first_found = 1'b1;
      end
    end
    if (u_ctrl.part_valid_q && !u_ctrl.part_job_q.bad) begin
      dispatched_count[u_ctrl.part_job_q.slot] = dispatched_count[u_ctrl.part_job_q.slot] + 1'b1;
      if (!first_found) first_slot = u_ctrl.part_job_q.slot;
      first_found = 1'b1;
    end
    for (int entry = 0; entry < OrderDepth; entry++) begin
      if (3'(entry) < order_count && !order_entry[entry].bad) begin
        fetched_count[order_entry[entry].slot] = fetched_count[order_entry[entry].slot] + 1'b1;
        if (!first_found) first_slot = order_entry[entry].slot;
        first_found = 1'b1;
      end
    end
  end

  always_comb begin
    track_last = '0;
    for (int entry = 0; entry < TrackDepth; entry++) begin
      if (5'(entry) < track_count && track_entry[entry].last) begin
        track_last[track_entry[entry].slot] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // queues
      a_order_pointers :
      assert (order_count <= 3'(OrderDepth) &&
          u_ctrl.u_order.write_pointer == 2'(u_ctrl.u_order.read_pointer + 2'(order_count)));
      a_track_pointers :
      assert (track_count <= 5'(TrackDepth) && u_ctrl.u_fetch_track.write_pointer ==
          4'(u_ctrl.u_fetch_track.read_pointer + 4'(track_count)));
      a_part_pointers :
      assert (part_count <= 3'(PartQueueDepth) && part_tail == 2'(part_head + 2'(part_count)));
      a_track_commands :
      assert (track_count == 5'(commands) + 5'(ctrl_fetch_cmd_valid) &&
          commands <= CountWidth'(TrackDepth));

      // descriptors in pop order
      a_seq_count : assert (pop_seq == seq_p1 + seq_t'(u_ctrl.valid_p1_q));
      a_seq_flight :
      assert (4'(u_ctrl.part_valid_q) + 4'(order_count) + 4'(part_count) +
          4'(u_ctrl.valid_p3_q) + 4'(u_ctrl.valid_p2_q) + 4'(u_ctrl.valid_p1_q) <= 4'd14);
      a_p3_shape :
      assert (!u_ctrl.valid_p3_q || (shaped(
          issue_desc
      ) && seq_t'(issue_desc.tag) == seq_p3 && issue_desc.bad == popped_bad[seq_p3]));
      a_p2_shape :
      assert (!u_ctrl.valid_p2_q || (shaped(
          u_ctrl.desc_p2_q
      ) && seq_t'(u_ctrl.desc_p2_q.tag) == seq_p2 && u_ctrl.desc_p2_q.bad == popped_bad[seq_p2]));
      a_p1_shape :
      assert (!u_ctrl.valid_p1_q || (shaped(
          u_ctrl.desc_p1_q
      ) && seq_t'(u_ctrl.desc_p1_q.tag) == seq_p1 && u_ctrl.desc_p1_q.bad == popped_bad[seq_p1]));
      a_part_job_seq :
      assert (!u_ctrl.part_valid_q || (u_ctrl.part_job_q.tag == TagWidth'(part_seq) &&
                                       u_ctrl.part_job_q.bad == popped_bad[part_seq]));
      a_part_job_started :
      assert (!u_ctrl.part_valid_q || u_ctrl.part_job_q.bad || u_ctrl.start_q ||
          (started && start_seq == part_seq));
      a_start_job :
      assert (!u_ctrl.start_q || (u_ctrl.part_valid_q && !u_ctrl.part_job_q.bad &&
          u_ctrl.part_job_q.slot == u_ctrl.eng_job_q.slot &&
          u_ctrl.eng_job_q.lambda == LambdaWidth'(u_ctrl.part_job_q.tag)));
      a_start_base :
      assert (!u_ctrl.start_q || u_ctrl.eng_job_q.win_base_slot ==
          u_ctrl.slot_job_q[u_ctrl.eng_job_q.slot].engine.win_base_slot);

      // slots, the latest fetched ctu is in the slot before the next one
      a_fetched_ctus :
      assert (fetched_count[0] + dispatched_count[0] == 4'(u_ctrl.slot_busy_q[0]) &&
          fetched_count[1] + dispatched_count[1] == 4'(u_ctrl.slot_busy_q[1]));
      a_dispatched_ctus :
      assert (dispatched_count[0] == 4'(u_ctrl.slot_started_q[0]) &&
          dispatched_count[1] == 4'(u_ctrl.slot_started_q[1]));
      a_slot_order :
      assert ((!older_busy || u_ctrl.slot_busy_q[latest]) &&
          (!(u_ctrl.slot_busy_q[0] && u_ctrl.slot_busy_q[1]) || first_slot == older));
      a_fetch_order :
      assert (!(u_ctrl.slot_fetched_q[latest] || u_ctrl.slot_started_q[latest]) || !older_busy ||
          u_ctrl.slot_fetched_q[older] || u_ctrl.slot_started_q[older]);
      a_fetch_pending :
      assert (!(older_busy && !u_ctrl.slot_fetched_q[older] && !u_ctrl.slot_started_q[older]) ||
          track_last[older]);
      a_fetch_pending_latest :
      assert (!(u_ctrl.slot_busy_q[latest] && !issuing && !u_ctrl.slot_fetched_q[latest] &&
                !u_ctrl.slot_started_q[latest]) || track_last[latest]);
      a_older_job :
      assert (!older_busy || (older_job.win_base_slot < WinSlotWidth'(WinSlots) &&
                              older_job.ctu_x[CtuIndexWidth-1:3] == '0 && older_job.slot == older &&
                              older_job.lambda[LambdaWidth-1:SeqWidth] == '0));
      a_latest_job :
      assert (!u_ctrl.slot_busy_q[latest] || (latest_job.win_base_slot < WinSlotWidth'(WinSlots) &&
          latest_job.ctu_x[CtuIndexWidth-1:3] == '0 && latest_job.slot == latest &&
          latest_job.lambda[LambdaWidth-1:SeqWidth] == '0));
      a_latest_record :
      assert (!u_ctrl.slot_busy_q[latest] || (u_ctrl.record_q.valid &&
                                              u_ctrl.record_q.ctu_x == latest_job.ctu_x));
      a_record_shape :
      assert (!u_ctrl.record_q.valid || u_ctrl.record_q.ctu_x[CtuIndexWidth-1:3] == '0);
      a_record_base :
      assert (u_ctrl.record_q.base_slot < WinSlotWidth'(WinSlots) && (!u_ctrl.record_q.valid ||
          u_ctrl.record_q.base_slot == latest_job.win_base_slot));

      // the ctu in issue and its plan
      a_issue_state : assert (u_ctrl.issue_state_q <= 3'd4);
      a_issue_slot_latest :
      assert (!(issuing || u_ctrl.previous_free) || u_ctrl.issue_slot_q == latest);
      a_issuing_p3 :
      assert (!issuing || (u_ctrl.valid_p3_q && !issue_desc.bad && order_count != '0 &&
          !order_entry[3'(order_count-1)].bad &&
          order_entry[3'(order_count-1)].slot == u_ctrl.issue_slot_q &&
          u_ctrl.issue_slot_q == latest));
      a_issue_slot :
      assert (!issuing || (!u_ctrl.slot_fetched_q[latest] && !u_ctrl.slot_started_q[latest] &&
                           !slot_searching[latest] &&
                           !(u_ctrl.start_q && u_ctrl.eng_job_q.slot == latest)));
      a_issue_latest :
      assert (!issuing || (u_ctrl.record_q.ctu_x == issue_desc.ctu_x &&
                           latest_job.ctu_x == issue_desc.ctu_x));
      a_plan :
      assert (!u_ctrl.valid_p3_q || issue_desc.bad || (plan_base_slot < WinSlotWidth'(WinSlots) &&
          plan_ctu_stripe == StripeWidth'({issue_desc.ctu_x, 2'b0}) &&
          plan_base_stripe == plan_ctu_stripe - StripeWidth'(WinLeftWords)));
      a_plan_first :
      assert (!u_ctrl.valid_p3_q || issue_desc.bad || (plan_continues ? plan_first_slot == slot_of(
          10'(plan_base_slot) + 10'(WinWords - 4)
      ) && plan_first_stripe == plan_ctu_stripe + StripeWidth'(WinWords - WinLeftWords - 4) :
          plan_first_slot == slot_of(
          10'(plan_base_slot) + 10'(lead_of(issue_desc.ctu_x))
      ) && plan_first_stripe == plan_base_stripe + StripeWidth'(lead_of(
          issue_desc.ctu_x
      ))));

      // every ctu first writes the four slots after the window recorded before it began
      a_plan_record :
      assert (!u_ctrl.valid_p3_q || issue_desc.bad || (issuing ?
          u_ctrl.record_q.base_slot == plan_base_slot &&
          (!older_busy || plan_first_slot == slot_of(
          10'(older_job.win_base_slot) + 10'(WinWords)
      )) : plan_first_slot == slot_of(
          10'(u_ctrl.record_q.base_slot) + 10'(WinWords)
      )));
      a_plan_continues :
      assert (!u_ctrl.valid_p3_q || issue_desc.bad || !plan_continues || (issuing ?
          !older_busy || older_job.ctu_x + 1'b1 == issue_desc.ctu_x :
          u_ctrl.record_q.valid && u_ctrl.record_q.ctu_x + 1'b1 == issue_desc.ctu_x));
      a_plan_reload : assert (!rest_state || plan_continues || !older_busy || older_released);
      a_previous_free : assert (!u_ctrl.previous_free || !older_busy || older_released);
      a_continue_states : assert (!plan_continues || !(rest_state || u_ctrl.issue_state_q == 3'd3));
      a_issue_dest : assert (!in_window_state || u_ctrl.issue_dest_q < WinSlotWidth'(WinSlots));
      a_issue_early :
      assert (!(early_state && !plan_continues) || (u_ctrl.issue_left_q <= 4'd3 &&
          u_ctrl.issue_stripe_q == plan_first_stripe + StripeWidth'(3) -
          StripeWidth'(u_ctrl.issue_left_q) && u_ctrl.issue_dest_q ==
          slot_of(
          10'(plan_first_slot) + 10'd3 - 10'(u_ctrl.issue_left_q)
      )));
      a_issue_between :
      assert (!(between_state && !plan_continues) || (u_ctrl.issue_stripe_q == plan_first_stripe +
          StripeWidth'(4) && u_ctrl.issue_dest_q == slot_of(
          10'(plan_first_slot) + 10'd4
      )));
      a_issue_continue :
      assert (!(in_window_state && plan_continues) || (u_ctrl.issue_left_q <= 4'd3 &&
          u_ctrl.issue_stripe_q == plan_ctu_stripe + StripeWidth'(WinWords - WinLeftWords - 1) -
          StripeWidth'(u_ctrl.issue_left_q) && u_ctrl.issue_dest_q ==
          slot_of(
          10'(plan_base_slot) + 10'(WinWords - 1) - 10'(u_ctrl.issue_left_q)
      )));
      a_command_dest : assert (!command_window || ctrl_fetch_cmd.dest < WinSlotWidth'(WinSlots));
      a_command_window :
      assert (!command_window || !older_reading || (issuing && !rest_state &&
                                                    !older_window[ctrl_fetch_cmd.dest]));

      // commands in flight
      a_watch_offered :
      assert (!watch_offered || (command_window && ctrl_fetch_cmd.dest == watch_dest));
      a_watch_accepted :
      assert (!watch_accepted || (watch_ahead < commands &&
          track_entry[4'(watch_ahead)].kind == FetchWindow &&
          track_entry[4'(watch_ahead)].dest == watch_dest));
      a_watch_one :
      assert (!(watch_offered && watch_accepted) &&
          (watch_taken || !(watch_offered || watch_accepted)));
      a_command_tracked :
      assert (!ctrl_fetch_cmd_valid || (track_count != '0 &&
          track_entry[4'(track_count-1)].kind == ctrl_fetch_cmd.kind &&
          track_entry[4'(track_count-1)].dest == ctrl_fetch_cmd.dest));
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic started_here;

    assign started_here = u_ctrl.start_q && u_ctrl.eng_job_q.slot == 1'(slot);

    always_comb begin
      if (rst_n) begin
        a_slot_states :
        assert ((!u_ctrl.slot_started_q[slot] || u_ctrl.slot_busy_q[slot]) &&
            (!u_ctrl.slot_fetched_q[slot] ||
             (u_ctrl.slot_busy_q[slot] && !u_ctrl.slot_started_q[slot])));
        a_slot_pending :
        assert ((u_ctrl.slot_started_q[slot] ||
                 (u_ctrl.win_pending_q[slot] == '0 && u_ctrl.done_pending_q[slot] == '0)) &&
            (u_ctrl.win_pending_q[slot] & ~u_ctrl.done_pending_q[slot]) == '0 &&
            ((u_ctrl.win_pending_q[slot] | u_ctrl.done_pending_q[slot]) & ~EnginesPresent) == '0);
        a_window_record :
        assert (!slot_holding[slot] || window_q[slot] == window_slots(
            u_ctrl.slot_job_q[slot].engine.win_base_slot
        ));
        a_start_idle :
        assert (!started_here || (!slot_searching[slot] && u_ctrl.slot_started_q[slot]));
      end
    end

    for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
      always_comb begin
        if (rst_n && EnginesPresent[engine]) begin
          a_engine_pending :
          assert (u_ctrl.done_pending_q[slot][engine] ==
              (engine_state[slot][engine] != EngineIdle || started_here) &&
              u_ctrl.win_pending_q[slot][engine] ==
              (engine_state[slot][engine] == EngineSearching || started_here));
        end else if (rst_n) begin
          a_engine_absent : assert (engine_state[slot][engine] == EngineIdle);
        end
      end
    end
  end

  for (genvar entry = 0; entry < OrderDepth; entry++) begin : g_order
    always_comb begin
      if (rst_n && 3'(entry) < order_count) begin
        a_order_seq :
        assert (order_entry[entry].tag ==
            TagWidth'(seq_t'(part_seq + seq_t'(u_ctrl.part_valid_q) + seq_t'(entry))) &&
            order_entry[entry].bad == popped_bad[seq_t'(order_entry[entry].tag)]);
        a_order_job :
        assert (order_entry[entry].bad || u_ctrl.slot_job_q[order_entry[entry].slot].engine.lambda
            == LambdaWidth'(order_entry[entry].tag));
      end
    end
  end

  // the commands of a ctu follow those of the ctu before it and end with its last one
  for (genvar entry = 0; entry < TrackDepth; entry++) begin : g_track
    track_entry_t this_entry;
    logic final_entry;
    logic final_of_slot;

    assign this_entry = track_entry[entry];
    assign final_entry = 5'(entry) == track_count - 1'b1;
    assign final_of_slot = final_entry || track_entry[(entry+1)%TrackDepth].slot != this_entry.slot;

    always_comb begin
      if (rst_n && 5'(entry) < track_count) begin
        a_track_slot :
        assert (u_ctrl.slot_busy_q[this_entry.slot] && !u_ctrl.slot_fetched_q[this_entry.slot] &&
            !u_ctrl.slot_started_q[this_entry.slot]);
        a_track_grouped :
        assert (this_entry.slot != latest || final_entry ||
            track_entry[(entry+1)%TrackDepth].slot == latest);
        a_track_last :
        assert (!this_entry.last || (final_of_slot && !(issuing && this_entry.slot == latest)));
        a_track_done :
        assert ((issuing && this_entry.slot == latest) || !final_of_slot || this_entry.last);
        a_track_dest :
        assert (this_entry.kind != FetchWindow || this_entry.dest < WinSlotWidth'(WinSlots));
        a_track_new :
        assert (!(this_entry.kind == FetchWindow && this_entry.slot == latest && older_reading) ||
            !older_window[this_entry.dest]);
      end
    end
  end

  // a reload writes its first stripes while the ctu before it still reads its window
  always_comb begin
    if (rst_n) begin
      c_reload_early :
      cover (command_window && window_held != '0 && early_state && !plan_continues);
    end
  end

endmodule
