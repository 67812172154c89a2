module alt_me_partition_formal
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = 8'b1000_0000
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_valid,
    input logic                        job_bad,
    input logic                        job_read_error,
    input logic                        job_slot,
    input size_mask_t                  job_sizes,
    input me_block_map_t               job_in_picture,
    input me_block_map_t               job_search,
    input logic          [Engines-1:0] fme_part_result_valid,
    input me_pu_result_t [Engines-1:0] fme_part_result,
    input logic          [Engines-1:0] eng_part_done_valid,
    input logic          [Engines-1:0] eng_part_done_slot,
    input logic                        res_ready
);

  localparam int unsigned Slots = 2;
  localparam int unsigned SeqWidth = 4;

  typedef logic [SeqWidth-1:0] seq_t;

  typedef struct packed {
    logic bad;
    logic read_error;
    logic slot;
  } job_info_t;

  // jobs numbered in acceptance order, the number travels in the tag
  logic                           ctrl_part_job_valid;
  me_part_job_t                   ctrl_part_job;
  logic                           part_ctrl_job_ready;
  logic                           res_valid;
  logic         [ResultWidth-1:0] res_data;
  logic                           res_last;
  logic                           part_ctrl_done_valid;
  logic                           part_ctrl_done_bad;
  logic                           part_ctrl_done_slot;
  logic                           part_regs_done_valid;
  logic                           part_regs_done_error;
  seq_t                           job_seq;

  always_comb begin
    ctrl_part_job = '0;
    ctrl_part_job.bad = job_bad;
    ctrl_part_job.read_error = job_read_error;
    ctrl_part_job.slot = job_slot;
    ctrl_part_job.tag = TagWidth'(job_seq);
    ctrl_part_job.sizes = job_sizes;
    ctrl_part_job.in_picture = job_in_picture;
    ctrl_part_job.search = job_search;
  end

  assign ctrl_part_job_valid = job_valid;

  alt_me_partition #(
      .EnginesPresent(EnginesPresent)
  ) u_part (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_part_job_valid  (ctrl_part_job_valid),
      .ctrl_part_job        (ctrl_part_job),
      .part_ctrl_job_ready  (part_ctrl_job_ready),
      .fme_part_result_valid(fme_part_result_valid),
      .fme_part_result      (fme_part_result),
      .eng_part_done_valid  (eng_part_done_valid),
      .eng_part_done_slot   (eng_part_done_slot),
      .res_valid            (res_valid),
      .res_ready            (res_ready),
      .res_data             (res_data),
      .res_last             (res_last),
      .part_ctrl_done_valid (part_ctrl_done_valid),
      .part_ctrl_done_bad   (part_ctrl_done_bad),
      .part_ctrl_done_slot  (part_ctrl_done_slot),
      .part_regs_done_valid (part_regs_done_valid),
      .part_regs_done_error (part_regs_done_error)
  );

  // start in reset, then stay out of it
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    assume (rst_n == !first);
  end

  logic job_accept;
  logic take;
  logic header_take;
  logic in_ctu;
  seq_t header_seq;
  seq_t ctu_seq;
  job_info_t job_info[1<<SeqWidth];
  job_info_t ctu_info;
  logic [Slots-1:0] slot_busy;
  logic [Slots-1:0][Engines-1:0] engine_seen;

  assign job_accept = ctrl_part_job_valid && part_ctrl_job_ready;
  assign take = res_valid && res_ready;
  assign header_take = take && !in_ctu;
  assign ctu_info = job_info[ctu_seq];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_seq <= '0;
      header_seq <= '0;
      ctu_seq <= '0;
      in_ctu <= 1'b0;
    end else begin
      if (job_accept) job_seq <= job_seq + 1'b1;
      if (header_take) begin
        header_seq <= header_seq + 1'b1;
        ctu_seq <= header_seq;
      end
      if (take) in_ctu <= !res_last;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept)
      job_info[job_seq] <= '{bad: job_bad, read_error: job_read_error, slot: job_slot};
  end

  // the controller offers a fetched ctu only while its slot is free, engines report a ctu done
  // once, and only present engines write results
  logic done_fetched;

  assign done_fetched = part_ctrl_done_valid && !part_ctrl_done_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy   <= '0;
      engine_seen <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (done_fetched && part_ctrl_done_slot == 1'(slot)) begin
          slot_busy[slot]   <= 1'b0;
          engine_seen[slot] <= '0;
        end
        if (job_accept && !job_bad && job_slot == 1'(slot)) slot_busy[slot] <= 1'b1;
        for (int engine = 0; engine < Engines; engine++) begin
          if (eng_part_done_valid[engine] && eng_part_done_slot[engine] == 1'(slot)) begin
            engine_seen[slot][engine] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (job_valid && !job_bad) begin
      assume (!slot_busy[job_slot]);
      assume ((job_search & ~job_in_picture) == '0);
    end
    for (int engine = 0; engine < Engines; engine++) begin
      if (eng_part_done_valid[engine]) begin
        assume (EnginesPresent[engine] && !engine_seen[eng_part_done_slot[engine]][engine]);
      end
      if (fme_part_result_valid[engine]) assume (EnginesPresent[engine]);
    end
  end

  // stream as taken, with the job of the beat on offer
  job_info_t beat_info;

  assign beat_info = in_ctu ? ctu_info : job_info[header_seq];

  logic                   held_valid;
  logic [ResultWidth-1:0] held_data;
  logic                   held_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= res_valid && !res_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_data <= res_data;
    held_last <= res_last;
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // a stalled beat holds
      a_beat_held :
      assert (!held_valid || (res_valid && res_data == held_data && res_last == held_last));

      // one header per job in job order, then the records of that job
      a_header_first :
      assert (!header_take || (res_data[127] && res_data[TagWidth-1:0] == TagWidth'(header_seq)));
      a_header_has_job : assert (!header_take || header_seq != job_seq);
      a_header_flags :
      assert (!header_take ||
          (res_data[32] == job_info[header_seq].bad &&
           res_data[33] == job_info[header_seq].read_error &&
           (!res_data[32] || (res_last && res_data[47:40] == '0))));
      a_record_in_ctu : assert (!(take && in_ctu) || !res_data[127]);

      // a done pulse on the last beat of every ctu, naming its slot
      a_done_on_last :
      assert (part_ctrl_done_valid == (take && res_last) &&
          part_regs_done_valid == part_ctrl_done_valid);
      a_done_fields :
      assert (!part_ctrl_done_valid || (part_ctrl_done_bad == beat_info.bad &&
          (beat_info.bad || part_ctrl_done_slot == beat_info.slot) &&
          part_regs_done_error == (beat_info.bad || beat_info.read_error)));

      // a fetched ctu is merged only once every present engine reported it done
      a_merge_after_engines :
      assert (!(header_take && !res_data[32]) ||
          (engine_seen[job_info[header_seq].slot] & EnginesPresent) == EnginesPresent);

      // no beat is pushed into a full output queue
      a_no_beat_lost : assert (!u_part.out_push || u_part.u_out_queue.in_ready);
    end
  end

  // reachability of a bad job streamed out behind a stall, all in one trace
  logic seen_stall;
  logic seen_bad_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_stall <= 1'b0;
      seen_bad_done <= 1'b0;
    end else begin
      if (res_valid && !res_ready) seen_stall <= 1'b1;
      if (part_ctrl_done_valid && part_ctrl_done_bad && seen_stall) seen_bad_done <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_cases : cover (seen_bad_done && job_valid && !job_bad && part_ctrl_job_ready);
    end
  end

  // internal state, for the induction
  localparam int unsigned OutDepth = 4;
  localparam int unsigned JobDepth = PartJobDepth;

  typedef enum logic [2:0] {
    StateIdle,
    StateMerge,
    StateFlush,
    StateHeader,
    StateRecords
  } state_e;

  typedef struct packed {
    logic [ResultWidth-1:0] beat;
    logic last;
    logic bad;
    logic error;
    logic slot;
  } out_entry_t;

  out_entry_t out_entry[OutDepth];
  me_part_job_t queued_job[JobDepth];
  logic [2:0] out_count;
  logic [2:0] job_count;
  state_e state;
  logic merging;
  logic streaming;

  assign out_count = u_part.u_out_queue.count;
  assign job_count = u_part.u_job_queue.count;
  assign state = state_e'(u_part.state);
  assign merging = state == StateMerge || state == StateFlush || state == StateHeader;
  assign streaming = state == StateRecords || u_part.record_valid_e1;

  always_comb begin
    for (int entry = 0; entry < OutDepth; entry++) begin
      out_entry[entry] = u_part.u_out_queue.storage[2'(u_part.u_out_queue.read_pointer+2'(entry))];
    end
    for (int entry = 0; entry < JobDepth; entry++) begin
      queued_job[entry] = u_part.u_job_queue.storage[2'(u_part.u_job_queue.read_pointer+2'(entry))];
    end
  end

  // walk of the beats not yet taken, from the stream position through the output queue
  logic walk_ok;
  logic walk_last;
  seq_t walk_seq;
  seq_t walk_ctu;
  logic [OutDepth-1:0] header_fetched;
  logic [OutDepth-1:0] header_slot;

  always_comb begin
    me_result_header_t header;
    job_info_t info;
    walk_ok = 1'b1;
    walk_last = !in_ctu;
    walk_seq = header_seq;
    walk_ctu = ctu_seq;
    header_fetched = '0;
    header_slot = '0;
    for (int entry = 0; entry < OutDepth; entry++) begin
      if (3'(entry) < out_count) begin
        header = out_entry[entry].beat;
        if (walk_last) begin
          info = job_info[walk_seq];
          walk_ok &= header.is_header && header.tag == TagWidth'(walk_seq) &&
              header.bad_descriptor == info.bad && header.read_error == info.read_error &&
              out_entry[entry].bad == info.bad && out_entry[entry].error == info.read_error &&
              (info.bad || out_entry[entry].slot == info.slot) &&
              out_entry[entry].last == (header.pu_count == '0) &&
              (!info.bad || header.pu_count == '0);
          header_fetched[entry] = !info.bad;
          header_slot[entry] = info.slot;
          walk_ctu = walk_seq;
          walk_seq = walk_seq + 1'b1;
        end else begin
          info = job_info[walk_ctu];
          walk_ok &= !header.is_header && !out_entry[entry].bad && !info.bad &&
              out_entry[entry].error == info.read_error && out_entry[entry].slot == info.slot;
        end
        walk_last = out_entry[entry].last;
      end
    end
  end

  // fetched ctus per slot, merged ones count as consumed
  logic [Slots-1:0] consumed;
  logic [Slots-1:0][3:0] busy_count;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_count
    logic [3:0] merged;
    logic [3:0] queued;

    always_comb begin
      merged = 4'(in_ctu && !ctu_info.bad && ctu_info.slot == 1'(slot)) +
          4'(merging && !u_part.job.bad && u_part.job.slot == 1'(slot));
      for (int entry = 0; entry < OutDepth; entry++) begin
        merged = merged + 4'(header_fetched[entry] && header_slot[entry] == 1'(slot));
      end
      queued = '0;
      for (int entry = 0; entry < JobDepth; entry++) begin
        queued = queued + 4'(3'(entry) < job_count && !queued_job[entry].bad &&
                             queued_job[entry].slot == 1'(slot));
      end
    end

    assign consumed[slot]   = merged != '0;
    assign busy_count[slot] = merged + queued;
  end

  // where the producer stands against the end of the walk
  seq_t queue_seq;

  assign queue_seq = walk_seq + seq_t'(merging);

  always_comb begin
    if (rst_n) begin
      a_state : assert (u_part.state <= 3'(StateRecords));
      a_out_pointers :
      assert (out_count <= 3'(OutDepth) &&
          u_part.u_out_queue.write_pointer == 2'(u_part.u_out_queue.read_pointer + 2'(out_count)));
      a_job_pointers :
      assert (job_count <= 3'(JobDepth) &&
          u_part.u_job_queue.write_pointer == 2'(u_part.u_job_queue.read_pointer + 2'(job_count)));
      a_out_room : assert (4'(out_count) + 4'(u_part.record_valid_e1) <= 4'(OutDepth));
      a_walk : assert (walk_ok);
      a_ctu_seq : assert (!in_ctu || (ctu_seq == header_seq - 1'b1 && !ctu_info.bad));
      a_producer :
      assert (
          (merging && walk_last && !u_part.record_valid_e1 && !u_part.job.bad &&
           u_part.job.tag == TagWidth'(walk_seq) && u_part.job.slot == job_info[walk_seq].slot &&
           u_part.job.read_error == job_info[walk_seq].read_error && !job_info[walk_seq].bad) ||
          (state == StateRecords && !walk_last && u_part.job.tag == TagWidth'(walk_ctu) &&
           (!u_part.record_valid_e1 || !u_part.record_last_e1)) ||
          (state == StateIdle && u_part.record_valid_e1 && u_part.record_last_e1 && !walk_last &&
           u_part.job.tag == TagWidth'(walk_ctu)) ||
          (state == StateIdle && !u_part.record_valid_e1 && walk_last));
      a_streaming_job :
      assert (!streaming || (!u_part.job.bad && !job_info[walk_ctu].bad &&
          u_part.job.slot == job_info[walk_ctu].slot &&
          u_part.job.read_error == job_info[walk_ctu].read_error));
      a_job_count :
      assert (job_seq == queue_seq + seq_t'(job_count) &&
          5'(out_count) + 5'(job_count) + 5'(merging) + 5'(in_ctu) <= 5'd14);
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        a_slot_busy : assert (busy_count[slot] == 4'(slot_busy[slot]));
        a_done_seen :
        assert ((u_part.done_seen[slot] & ~EnginesPresent) == '0 && (consumed[slot] ?
            u_part.done_seen[slot] == '0 && (engine_seen[slot] & EnginesPresent) == EnginesPresent :
            u_part.done_seen[slot] == (engine_seen[slot] & EnginesPresent)));
      end
    end
  end

  for (genvar entry = 0; entry < JobDepth; entry++) begin : g_job
    seq_t entry_seq;
    job_info_t info;

    assign entry_seq = queue_seq + seq_t'(entry);
    assign info = job_info[entry_seq];

    always_comb begin
      if (rst_n && 3'(entry) < job_count) begin
        a_queued_job :
        assert (queued_job[entry].tag == TagWidth'(entry_seq) && queued_job[entry].bad == info.bad &&
            queued_job[entry].read_error == info.read_error &&
            queued_job[entry].slot == info.slot);
      end
    end
  end

endmodule
