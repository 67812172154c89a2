module miter
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = 8'h30
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   regs_ctrl_desc_valid,
    input me_desc_t               regs_ctrl_desc,
    input logic                   regs_ctrl_stop,
    input logic                   fetch_ctrl_cmd_ready,
    input logic                   fetch_ctrl_done_valid,
    input logic                   fetch_ctrl_done_error,
    input logic     [Engines-1:0] eng_ctrl_win_release_valid,
    input logic     [Engines-1:0] eng_ctrl_win_release_slot,
    input logic     [Engines-1:0] eng_ctrl_done_valid,
    input logic     [Engines-1:0] eng_ctrl_done_slot,
    input logic                   part_ctrl_job_ready,
    input logic                   part_ctrl_done_valid,
    input logic                   part_ctrl_done_bad,
    input logic                   part_ctrl_done_slot
);

  typedef struct packed {
    logic          desc_ready;
    logic          idle;
    logic          fetch_cmd_valid;
    me_fetch_cmd_t fetch_cmd;
    logic          eng_start_valid;
    me_ctu_job_t   eng_job;
    logic          part_job_valid;
    me_part_job_t  part_job;
  } ctrl_outputs_t;

  ctrl_outputs_t original;
  ctrl_outputs_t mutant;

  alt_me_ctu_ctrl #(
      .EnginesPresent(EnginesPresent)
  ) u_original (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_ctrl_desc_valid      (regs_ctrl_desc_valid),
      .regs_ctrl_desc            (regs_ctrl_desc),
      .ctrl_regs_desc_ready      (original.desc_ready),
      .regs_ctrl_stop            (regs_ctrl_stop),
      .ctrl_regs_idle            (original.idle),
      .ctrl_fetch_cmd_valid      (original.fetch_cmd_valid),
      .ctrl_fetch_cmd            (original.fetch_cmd),
      .fetch_ctrl_cmd_ready      (fetch_ctrl_cmd_ready),
      .fetch_ctrl_done_valid     (fetch_ctrl_done_valid),
      .fetch_ctrl_done_error     (fetch_ctrl_done_error),
      .ctrl_eng_start_valid      (original.eng_start_valid),
      .ctrl_eng_job              (original.eng_job),
      .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid),
      .eng_ctrl_win_release_slot (eng_ctrl_win_release_slot),
      .eng_ctrl_done_valid       (eng_ctrl_done_valid),
      .eng_ctrl_done_slot        (eng_ctrl_done_slot),
      .ctrl_part_job_valid       (original.part_job_valid),
      .ctrl_part_job             (original.part_job),
      .part_ctrl_job_ready       (part_ctrl_job_ready),
      .part_ctrl_done_valid      (part_ctrl_done_valid),
      .part_ctrl_done_bad        (part_ctrl_done_bad),
      .part_ctrl_done_slot       (part_ctrl_done_slot)
  );

  alt_me_ctu_ctrl_mutant #(
      .EnginesPresent(EnginesPresent)
  ) u_mutant (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_ctrl_desc_valid      (regs_ctrl_desc_valid),
      .regs_ctrl_desc            (regs_ctrl_desc),
      .ctrl_regs_desc_ready      (mutant.desc_ready),
      .regs_ctrl_stop            (regs_ctrl_stop),
      .ctrl_regs_idle            (mutant.idle),
      .ctrl_fetch_cmd_valid      (mutant.fetch_cmd_valid),
      .ctrl_fetch_cmd            (mutant.fetch_cmd),
      .fetch_ctrl_cmd_ready      (fetch_ctrl_cmd_ready),
      .fetch_ctrl_done_valid     (fetch_ctrl_done_valid),
      .fetch_ctrl_done_error     (fetch_ctrl_done_error),
      .ctrl_eng_start_valid      (mutant.eng_start_valid),
      .ctrl_eng_job              (mutant.eng_job),
      .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid),
      .eng_ctrl_win_release_slot (eng_ctrl_win_release_slot),
      .eng_ctrl_done_valid       (eng_ctrl_done_valid),
      .eng_ctrl_done_slot        (eng_ctrl_done_slot),
      .ctrl_part_job_valid       (mutant.part_job_valid),
      .ctrl_part_job             (mutant.part_job),
      .part_ctrl_job_ready       (part_ctrl_job_ready),
      .part_ctrl_done_valid      (part_ctrl_done_valid),
      .part_ctrl_done_bad        (part_ctrl_done_bad),
      .part_ctrl_done_slot       (part_ctrl_done_slot)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The flops without reset power up with the same values in both copies. Any start state of
  // the original is then matched by the same state of the mutant.
  always_comb begin
    if (!started_q) begin
      assume (u_original.desc_p1_q == u_mutant.desc_p1_q);
      assume (u_original.desc_p2_q == u_mutant.desc_p2_q);
      assume (u_original.desc_p3_q == u_mutant.desc_p3_q);
      assume (u_original.plan_p3_q == u_mutant.plan_p3_q);
      assume (u_original.ctrl_fetch_cmd == u_mutant.ctrl_fetch_cmd);
      assume (u_original.slot_job_q == u_mutant.slot_job_q);
      assume (u_original.part_job_q == u_mutant.part_job_q);
      assume (u_original.eng_job_q == u_mutant.eng_job_q);
      assume (u_original.u_maps.columns_p2 == u_mutant.u_maps.columns_p2);
      assume (u_original.u_maps.rows_p2 == u_mutant.u_maps.rows_p2);
      assume (u_original.u_maps.sizes_p2 == u_mutant.u_maps.sizes_p2);
      assume (u_original.u_maps.maps_ctrl_inside_p3 == u_mutant.u_maps.maps_ctrl_inside_p3);
      assume (u_original.u_maps.maps_ctrl_search_p3 == u_mutant.u_maps.maps_ctrl_search_p3);
      assume (u_original.u_fetch_track.storage == u_mutant.u_fetch_track.storage);
      assume (u_original.u_order.storage == u_mutant.u_order.storage);
    end
  end

  // outputs, each payload only with its valid
  always_comb begin
    assert (original.desc_ready == mutant.desc_ready);
    assert (original.idle == mutant.idle);
    assert (original.fetch_cmd_valid == mutant.fetch_cmd_valid);
    assert (original.eng_start_valid == mutant.eng_start_valid);
    assert (original.part_job_valid == mutant.part_job_valid);
    if (original.fetch_cmd_valid) assert (original.fetch_cmd == mutant.fetch_cmd);
    if (original.eng_start_valid) assert (original.eng_job == mutant.eng_job);
    if (original.part_job_valid) assert (original.part_job == mutant.part_job);
  end

  // every other flop agrees, and the stripe does once a fetch has begun
  always_comb begin
    assert (u_original.valid_p1_q == u_mutant.valid_p1_q);
    assert (u_original.valid_p2_q == u_mutant.valid_p2_q);
    assert (u_original.valid_p3_q == u_mutant.valid_p3_q);
    assert (u_original.desc_p1_q == u_mutant.desc_p1_q);
    assert (u_original.desc_p2_q == u_mutant.desc_p2_q);
    assert (u_original.desc_p3_q == u_mutant.desc_p3_q);
    assert (u_original.record_q == u_mutant.record_q);
    assert (u_original.plan_p3_q == u_mutant.plan_p3_q);
    assert (u_original.issue_state_q == u_mutant.issue_state_q);
    assert (u_original.slot_next_q == u_mutant.slot_next_q);
    assert (u_original.issue_slot_q == u_mutant.issue_slot_q);
    assert (u_original.issue_dest_q == u_mutant.issue_dest_q);
    assert (u_original.issue_left_q == u_mutant.issue_left_q);
    assert (u_original.issue_column_q == u_mutant.issue_column_q);
    assert (u_original.ctrl_fetch_cmd_valid == u_mutant.ctrl_fetch_cmd_valid);
    assert (u_original.ctrl_fetch_cmd == u_mutant.ctrl_fetch_cmd);
    assert (u_original.poison_win_q == u_mutant.poison_win_q);
    assert (u_original.poison_cur_q == u_mutant.poison_cur_q);
    assert (u_original.slot_busy_q == u_mutant.slot_busy_q);
    assert (u_original.slot_fetched_q == u_mutant.slot_fetched_q);
    assert (u_original.slot_read_error_q == u_mutant.slot_read_error_q);
    assert (u_original.slot_started_q == u_mutant.slot_started_q);
    assert (u_original.win_pending_q == u_mutant.win_pending_q);
    assert (u_original.done_pending_q == u_mutant.done_pending_q);
    assert (u_original.slot_job_q == u_mutant.slot_job_q);
    assert (u_original.part_valid_q == u_mutant.part_valid_q);
    assert (u_original.part_job_q == u_mutant.part_job_q);
    assert (u_original.start_q == u_mutant.start_q);
    assert (u_original.eng_job_q == u_mutant.eng_job_q);
    assert (u_original.inflight_q == u_mutant.inflight_q);
    assert (u_original.u_maps.columns_p2 == u_mutant.u_maps.columns_p2);
    assert (u_original.u_maps.rows_p2 == u_mutant.u_maps.rows_p2);
    assert (u_original.u_maps.sizes_p2 == u_mutant.u_maps.sizes_p2);
    assert (u_original.u_maps.maps_ctrl_inside_p3 == u_mutant.u_maps.maps_ctrl_inside_p3);
    assert (u_original.u_maps.maps_ctrl_search_p3 == u_mutant.u_maps.maps_ctrl_search_p3);
    assert (u_original.u_fetch_track.storage == u_mutant.u_fetch_track.storage);
    assert (u_original.u_fetch_track.write_pointer == u_mutant.u_fetch_track.write_pointer);
    assert (u_original.u_fetch_track.read_pointer == u_mutant.u_fetch_track.read_pointer);
    assert (u_original.u_fetch_track.count == u_mutant.u_fetch_track.count);
    assert (u_original.u_order.storage == u_mutant.u_order.storage);
    assert (u_original.u_order.write_pointer == u_mutant.u_order.write_pointer);
    assert (u_original.u_order.read_pointer == u_mutant.u_order.read_pointer);
    assert (u_original.u_order.count == u_mutant.u_order.count);
    if (u_original.issue_state_q != 2'd0) begin
      assert (u_original.issue_stripe_q == u_mutant.issue_stripe_q);
    end
  end

  // window commands are issued, the first one from the loaded stripe
  always_comb begin
    cover (started_q && original.fetch_cmd_valid && original.fetch_cmd.kind == FetchWindow);
  end

endmodule
