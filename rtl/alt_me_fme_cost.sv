module alt_me_fme_cost
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter  int unsigned N      = 16,
    parameter  int unsigned Lanes  = FracSteps,
    localparam int unsigned Phases = fme_phases(N)
) (
    input logic clk,
    input logic rst_n,
    output logic fme_busy,
    input logic interp_cost_job_valid,
    input me_fme_job_t interp_cost_job,
    input logic interp_cost_job_parity,
    output logic cost_interp_job_ready,
    input logic interp_cost_row_valid,
    input me_fme_row_t interp_cost_row,
    input logic [Phases-1:0][FracSteps-1:0][N-1:0][SampleWidth-1:0] interp_cost_pred,
    output me_cur_rd_t fme_cur_rd,
    input logic [N*SampleWidth-1:0] cur_fme_data,
    output logic fme_part_result_valid,
    output me_pu_result_t fme_part_result,
    output logic fme_eng_done_valid,
    output logic fme_eng_done_slot
);

  localparam int unsigned PuRowWidth = $clog2(N);
  localparam int unsigned DistBits = fme_dist_width(N);
  localparam int unsigned CurDepth = 2 * N;
  localparam int unsigned ProductWidth = LambdaWidth + 6;
  localparam int unsigned RateWidth = ProductWidth + 1 - LambdaFracBits;
  localparam pu_size_e Size = pu_size_e'($clog2(N) - 3);
  localparam int unsigned Groups = fme_lane_groups(Lanes);
  localparam int unsigned GroupWidth = Groups > 1 ? $clog2(Groups) : 1;
  localparam int unsigned GroupSlots = 1 << GroupWidth;

  if (Lanes < 1 || Lanes > FracSteps) begin : g_lanes_check
    $error("alt_me_fme_cost needs Lanes from 1 to %0d", FracSteps);
  end

  // pass tag carried through the lanes
  typedef struct packed {
    logic parity;
    logic last_pass;
    logic [MaxPhases-1:0] phase_valid;
    frac_t [MaxPhases-1:0] phase_fy;
  } pass_tag_t;

  typedef struct packed {
    logic parity;
    logic [PuRowWidth-1:0] row;
  } cur_slot_t;

  logic [1:0] outstanding_q;
  logic intake;
  logic retire;
  me_fme_job_t [1:0] context_q;

  // current block prefetch
  logic prefetch_active_q;
  logic prefetch_parity_q;
  logic [5:0] prefetch_row_q;
  logic request_valid_q;
  logic request_half_q;
  logic [5:0] request_row_q;
  logic [2:0] request_column8_q;
  cur_slot_t request_slot_q;
  logic [CurReadLatency-1:0] delay_valid_q;
  cur_slot_t [CurReadLatency-1:0] delay_slot_q;
  logic arrival_valid;
  cur_slot_t arrival_slot;
  logic [N*SampleWidth-1:0] cur_row_s1;

  // lanes
  logic row_valid_s1;
  me_fme_row_t row_s1;
  pass_tag_t row_tag;
  logic [Phases-1:0][Lanes-1:0][N-1:0][SampleWidth-1:0] lane_pred;
  logic lane_valid;
  pass_tag_t lane_tag;
  logic [Phases-1:0][Lanes-1:0][DistBits-1:0] lane_dist;

  // rate and cost
  logic rate_busy;
  logic [1:0][FracSteps-1:0][ProductWidth-1:0] rate_x;
  logic [1:0][FracSteps-1:0][ProductWidth-1:0] rate_y;
  logic [1:0][FracSteps-1:0] excluded_x;
  logic [1:0][FracSteps-1:0] excluded_y;
  logic pass_valid_s1;
  pass_tag_t pass_tag_s1;
  logic [FracSteps-1:0] pass_steps_s1;
  logic [Phases-1:0][Lanes-1:0][DistBits-1:0] pass_dist_s1;
  logic [Phases-1:0][FracSteps-1:0][RateWidth-1:0] pass_rate_in;
  logic [Phases-1:0][FracSteps-1:0][RateWidth-1:0] pass_rate_s1;
  logic [Phases-1:0][FracSteps-1:0] pass_eligible_in;
  logic [Phases-1:0][FracSteps-1:0] pass_eligible_s1;
  logic pass_valid_s2;
  pass_tag_t pass_tag_s2;
  logic [Phases-1:0][FracSteps-1:0][CostWidth-1:0] pass_cost_s2;
  logic [Phases-1:0][FracSteps-1:0] pass_eligible_s2;
  logic [Phases-1:0] pass_phase_valid;
  frac_t [Phases-1:0] pass_fy;
  logic select_busy;
  logic select_valid;
  logic select_parity;
  logic signed [MvWidth-1:0] select_mv_x;
  logic signed [MvWidth-1:0] select_mv_y;
  logic [CostWidth-1:0] select_cost;

  // pus held, at most two because the interpolator works on one
  assign intake = interp_cost_job_valid;
  assign retire = select_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      cost_interp_job_ready <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + 2'(intake) - 2'(retire);
      cost_interp_job_ready <= outstanding_q + 2'(intake) - 2'(retire) < 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    if (intake) context_q[interp_cost_job_parity] <= interp_cost_job;
  end

  // current rows of the pu, read once into the half of its parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_active_q <= 1'b0;
      prefetch_row_q <= '0;
      request_valid_q <= 1'b0;
      delay_valid_q <= '0;
    end else begin
      if (intake) begin
        prefetch_active_q <= 1'b1;
        prefetch_row_q <= '0;
      end else if (prefetch_active_q) begin
        prefetch_row_q <= prefetch_row_q + 1'b1;
        if (prefetch_row_q == 6'(N - 1)) prefetch_active_q <= 1'b0;
      end
      request_valid_q <= prefetch_active_q;
      delay_valid_q   <= {delay_valid_q[CurReadLatency-2:0], request_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (intake) prefetch_parity_q <= interp_cost_job_parity;
    if (prefetch_active_q) begin
      request_half_q <= context_q[prefetch_parity_q].slot;
      request_row_q <= {context_q[prefetch_parity_q].pu_y8, 3'b000} + prefetch_row_q;
      request_column8_q <= context_q[prefetch_parity_q].pu_x8;
      request_slot_q <= '{parity: prefetch_parity_q, row: prefetch_row_q[PuRowWidth-1:0]};
    end
    if (request_valid_q) delay_slot_q[0] <= request_slot_q;
    for (int stage = 1; stage < CurReadLatency; stage++) begin
      if (delay_valid_q[stage-1]) delay_slot_q[stage] <= delay_slot_q[stage-1];
    end
  end

  assign fme_cur_rd = '{
          valid: request_valid_q,
          half: request_half_q,
          row: request_row_q,
          column8: request_column8_q
      };
  assign arrival_valid = delay_valid_q[CurReadLatency-1];
  assign arrival_slot = delay_slot_q[CurReadLatency-1];

  alt_ram_1r1w #(
      .WIDTH(N * SampleWidth),
      .DEPTH(CurDepth)
  ) u_cur (
      .clk    (clk),
      .wr_en  (arrival_valid),
      .wr_addr({arrival_slot.parity, arrival_slot.row}),
      .wr_data(cur_fme_data),
      .rd_en  (interp_cost_row_valid),
      .rd_addr({interp_cost_row.parity, interp_cost_row.row[PuRowWidth-1:0]}),
      .rd_data(cur_row_s1)
  );

  // the header leads its samples by a cycle, the same lead as the current row read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_valid_s1 <= 1'b0;
    else row_valid_s1 <= interp_cost_row_valid;
  end

  always_ff @(posedge clk) begin
    if (interp_cost_row_valid) row_s1 <= interp_cost_row;
  end

  assign row_tag = '{
          parity: row_s1.parity,
          last_pass: row_s1.last_pass,
          phase_valid: row_s1.phase_valid,
          phase_fy: row_s1.phase_fy
      };

  // Lane groups. With fewer lanes than steps the interpolator sends each pass once for every
  // group, and lane l of group g takes step g * Lanes + l. Both counters follow the pass order,
  // the first at the lane inputs and the second at their outputs.
  if (Groups > 1) begin : g_groups
    logic [GroupWidth-1:0] lane_group_q;
    logic [GroupWidth-1:0] pass_group_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_group_q <= '0;
        pass_group_q <= '0;
      end else begin
        if (row_valid_s1 && row_s1.row == 6'(N - 1)) begin
          lane_group_q <= lane_group_q == GroupWidth'(Groups - 1) ? '0 : lane_group_q + 1'b1;
        end
        if (lane_valid) begin
          pass_group_q <= pass_group_q == GroupWidth'(Groups - 1) ? '0 : pass_group_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (lane_valid) begin
        for (int step = 0; step < FracSteps; step++) begin
          pass_steps_s1[step] <= 32'(pass_group_q) == step / Lanes;
        end
      end
    end

    // a lane past the last step in the last group takes zeros, and its distortion is dropped
    for (genvar phase = 0; phase < Phases; phase++) begin : g_pick_phase
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        logic [GroupSlots-1:0][N-1:0][SampleWidth-1:0] choice;

        for (genvar group = 0; group < GroupSlots; group++) begin : g_group
          if (group * Lanes + lane < FracSteps) begin : g_used
            assign choice[group] = interp_cost_pred[phase][group*Lanes+lane];
          end else begin : g_spare
            assign choice[group] = '0;
          end
        end

        assign lane_pred[phase][lane] = choice[lane_group_q];
      end
    end
  end else begin : g_whole
    assign lane_pred = interp_cost_pred;
    assign pass_steps_s1 = '1;
  end

  for (genvar phase = 0; phase < Phases; phase++) begin : g_phase
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_step
      logic distortion_valid;
      pass_tag_t distortion_tag;

      // the lanes run in step, so the first one times them all
      if (phase == 0 && lane == 0) begin : g_lead
        assign lane_valid = distortion_valid;
        assign lane_tag   = distortion_tag;
      end else begin : g_follow
        logic distortion_valid_unused;
        pass_tag_t distortion_tag_unused;
        assign distortion_valid_unused = distortion_valid;
        assign distortion_tag_unused   = distortion_tag;
      end

      alt_me_fme_lane #(
          .N        (N),
          .TAG_WIDTH($bits(pass_tag_t))
      ) u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .in_valid        (row_valid_s1 && row_s1.phase_valid[phase]),
          .in_satd         (context_q[row_s1.parity].fme_satd),
          .in_row          (row_s1.row),
          .in_tag          (row_tag),
          .in_pred         (lane_pred[phase][lane]),
          .in_cur          (cur_row_s1),
          .distortion_valid(distortion_valid),
          .distortion_tag  (distortion_tag),
          .distortion      (lane_dist[phase][lane])
      );
    end
  end

  // rate terms of the whole positions and the fractions
  alt_me_fme_rate u_rate (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (intake),
      .start_parity(interp_cost_job_parity),
      .start_lambda(interp_cost_job.lambda),
      .start_mv_x  (interp_cost_job.mv_x),
      .start_mv_y  (interp_cost_job.mv_y),
      .start_mvp_x (interp_cost_job.mvp_x),
      .start_mvp_y (interp_cost_job.mvp_y),
      .busy        (rate_busy),
      .rate_x      (rate_x),
      .rate_y      (rate_y),
      .excluded_x  (excluded_x),
      .excluded_y  (excluded_y)
  );

  // rate of each lane, the x term by lane and the y term by the pass row
  always_comb begin
    for (int phase = 0; phase < Phases; phase++) begin
      logic [ProductWidth-1:0] row_rate;
      logic row_excluded;
      row_rate = '0;
      row_excluded = 1'b0;
      for (int row = 0; row < FracSteps; row++) begin
        if (lane_tag.phase_fy[phase] == FracWidth'(row - 3)) begin
          row_rate = rate_y[lane_tag.parity][row];
          row_excluded = excluded_y[lane_tag.parity][row];
        end
      end
      for (int step = 0; step < FracSteps; step++) begin
        logic [ProductWidth:0] product;
        product = (ProductWidth + 1)'(rate_x[lane_tag.parity][step]) +
            (ProductWidth + 1)'(row_rate);
        pass_rate_in[phase][step] = RateWidth'(product >> LambdaFracBits);
        pass_eligible_in[phase][step] = !excluded_x[lane_tag.parity][step] && !row_excluded;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s1 <= 1'b0;
      pass_valid_s2 <= 1'b0;
    end else begin
      pass_valid_s1 <= lane_valid;
      // the last step belongs to the last group, so a pass is complete with it
      pass_valid_s2 <= pass_valid_s1 && pass_steps_s1[FracSteps-1];
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      pass_tag_s1 <= lane_tag;
      pass_dist_s1 <= lane_dist;
      pass_rate_s1 <= pass_rate_in;
      pass_eligible_s1 <= pass_eligible_in;
    end
    if (pass_valid_s1) begin
      pass_tag_s2 <= pass_tag_s1;
      for (int phase = 0; phase < Phases; phase++) begin
        for (int step = 0; step < FracSteps; step++) begin
          if (pass_steps_s1[step]) begin
            pass_eligible_s2[phase][step] <= pass_eligible_s1[phase][step];
            pass_cost_s2[phase][step] <= CostWidth'(pass_dist_s1[phase][step%Lanes]) +
                CostWidth'(pass_rate_s1[phase][step]);
          end
        end
      end
    end
  end

  // best position
  assign pass_phase_valid = pass_tag_s2.phase_valid[Phases-1:0];
  assign pass_fy = pass_tag_s2.phase_fy[Phases-1:0];

  alt_me_fme_select #(
      .PHASES(Phases)
  ) u_select (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_valid       (pass_valid_s2),
      .write_parity      (pass_tag_s2.parity),
      .write_last_pass   (pass_tag_s2.last_pass),
      .write_half_quarter(context_q[pass_tag_s2.parity].fme_half_quarter),
      .write_mv_x        (context_q[pass_tag_s2.parity].mv_x),
      .write_mv_y        (context_q[pass_tag_s2.parity].mv_y),
      .write_phase_valid (pass_phase_valid),
      .write_fy          (pass_fy),
      .write_cost        (pass_cost_s2),
      .write_eligible    (pass_eligible_s2),
      .busy              (select_busy),
      .result_valid      (select_valid),
      .result_parity     (select_parity),
      .result_mv_x       (select_mv_x),
      .result_mv_y       (select_mv_y),
      .result_cost       (select_cost)
  );

  // result and done in the same cycle
  assign fme_part_result_valid = select_valid;
  assign fme_part_result = '{
          slot: context_q[select_parity].slot,
          size: Size,
          pu_index: context_q[select_parity].pu_index,
          mv_x: select_mv_x,
          mv_y: select_mv_y,
          cost: select_cost,
          evaluated: context_q[select_parity].evaluated,
          charged: context_q[select_parity].charged
      };
  assign fme_eng_done_valid = select_valid;
  assign fme_eng_done_slot = context_q[select_parity].slot;

  assign fme_busy = outstanding_q != '0 || prefetch_active_q || request_valid_q || (|delay_valid_q) ||
      rate_busy ||
      select_busy;

endmodule
