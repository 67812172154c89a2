module alt_me_interp_sva
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter int unsigned N = 16,
    localparam int unsigned Rows = N + 8,
    localparam int unsigned RowWidth = $clog2(Rows),
    localparam int unsigned CountWidth = $clog2(Rows + 1),
    localparam int unsigned Banks = fme_buffer_banks(N)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  interp_busy,
    input logic                  eng_fme_job_valid,
    input logic                  fme_eng_job_ready,
    input logic                  eng_fme_block_valid,
    input logic [           2:0] eng_fme_block_beat,
    input logic                  interp_cost_job_valid,
    input logic                  interp_cost_row_valid,
    input logic [           5:0] interp_cost_row_index,
    input logic                  stream_issue,
    input logic                  stream_fill,
    input logic [  RowWidth-1:0] stream_read_row,
    input logic [CountWidth-1:0] horz_written_q
);

  localparam int unsigned Beats = (Rows + WinBanks - 1) / WinBanks;

  logic [3:0] beats_q;
  logic [3:0] beats_next;
  logic job_seen_q;
  logic [3:0] beat_now;

  // beats of the newest job, a beat in the job's own cycle belongs to it
  assign beat_now   = {3'b000, eng_fme_block_valid};
  assign beats_next = eng_fme_job_valid ? beat_now : beats_q + beat_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      job_seen_q <= 1'b0;
    end else begin
      beats_q <= beats_next;
      if (eng_fme_job_valid) job_seen_q <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // engine handshake
  a_job_only_while_ready :
  assert property (eng_fme_job_valid |-> fme_eng_job_ready);

  a_beats_complete_before_next_job :
  assert property (eng_fme_job_valid && job_seen_q |-> beats_q == 4'(Beats));

  a_beat_belongs_to_a_job :
  assert property (eng_fme_block_valid |-> eng_fme_job_valid || (job_seen_q && beats_q < 4'(Beats)));

  a_beat_in_range :
  assert property (eng_fme_block_valid |-> eng_fme_block_beat < 3'(Beats));

  logic reset_armed;

  alt_reset_armed u_reset_armed (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(reset_armed)
  );

  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) reset_armed && !rst_n |-> !fme_eng_job_ready);

  // work in hand keeps the cluster clock running
  a_busy_after_job :
  assert property (eng_fme_job_valid |=> interp_busy);

  a_job_forwarded :
  assert property (eng_fme_job_valid |=> interp_cost_job_valid);

  a_row_in_range :
  assert property (interp_cost_row_valid |-> 7'(interp_cost_row_index) < 7'(N));

  // the vertical stream never reads an intermediate row before it is written, and a fill reads
  // one row from every bank
  a_stream_behind_horizontal :
  assert property (stream_issue |->
      horz_written_q == CountWidth'(Rows) ||
      32'(horz_written_q) >= 32'(stream_read_row) + (stream_fill ? Banks : 1));

  a_stream_within_buffer :
  assert property (stream_issue |-> 32'(stream_read_row) + (stream_fill ? Banks : 1) <= Rows);

  c_job_with_beat :
  cover property (eng_fme_job_valid && eng_fme_block_valid);

  c_back_to_back :
  cover property (eng_fme_job_valid ##[1:20] eng_fme_job_valid);

endmodule

module alt_me_fme_cost_sva
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter  int unsigned N          = 16,
    parameter  int unsigned Lanes      = FracSteps,
    localparam int unsigned PuRowWidth = $clog2(N)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       fme_busy,
    input logic       interp_cost_job_valid,
    input logic       cost_interp_job_ready,
    input logic       interp_cost_row_valid,
    input logic       interp_cost_row_parity,
    input logic [5:0] interp_cost_row_index,
    input logic       fme_part_result_valid,
    input logic       fme_part_result_slot,
    input logic       fme_eng_done_valid,
    input logic       fme_eng_done_slot,
    input logic [1:0] outstanding_q,
    input logic       interp_cost_job_parity,
    input logic       cur_arrival_valid,
    input logic       cur_arrival_parity,
    input logic       pass_valid_s2,
    input logic       select_finishing,
    input logic       prefetch_active_q
);

  // The interpolator forwards a job one cycle after the engine's pulse. A build with fewer lanes
  // takes each pass once a lane group, so its bound is the budget times the groups.
  localparam int unsigned Budget = fme_lane_groups(Lanes) * fme_budget(N) - 1;

  logic [31:0] cycle_q;
  logic [1:0][31:0] stamp_q;
  logic [1:0] pending_q;
  logic [31:0] oldest;
  logic [1:0][PuRowWidth:0] prefetched_q;

  // current rows in the half of each parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetched_q <= '0;
    end else begin
      if (interp_cost_job_valid) prefetched_q[interp_cost_job_parity] <= '0;
      if (cur_arrival_valid) begin
        prefetched_q[cur_arrival_parity] <= prefetched_q[cur_arrival_parity] + 1'b1;
      end
    end
  end

  // intake times of the pus held, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= '0;
      pending_q <= '0;
      stamp_q   <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      case ({
        interp_cost_job_valid, fme_part_result_valid
      })
        2'b10: begin
          if (!pending_q[0]) stamp_q[0] <= cycle_q;
          else stamp_q[1] <= cycle_q;
          pending_q <= {pending_q[0], 1'b1};
        end
        2'b01: begin
          stamp_q[0] <= stamp_q[1];
          pending_q  <= {1'b0, pending_q[1]};
        end
        2'b11: begin
          if (pending_q[1]) begin
            stamp_q[0] <= stamp_q[1];
            stamp_q[1] <= cycle_q;
          end else begin
            stamp_q[0] <= cycle_q;
          end
        end
        default: ;
      endcase
    end
  end

  assign oldest = cycle_q - stamp_q[0];

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // every pu gets one result and one done within the budget
  a_result_for_a_job :
  assert property (fme_part_result_valid |-> pending_q[0]);

  a_result_within_budget :
  assert property (fme_part_result_valid |-> oldest <= Budget);

  a_no_pu_left_behind :
  assert property (pending_q[0] |-> oldest <= Budget);

  a_done_with_result :
  assert property (fme_eng_done_valid == fme_part_result_valid);

  a_done_slot :
  assert property (fme_eng_done_valid |-> fme_eng_done_slot == fme_part_result_slot);

  a_outstanding_bounded :
  assert property (outstanding_q <= 2'd2);

  a_no_intake_when_full :
  assert property (interp_cost_job_valid |-> cost_interp_job_ready);

  a_busy_while_holding :
  assert property (pending_q[0] |-> fme_busy);

  // hazards the pipeline timing rules out
  a_one_prefetch_at_a_time :
  assert property (interp_cost_job_valid |-> !prefetch_active_q);

  a_current_row_prefetched :
  assert property (interp_cost_row_valid |->
      32'(prefetched_q[interp_cost_row_parity]) > 32'(interp_cost_row_index));

  a_table_free_when_written :
  assert property (pass_valid_s2 |-> !select_finishing);

  c_two_held :
  cover property (outstanding_q == 2'd2);

endmodule

module alt_me_fme_lane_sva (
    input logic clk,
    input logic rst_n,
    input logic sad_last,
    input logic satd_last
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_one_metric_at_a_time :
  assert property (!(sad_last && satd_last));

endmodule

bind alt_me_interp alt_me_interp_sva #(
    .N(N)
) u_alt_me_interp_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .interp_busy          (interp_busy),
    .eng_fme_job_valid    (eng_fme_job_valid),
    .fme_eng_job_ready    (fme_eng_job_ready),
    .eng_fme_block_valid  (eng_fme_block_valid),
    .eng_fme_block_beat   (eng_fme_block_beat),
    .interp_cost_job_valid(interp_cost_job_valid),
    .interp_cost_row_valid(interp_cost_row_valid),
    .interp_cost_row_index(interp_cost_row.row),
    .stream_issue         (stream_issue),
    .stream_fill          (stream_fill),
    .stream_read_row      (stream_read_row),
    .horz_written_q       (horz_written_q)
);

bind alt_me_fme_cost alt_me_fme_cost_sva #(
    .N    (N),
    .Lanes(Lanes)
) u_alt_me_fme_cost_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fme_busy              (fme_busy),
    .interp_cost_job_valid (interp_cost_job_valid),
    .cost_interp_job_ready (cost_interp_job_ready),
    .interp_cost_row_valid (interp_cost_row_valid),
    .interp_cost_row_parity(interp_cost_row.parity),
    .interp_cost_row_index (interp_cost_row.row),
    .fme_part_result_valid (fme_part_result_valid),
    .fme_part_result_slot  (fme_part_result.slot),
    .fme_eng_done_valid    (fme_eng_done_valid),
    .fme_eng_done_slot     (fme_eng_done_slot),
    .outstanding_q         (outstanding_q),
    .interp_cost_job_parity(interp_cost_job_parity),
    .cur_arrival_valid     (arrival_valid),
    .cur_arrival_parity    (arrival_slot.parity),
    .pass_valid_s2         (pass_valid_s2),
    .select_finishing      (u_select.last_seen_q),
    .prefetch_active_q     (prefetch_active_q)
);

bind alt_me_fme_lane alt_me_fme_lane_sva u_alt_me_fme_lane_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .sad_last (sad_row_valid && sad_row_span.last),
    .satd_last(segment_valid && segment_span.last)
);
