module alt_me_ctu_ctrl_sva
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = 8'b0011_0000
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        regs_ctrl_desc_valid,
    input me_desc_t                    regs_ctrl_desc,
    input logic                        ctrl_regs_desc_ready,
    input logic                        regs_ctrl_stop,
    input logic                        ctrl_regs_idle,
    input logic                        ctrl_fetch_cmd_valid,
    input me_fetch_cmd_t               ctrl_fetch_cmd,
    input logic                        fetch_ctrl_cmd_ready,
    input logic                        fetch_ctrl_done_valid,
    input logic                        ctrl_eng_start_valid,
    input me_ctu_job_t                 ctrl_eng_job,
    input logic          [Engines-1:0] eng_ctrl_win_release_valid,
    input logic          [Engines-1:0] eng_ctrl_win_release_slot,
    input logic          [Engines-1:0] eng_ctrl_done_valid,
    input logic          [Engines-1:0] eng_ctrl_done_slot,
    input logic                        ctrl_part_job_valid,
    input me_part_job_t                ctrl_part_job,
    input logic                        part_ctrl_job_ready,
    input logic                        part_ctrl_done_valid,
    input logic                        part_ctrl_done_bad,
    input logic                        part_ctrl_done_slot
);

  localparam int unsigned Slots = 2;
  localparam int unsigned CommandsTracked = 64;
  localparam int unsigned PoppedTracked = 32;
  localparam int unsigned PoppedWidth = $clog2(PoppedTracked);
  localparam int unsigned PointerWidth = $clog2(CommandsTracked);
  localparam int SlotCount = WinSlots;

  typedef logic [WinSlots-1:0] win_slot_mask_t;

  function automatic win_slot_mask_t window_slots(input logic [WinSlotWidth-1:0] base_slot);
    win_slot_mask_t mask;
    mask = '0;
    for (int word = 0; word < WinWords; word++) begin
      mask[(int'(base_slot)+word)%WinSlots] = 1'b1;
    end
    return mask;
  endfunction

  logic                               command_accept;
  logic                               part_accept;
  logic                               part_accept_fetched;

  // shadow of the started ctus, by slot
  logic           [      Engines-1:0] release_pending_q    [          Slots];
  logic           [      Engines-1:0] done_pending_q       [          Slots];
  win_slot_mask_t                     window_q             [          Slots];
  logic           [        Slots-1:0] half_busy_q;
  logic           [CtuIndexWidth-1:0] start_x_q            [          Slots];
  logic           [CtuIndexWidth-1:0] start_y_q            [          Slots];
  win_slot_mask_t                     window_in_use;
  win_slot_mask_t                     window_writing;

  // commands between acceptance and done, in order
  fetch_kind_e                        command_kind_q       [CommandsTracked];
  logic           [ WinSlotWidth-1:0] command_dest_q       [CommandsTracked];
  logic           [ PointerWidth-1:0] command_head_q;
  logic           [ PointerWidth-1:0] command_tail_q;
  logic           [   PointerWidth:0] command_count_q;
  logic           [              7:0] slot_writes_q        [       WinSlots];
  logic signed    [  StripeWidth-1:0] slot_stripe_q        [       WinSlots];
  logic signed    [  PicRowWidth-1:0] slot_row0_q          [       WinSlots];
  logic           [     WinSlots-1:0] slot_written_q;
  logic                               start_placed;
  logic           [              7:0] half_writes_q        [          Slots];

  logic           [             31:0] start_count_q;
  logic           [             31:0] part_fetched_count_q;

  // descriptors in pop order, each owed one partition job
  logic                               popped_bad_q         [  PoppedTracked];
  logic           [     TagWidth-1:0] popped_tag_q         [  PoppedTracked];
  logic           [CtuIndexWidth-1:0] popped_x_q           [  PoppedTracked];
  logic           [CtuIndexWidth-1:0] popped_y_q           [  PoppedTracked];
  logic           [  PoppedWidth-1:0] popped_head_q;
  logic           [  PoppedWidth-1:0] popped_tail_q;
  logic           [    PoppedWidth:0] popped_count_q;
  logic                               pop;

  assign pop = regs_ctrl_desc_valid && ctrl_regs_desc_ready;
  assign command_accept = ctrl_fetch_cmd_valid && fetch_ctrl_cmd_ready;
  assign part_accept = ctrl_part_job_valid && part_ctrl_job_ready;
  assign part_accept_fetched = part_accept && !ctrl_part_job.bad;

  always_comb begin
    window_in_use = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (release_pending_q[slot] != '0) window_in_use |= window_q[slot];
    end
  end

  // slots with a write accepted or offered and not yet done
  always_comb begin
    for (int slot = 0; slot < WinSlots; slot++) begin
      window_writing[slot] = slot_writes_q[slot] != '0 ||
          (ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchWindow &&
           ctrl_fetch_cmd.dest == WinSlotWidth'(slot));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        release_pending_q[slot] <= '0;
        done_pending_q[slot] <= '0;
        window_q[slot] <= '0;
        start_x_q[slot] <= '0;
        start_y_q[slot] <= '0;
      end
      half_busy_q <= '0;
      start_count_q <= '0;
      part_fetched_count_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int engine = 0; engine < Engines; engine++) begin
          if (eng_ctrl_win_release_valid[engine] &&
              eng_ctrl_win_release_slot[engine] == 1'(slot)) begin
            release_pending_q[slot][engine] <= 1'b0;
          end
          if (eng_ctrl_done_valid[engine] && eng_ctrl_done_slot[engine] == 1'(slot)) begin
            done_pending_q[slot][engine] <= 1'b0;
          end
        end
      end
      if (ctrl_eng_start_valid) begin
        release_pending_q[ctrl_eng_job.slot] <= EnginesPresent;
        done_pending_q[ctrl_eng_job.slot] <= EnginesPresent;
        window_q[ctrl_eng_job.slot] <= window_slots(ctrl_eng_job.win_base_slot);
        start_x_q[ctrl_eng_job.slot] <= ctrl_eng_job.ctu_x;
        start_y_q[ctrl_eng_job.slot] <= ctrl_eng_job.ctu_y;
        half_busy_q[ctrl_eng_job.slot] <= 1'b1;
        start_count_q <= start_count_q + 1;
      end
      if (part_ctrl_done_valid && !part_ctrl_done_bad) half_busy_q[part_ctrl_done_slot] <= 1'b0;
      if (part_accept_fetched) part_fetched_count_q <= part_fetched_count_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_head_q  <= '0;
      command_tail_q  <= '0;
      command_count_q <= '0;
      for (int slot = 0; slot < WinSlots; slot++) slot_writes_q[slot] <= '0;
      for (int half = 0; half < Slots; half++) half_writes_q[half] <= '0;
      slot_written_q <= '0;
    end else begin
      if (command_accept && ctrl_fetch_cmd.kind == FetchWindow &&
          ctrl_fetch_cmd.dest < WinSlotWidth'(WinSlots)) begin
        slot_stripe_q[ctrl_fetch_cmd.dest] <= ctrl_fetch_cmd.stripe;
        slot_row0_q[ctrl_fetch_cmd.dest] <= ctrl_fetch_cmd.row0;
        slot_written_q[ctrl_fetch_cmd.dest] <= 1'b1;
      end
      if (command_accept) begin
        command_kind_q[command_tail_q] <= ctrl_fetch_cmd.kind;
        command_dest_q[command_tail_q] <= ctrl_fetch_cmd.dest;
        command_tail_q <= command_tail_q + 1'b1;
      end
      if (fetch_ctrl_done_valid) command_head_q <= command_head_q + 1'b1;
      command_count_q <= command_count_q + (PointerWidth + 1)'(command_accept) -
          (PointerWidth + 1)'(fetch_ctrl_done_valid);
      for (int slot = 0; slot < WinSlots; slot++) begin
        slot_writes_q[slot] <= slot_writes_q[slot] +
            8'(command_accept && ctrl_fetch_cmd.kind == FetchWindow &&
               ctrl_fetch_cmd.dest == WinSlotWidth'(slot)) -
            8'(fetch_ctrl_done_valid && command_kind_q[command_head_q] == FetchWindow &&
               command_dest_q[command_head_q] == WinSlotWidth'(slot));
      end
      for (int half = 0; half < Slots; half++) begin
        half_writes_q[half] <= half_writes_q[half] +
            8'(command_accept && ctrl_fetch_cmd.kind == FetchCurrent &&
               ctrl_fetch_cmd.dest[2] == 1'(half)) -
            8'(fetch_ctrl_done_valid && command_kind_q[command_head_q] == FetchCurrent &&
               command_dest_q[command_head_q][2] == 1'(half));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_head_q  <= '0;
      popped_tail_q  <= '0;
      popped_count_q <= '0;
    end else begin
      if (pop) popped_tail_q <= popped_tail_q + 1'b1;
      if (part_accept) popped_head_q <= popped_head_q + 1'b1;
      popped_count_q <= popped_count_q + (PoppedWidth + 1)'(pop) - (PoppedWidth + 1)'(part_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      popped_bad_q[popped_tail_q] <= regs_ctrl_desc.bad;
      popped_tag_q[popped_tail_q] <= regs_ctrl_desc.tag;
      popped_x_q[popped_tail_q]   <= regs_ctrl_desc.ctu_x;
      popped_y_q[popped_tail_q]   <= regs_ctrl_desc.ctu_y;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_command_held :
  assert property (ctrl_fetch_cmd_valid && !fetch_ctrl_cmd_ready |=>
                   ctrl_fetch_cmd_valid && $stable(
      ctrl_fetch_cmd
  ));

  a_part_job_held :
  assert property (ctrl_part_job_valid && !part_ctrl_job_ready |=> ctrl_part_job_valid && $stable(
      ctrl_part_job
  ));

  a_command_known :
  assert property (ctrl_fetch_cmd_valid |-> !$isunknown(ctrl_fetch_cmd));

  a_start_known :
  assert property (ctrl_eng_start_valid |-> !$isunknown(ctrl_eng_job));

  a_part_job_known :
  assert property (ctrl_part_job_valid |-> !$isunknown(ctrl_part_job));

  a_done_has_command :
  assert property (fetch_ctrl_done_valid |-> command_count_q != '0);

  a_no_pop_when_stopped :
  assert property (regs_ctrl_stop |-> !(regs_ctrl_desc_valid && ctrl_regs_desc_ready));

  a_window_dest_range :
  assert property (ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchWindow |->
                   ctrl_fetch_cmd.dest < WinSlotWidth'(WinSlots));

  // a started ctu finds stripe 4 * ctu_x - 5 + i of its rows in slot win_base_slot + i
  always_comb begin
    start_placed = 1'b1;
    for (int word = 0; word < WinWords; word++) begin
      int slot;
      slot = (int'(ctrl_eng_job.win_base_slot) + word) % SlotCount;
      if (!slot_written_q[slot] ||
          int'(slot_stripe_q[slot]) != 4 * int'(ctrl_eng_job.ctu_x) - WinLeftWords + word ||
          int'(slot_row0_q[slot]) != 64 * int'(ctrl_eng_job.ctu_y) - WinTopMargin) begin
        start_placed = 1'b0;
      end
    end
  end

  a_start_window_placed :
  assert property (ctrl_eng_start_valid && ctrl_eng_job.win_base_slot < WinSlotWidth'(WinSlots)
                   |-> start_placed);

  a_start_base_range :
  assert property (ctrl_eng_start_valid |-> ctrl_eng_job.win_base_slot < WinSlotWidth'(WinSlots));

  // a window slot is never written while a started ctu still reads it
  a_window_write_free :
  assert property (ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchWindow |->
                   !window_in_use[ctrl_fetch_cmd.dest]);

  a_start_window_settled :
  assert property (ctrl_eng_start_valid |-> (window_slots(
      ctrl_eng_job.win_base_slot
  ) & window_writing) == '0);

  // a current half is written only once its previous ctu has streamed out
  a_current_write_free :
  assert property (ctrl_fetch_cmd_valid && ctrl_fetch_cmd.kind == FetchCurrent |->
                   !half_busy_q[ctrl_fetch_cmd.dest[2]]);

  a_start_current_settled :
  assert property (ctrl_eng_start_valid |-> half_writes_q[ctrl_eng_job.slot] == '0);

  // at most two ctus in search, started in slot order
  a_start_slot_free :
  assert property (ctrl_eng_start_valid |->
                   done_pending_q[ctrl_eng_job.slot] == '0 &&
                   release_pending_q[ctrl_eng_job.slot] == '0);

  a_start_slot_order :
  assert property (ctrl_eng_start_valid |-> ctrl_eng_job.slot == start_count_q[0]);

  a_start_pulse :
  assert property (ctrl_eng_start_valid |=> !ctrl_eng_start_valid);

  // partition jobs follow their starts in order
  a_part_slot_order :
  assert property (part_accept_fetched |-> ctrl_part_job.slot == part_fetched_count_q[0]);

  a_part_after_start :
  assert property (part_accept_fetched |->
                   part_fetched_count_q < start_count_q + 32'(ctrl_eng_start_valid));

  a_part_matches_start :
  assert property (part_accept_fetched && !ctrl_eng_start_valid |->
                   ctrl_part_job.ctu_x == start_x_q[ctrl_part_job.slot] &&
                   ctrl_part_job.ctu_y == start_y_q[ctrl_part_job.slot]);

  // partition jobs in pop order, one for every descriptor
  a_part_in_pop_order :
  assert property (part_accept |-> popped_count_q != '0 &&
      ctrl_part_job.tag == popped_tag_q[popped_head_q] &&
      ctrl_part_job.bad == popped_bad_q[popped_head_q] &&
      ctrl_part_job.ctu_x == popped_x_q[popped_head_q] &&
      ctrl_part_job.ctu_y == popped_y_q[popped_head_q]);

  // a start goes out with the first offer of its partition job
  a_start_with_part :
  assert property (ctrl_eng_start_valid |-> ctrl_part_job_valid && !ctrl_part_job.bad &&
      ctrl_part_job.slot == ctrl_eng_job.slot && ctrl_part_job.ctu_x == ctrl_eng_job.ctu_x &&
      ctrl_part_job.ctu_y == ctrl_eng_job.ctu_y);

  // nothing is offered while no descriptor is in flight
  a_idle_quiet :
  assert property (ctrl_regs_idle |->
                   !ctrl_fetch_cmd_valid && !ctrl_eng_start_valid && !ctrl_part_job_valid);

  // engines that are not built never pulse
  a_engines_present :
  assert property (((eng_ctrl_win_release_valid | eng_ctrl_done_valid) & ~EnginesPresent) == '0);

  c_two_in_search :
  cover property (done_pending_q[0] != '0 && done_pending_q[1] != '0);

  c_write_while_searching :
  cover property (command_accept && window_in_use != '0);

  // the first stripes of a new row are written while the last ctu of the row before still reads
  c_reload_while_held :
  cover property (command_accept && ctrl_fetch_cmd.kind == FetchWindow && window_in_use != '0 &&
                  release_pending_q[!start_count_q[0]] != '0 &&
                  int'(ctrl_fetch_cmd.row0) !=
                  64 * int'(start_y_q[!start_count_q[0]]) - WinTopMargin);

endmodule

bind alt_me_ctu_ctrl alt_me_ctu_ctrl_sva #(
    .EnginesPresent(EnginesPresent)
) u_alt_me_ctu_ctrl_sva (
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
