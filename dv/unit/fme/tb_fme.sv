module tb_fme
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned LANES = FracSteps
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned Phases = fme_phases(N);

  import "DPI-C" function int fme_tb_step(
    input  int ready,
    input  int interp_busy,
    input  int fme_busy,
    output int job_valid,
    output int beat_valid,
    output int beat_index
  );
  import "DPI-C" function void fme_tb_job(
    output int slot,
    output int pu_index,
    output int pu_x8,
    output int pu_y8,
    output int mv_x,
    output int mv_y,
    output int evaluated,
    output int charged,
    output int lambda,
    output int mvp_x,
    output int mvp_y,
    output int bitdepth10,
    output int satd,
    output int half_quarter
  );
  import "DPI-C" function int fme_tb_block_sample(
    input int beat,
    input int row,
    input int column
  );
  import "DPI-C" function int fme_tb_cur_sample(
    input int half,
    input int row,
    input int column
  );
  import "DPI-C" function void fme_tb_result(
    input int slot,
    input int size,
    input int pu_index,
    input int mv_x,
    input int mv_y,
    input int unsigned cost,
    input int evaluated,
    input int charged
  );
  import "DPI-C" function void fme_tb_done(input int slot);
  import "DPI-C" function void fme_tb_reset();

  logic interp_busy;
  logic eng_fme_job_valid;
  me_fme_job_t eng_fme_job;
  logic fme_eng_job_ready;
  logic eng_fme_block_valid;
  logic [2:0] eng_fme_block_beat;
  logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] eng_fme_block_rows;
  logic interp_cost_job_valid;
  me_fme_job_t interp_cost_job;
  logic interp_cost_job_parity;
  logic cost_interp_job_ready;
  logic interp_cost_row_valid;
  me_fme_row_t interp_cost_row;
  logic [Phases-1:0][FracSteps-1:0][N-1:0][SampleWidth-1:0] interp_cost_pred;
  logic fme_busy;
  me_cur_rd_t fme_cur_rd;
  logic [N*SampleWidth-1:0] cur_fme_data;
  logic fme_part_result_valid;
  me_pu_result_t fme_part_result;
  logic fme_eng_done_valid;
  logic fme_eng_done_slot;
  me_cur_rd_t [CurReadLatency-1:0] cur_request_q;

  alt_me_interp #(
      .N          (N),
      .PassRepeats(fme_lane_groups(LANES))
  ) u_interp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .interp_busy           (interp_busy),
      .eng_fme_job_valid     (eng_fme_job_valid),
      .eng_fme_job           (eng_fme_job),
      .fme_eng_job_ready     (fme_eng_job_ready),
      .eng_fme_block_valid   (eng_fme_block_valid),
      .eng_fme_block_beat    (eng_fme_block_beat),
      .eng_fme_block_rows    (eng_fme_block_rows),
      .interp_cost_job_valid (interp_cost_job_valid),
      .interp_cost_job       (interp_cost_job),
      .interp_cost_job_parity(interp_cost_job_parity),
      .cost_interp_job_ready (cost_interp_job_ready),
      .interp_cost_row_valid (interp_cost_row_valid),
      .interp_cost_row       (interp_cost_row),
      .interp_cost_pred      (interp_cost_pred)
  );

  alt_me_fme_cost #(
      .N    (N),
      .Lanes(LANES)
  ) u_cost (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fme_busy              (fme_busy),
      .interp_cost_job_valid (interp_cost_job_valid),
      .interp_cost_job       (interp_cost_job),
      .interp_cost_job_parity(interp_cost_job_parity),
      .cost_interp_job_ready (cost_interp_job_ready),
      .interp_cost_row_valid (interp_cost_row_valid),
      .interp_cost_row       (interp_cost_row),
      .interp_cost_pred      (interp_cost_pred),
      .fme_cur_rd            (fme_cur_rd),
      .cur_fme_data          (cur_fme_data),
      .fme_part_result_valid (fme_part_result_valid),
      .fme_part_result       (fme_part_result),
      .fme_eng_done_valid    (fme_eng_done_valid),
      .fme_eng_done_slot     (fme_eng_done_slot)
  );

  // engine side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_fme_job_valid   <= 1'b0;
      eng_fme_block_valid <= 1'b0;
      fme_tb_reset();
    end else begin
      int job_valid;
      int beat_valid;
      int beat_index;
      if (fme_tb_step(
              int'(fme_eng_job_ready),
              int'(interp_busy),
              int'(fme_busy),
              job_valid,
              beat_valid,
              beat_index
          ) != 0) begin
        $finish;
      end
      eng_fme_job_valid <= job_valid != 0;
      if (job_valid != 0) begin
        int slot, pu_index, pu_x8, pu_y8, mv_x, mv_y, evaluated, charged;
        int lambda, mvp_x, mvp_y, bitdepth10, satd, half_quarter;
        fme_tb_job(slot, pu_index, pu_x8, pu_y8, mv_x, mv_y, evaluated, charged, lambda, mvp_x,
                   mvp_y, bitdepth10, satd, half_quarter);
        eng_fme_job <= '{
            slot: 1'(slot),
            pu_index: 6'(pu_index),
            pu_x8: 3'(pu_x8),
            pu_y8: 3'(pu_y8),
            mv_x: IntMvWidth'(mv_x),
            mv_y: IntMvWidth'(mv_y),
            evaluated: CapWidth'(evaluated),
            charged: CapWidth'(charged),
            lambda: LambdaWidth'(lambda),
            mvp_x: MvpWidth'(mvp_x),
            mvp_y: MvpWidth'(mvp_y),
            bitdepth10: 1'(bitdepth10),
            fme_satd: 1'(satd),
            fme_half_quarter: 1'(half_quarter)
        };
      end
      eng_fme_block_valid <= beat_valid != 0;
      if (beat_valid != 0) begin
        eng_fme_block_beat <= 3'(beat_index);
        for (int bank = 0; bank < WinBanks; bank++) begin
          for (int column = 0; column < N + 8; column++) begin
            eng_fme_block_rows[bank][SampleWidth*column+:SampleWidth] <=
                SampleWidth'(fme_tb_block_sample(beat_index, WinBanks * beat_index + bank, column));
          end
        end
      end
    end
  end

  // current block store, data CurReadLatency cycles after the request
  always @(posedge clk) begin
    cur_request_q <= {cur_request_q[CurReadLatency-2:0], fme_cur_rd};
    if (cur_request_q[CurReadLatency-2].valid) begin
      for (int column = 0; column < N; column++) begin
        cur_fme_data[SampleWidth*column+:SampleWidth] <= SampleWidth'(fme_tb_cur_sample(
            int'(cur_request_q[CurReadLatency-2].half),
            int'(cur_request_q[CurReadLatency-2].row),
            8 * int'(cur_request_q[CurReadLatency-2].column8) + column
        ));
      end
    end else begin
      cur_fme_data <= 'x;
    end
  end

  // results
  always @(posedge clk) begin
    if (rst_n && fme_part_result_valid) begin
      fme_tb_result(int'(fme_part_result.slot), int'(fme_part_result.size),
                    int'(fme_part_result.pu_index), int'(fme_part_result.mv_x),
                    int'(fme_part_result.mv_y), fme_part_result.cost,
                    int'(fme_part_result.evaluated), int'(fme_part_result.charged));
    end
    if (rst_n && fme_eng_done_valid) fme_tb_done(int'(fme_eng_done_slot));
  end

endmodule
