module alt_me_partition_sva
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = 8'b0011_0000
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ctrl_part_job_valid,
    input me_part_job_t                                 ctrl_part_job,
    input logic                                         part_ctrl_job_ready,
    input logic          [    Engines-1:0]              fme_part_result_valid,
    input me_pu_result_t [    Engines-1:0]              fme_part_result,
    input logic          [    Engines-1:0]              eng_part_done_valid,
    input logic          [    Engines-1:0]              eng_part_done_slot,
    input logic                                         res_valid,
    input logic                                         res_ready,
    input logic          [ResultWidth-1:0]              res_data,
    input logic                                         res_last,
    input logic                                         part_ctrl_done_valid,
    input logic                                         part_ctrl_done_bad,
    input logic                                         part_ctrl_done_slot,
    input logic                                         part_regs_done_valid,
    input logic                                         part_regs_done_error,
    // internal state
    input logic          [            1:0][Engines-1:0] done_seen,
    input logic                                         table_read_valid,
    input pu_size_e                                     table_read_size,
    input logic          [            5:0]              table_read_index,
    input me_part_job_t                                 job,
    input logic                                         record_issue,
    input logic          [           63:0]              record_pending,
    input logic                                         out_push,
    input logic                                         out_room
);

  localparam int unsigned PendingWidth = 8;
  localparam int unsigned JobsTracked = 16;
  localparam int unsigned JobWidth = $clog2(JobsTracked);

  function automatic logic map_bit(input me_block_map_t map, input pu_size_e size,
                                   input logic [5:0] index);
    case (size)
      Size8:   return map.map8[index];
      Size16:  return map.map16[index[3:0]];
      Size32:  return map.map32[index[1:0]];
      default: return map.map64;
    endcase
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // stream position, taken from the beats
  logic take;
  logic in_ctu;
  logic [7:0] records_left;
  logic ctu_bad;
  logic ctu_error;
  logic [PendingWidth-1:0] jobs_without_header;
  logic job_accept;
  logic header_take;
  logic beat_bad;
  logic beat_error;

  assign take = res_valid && res_ready;
  assign job_accept = ctrl_part_job_valid && part_ctrl_job_ready;
  assign header_take = take && !in_ctu;
  assign beat_bad = in_ctu ? ctu_bad : res_data[32];
  assign beat_error = in_ctu ? ctu_error : res_data[32] || res_data[33];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ctu <= 1'b0;
      records_left <= '0;
      ctu_bad <= 1'b0;
      ctu_error <= 1'b0;
    end else if (take) begin
      in_ctu <= !res_last;
      records_left <= in_ctu ? records_left - 1'b1 : res_data[47:40];
      if (!in_ctu) begin
        ctu_bad   <= res_data[32];
        ctu_error <= res_data[32] || res_data[33];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_without_header <= '0;
    end else if (job_accept != header_take) begin
      jobs_without_header <= job_accept ? jobs_without_header + 1'b1 : jobs_without_header - 1'b1;
    end
  end

  // accepted jobs in order, each owed one header
  logic [TagWidth-1:0] job_tag_q[JobsTracked];
  logic job_bad_q[JobsTracked];
  logic job_error_q[JobsTracked];
  logic job_slot_q[JobsTracked];
  logic [JobWidth-1:0] job_head_q;
  logic [JobWidth-1:0] job_tail_q;
  logic ctu_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_head_q <= '0;
      job_tail_q <= '0;
    end else begin
      if (job_accept) job_tail_q <= job_tail_q + 1'b1;
      if (header_take) job_head_q <= job_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_tag_q[job_tail_q]   <= ctrl_part_job.tag;
      job_bad_q[job_tail_q]   <= ctrl_part_job.bad;
      job_error_q[job_tail_q] <= ctrl_part_job.read_error;
      job_slot_q[job_tail_q]  <= ctrl_part_job.slot;
    end
    if (header_take) ctu_slot <= job_slot_q[job_head_q];
  end

  // engines that reported a ctu done since its slot last streamed out
  logic [1:0][Engines-1:0] engine_done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_done_seen <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (part_ctrl_done_valid && !part_ctrl_done_bad && part_ctrl_done_slot == 1'(slot)) begin
          engine_done_seen[slot] <= '0;
        end
        for (int engine = 0; engine < Engines; engine++) begin
          if (eng_part_done_valid[engine] && eng_part_done_slot[engine] == 1'(slot)) begin
            engine_done_seen[slot][engine] <= 1'b1;
          end
        end
      end
    end
  end

  // results written since their slot was last freed
  me_block_map_t [1:0] table_written;
  me_block_map_t [1:0] table_written_next;

  always_comb begin
    logic       slot;
    logic [5:0] index;
    table_written_next = table_written;
    if (part_ctrl_done_valid && !part_ctrl_done_bad) table_written_next[part_ctrl_done_slot] = '0;
    for (int engine = 0; engine < Engines; engine++) begin
      slot  = fme_part_result[engine].slot;
      index = fme_part_result[engine].pu_index;
      if (fme_part_result_valid[engine]) begin
        case (fme_part_result[engine].size)
          Size8:   table_written_next[slot].map8[index] = 1'b1;
          Size16:  table_written_next[slot].map16[index[3:0]] = 1'b1;
          Size32:  table_written_next[slot].map32[index[1:0]] = 1'b1;
          default: table_written_next[slot].map64 = 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_written <= '0;
    end else begin
      table_written <= table_written_next;
    end
  end

  // result stream handshake
  a_res_held_until_taken :
  assert property (res_valid && !res_ready |=> res_valid && $stable(res_data) && $stable(res_last));

  a_res_known :
  assert property (res_valid |-> !$isunknown({res_data, res_last}));

  a_last_low_when_idle :
  assert property (!res_valid |-> !res_last);

  logic reset_armed;

  alt_reset_armed u_reset_armed (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(reset_armed)
  );

  a_res_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) reset_armed && !rst_n |-> !res_valid);

  // one header per job, then its records
  a_header_has_job :
  assert property (header_take |-> jobs_without_header != '0);

  a_first_beat_is_header :
  assert property (header_take |-> res_data[127]);

  a_header_reserved_zero :
  assert property (header_take |-> res_data[126:64] == '0 && res_data[39:34] == '0);

  a_header_last_when_empty :
  assert property (header_take |-> res_last == (res_data[47:40] == '0));

  a_bad_header_alone :
  assert property (header_take && res_data[32] |-> res_data[47:40] == '0);

  a_header_in_job_order :
  assert property (header_take |-> res_data[15:0] == job_tag_q[job_head_q] &&
      res_data[32] == job_bad_q[job_head_q] && res_data[33] == job_error_q[job_head_q]);

  a_merge_after_engines :
  assert property (header_take && !res_data[32] |->
                   (engine_done_seen[job_slot_q[job_head_q]] & EnginesPresent) == EnginesPresent);

  a_record_follows_header :
  assert property (take && in_ctu |-> !res_data[127] && res_data[126:76] == '0);

  a_record_count :
  assert property (take && in_ctu |-> res_last == (records_left == 8'd1));

  // completion pulses
  a_done_on_last_beat :
  assert property (part_ctrl_done_valid == (take && res_last));

  a_done_slot :
  assert property (part_ctrl_done_valid && !part_ctrl_done_bad |->
                   part_ctrl_done_slot == (in_ctu ? ctu_slot : job_slot_q[job_head_q]));

  // a beat is never pushed into a full output queue
  a_no_beat_lost :
  assert property (out_push |-> out_room);

  a_regs_done_with_ctrl :
  assert property (part_regs_done_valid == part_ctrl_done_valid);

  a_done_bad_flag :
  assert property (part_ctrl_done_valid |-> part_ctrl_done_bad == beat_bad);

  a_done_error_flag :
  assert property (part_regs_done_valid |-> part_regs_done_error == beat_error);

  // job queue
  a_job_held_until_taken :
  assert property (ctrl_part_job_valid && !part_ctrl_job_ready |=> ctrl_part_job_valid && $stable(
      ctrl_part_job
  ));

  a_job_search_in_picture :
  assert property (ctrl_part_job_valid && !ctrl_part_job.bad |->
                   (ctrl_part_job.search & ~ctrl_part_job.in_picture) == '0);

  // the queue, the ctu in merge and the headers waiting at the output
  a_jobs_bounded :
  assert property (jobs_without_header <= PendingWidth'(PartJobDepth + 5));

  // engines
  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    localparam pu_size_e Size = pu_size_e'(engine_size_code(engine));

    a_done_from_present_engine :
    assert property (eng_part_done_valid[engine] |-> EnginesPresent[engine]);

    a_done_once_per_ctu :
    assert property (eng_part_done_valid[engine] |->
                     !done_seen[eng_part_done_slot[engine]][engine]);

    a_result_from_present_engine :
    assert property (fme_part_result_valid[engine] |-> EnginesPresent[engine]);

    a_result_size :
    assert property (fme_part_result_valid[engine] |-> fme_part_result[engine].size == Size);

    a_result_index :
    assert property (fme_part_result_valid[engine] |->
                     int'(fme_part_result[engine].pu_index) < (1 << (2 * (3 - int'(Size)))));

    a_result_written_once :
    assert property (fme_part_result_valid[engine] |-> !map_bit(
        table_written[fme_part_result[engine].slot], Size, fme_part_result[engine].pu_index
    ));
  end

  // merge and records read only results that were written
  a_merge_reads_written :
  assert property (table_read_valid && !record_issue && map_bit(
      job.search, table_read_size, table_read_index
  ) |-> map_bit(
      table_written[job.slot], table_read_size, table_read_index
  ));

  a_record_reads_written :
  assert property (record_issue |-> map_bit(
      table_written[job.slot], table_read_size, table_read_index
  ));

  a_record_pending :
  assert property (record_issue |-> record_pending != '0);

  c_bad_header :
  cover property (header_take && res_data[32]);

  c_backpressure :
  cover property (res_valid && !res_ready);

  c_full_job_queue :
  cover property (ctrl_part_job_valid && !part_ctrl_job_ready);

endmodule

bind alt_me_partition alt_me_partition_sva #(
    .EnginesPresent(EnginesPresent)
) u_partition_sva (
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
    .part_regs_done_error (part_regs_done_error),
    .done_seen            (done_seen),
    .table_read_valid     (table_read_valid),
    .table_read_size      (table_read_size),
    .table_read_index     (table_read_index),
    .job                  (job),
    .record_issue         (record_issue),
    .record_pending       (record_pending),
    .out_push             (out_push),
    .out_room             (out_ready_unused)
);
