module alt_me_fme_select
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter int unsigned PHASES = 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       write_valid,
    input  logic                                                       write_parity,
    input  logic                                                       write_last_pass,
    input  logic                                                       write_half_quarter,
    input  logic signed [IntMvWidth-1:0]                               write_mv_x,
    input  logic signed [IntMvWidth-1:0]                               write_mv_y,
    input  logic        [    PHASES-1:0]                               write_phase_valid,
    input  frac_t       [    PHASES-1:0]                               write_fy,
    input  logic        [    PHASES-1:0][FracSteps-1:0][CostWidth-1:0] write_cost,
    input  logic        [    PHASES-1:0][FracSteps-1:0]                write_eligible,
    output logic                                                       busy,
    output logic                                                       result_valid,
    output logic                                                       result_parity,
    output logic signed [   MvWidth-1:0]                               result_mv_x,
    output logic signed [   MvWidth-1:0]                               result_mv_y,
    output logic        [ CostWidth-1:0]                               result_cost
);

  localparam int unsigned Levels = $clog2(FracPositions);

  typedef struct packed {
    logic valid;
    logic [CostWidth-1:0] cost;
    logic signed [MvWidth-1:0] mv_x;
    logic signed [MvWidth-1:0] mv_y;
    frac_t fx;
    frac_t fy;
  } candidate_t;

  function automatic int unsigned nodes(input int unsigned level);
    return (FracPositions + (1 << level) - 1) >> level;
  endfunction

  function automatic candidate_t pick(input candidate_t first, input candidate_t second);
    if (!second.valid) return first;
    if (!first.valid) return second;
    return better(
        first.cost, first.mv_x, first.mv_y, second.cost, second.mv_x, second.mv_y
    ) ? first : second;
  endfunction

  // position p = (fy + 3) * 7 + fx + 3
  function automatic frac_t position_fx(input int unsigned position);
    return FracWidth'(int'(position % FracSteps) - 3);
  endfunction

  function automatic frac_t position_fy(input int unsigned position);
    return FracWidth'(int'(position / FracSteps) - 3);
  endfunction

  function automatic logic is_half(input int unsigned position);
    return position_fx(position) % 2 == 0 && position_fy(position) % 2 == 0;
  endfunction

  // rows fy = -2, 0 and 2 hold the half-sample positions
  localparam logic [FracSteps-1:0] HalfRows = 7'b0101010;

  logic [FracPositions-1:0][CostWidth-1:0] cost_q;
  logic [FracPositions-1:0] eligible_q;
  logic active_q;
  logic parity_q;
  logic half_quarter_q;
  logic signed [IntMvWidth-1:0] base_x_q;
  logic signed [IntMvWidth-1:0] base_y_q;
  logic [FracSteps-1:0] rows_q;
  logic [FracSteps-1:0] rows_written;
  logic [FracSteps-1:0] rows_next;
  logic last_seen_q;
  logic half_issued_q;
  logic half_done_q;
  frac_t half_fx_q;
  frac_t half_fy_q;
  logic half_now;
  logic issue_half;
  logic issue_final;
  frac_t centre_fx;
  frac_t centre_fy;
  logic round_valid_q;
  logic round_final_q;
  logic [FracPositions-1:0] round_mask_q;
  logic [FracPositions-1:0] half_mask;
  logic [FracPositions-1:0] neighbour_mask;
  logic signed [FracSteps-1:0][MvWidth-1:0] vector_x;
  logic signed [FracSteps-1:0][MvWidth-1:0] vector_y;
  candidate_t [FracPositions-1:0] leaf;
  logic [Levels:1] level_valid_q;
  logic winner_valid;
  logic winner_last;
  candidate_t winner;
  logic winner_unused;
  logic winner_final;

  // table, one row of seven positions for each phase of a pass
  for (genvar row = 0; row < FracSteps; row++) begin : g_row
    logic [PHASES-1:0] hit;

    for (genvar phase = 0; phase < PHASES; phase++) begin : g_phase
      assign hit[phase] = write_valid && write_phase_valid[phase] &&
          write_fy[phase] == FracWidth'(row - 3);
    end

    assign rows_written[row] = |hit;

    always_ff @(posedge clk) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        if (hit[phase]) begin
          for (int step = 0; step < FracSteps; step++) begin
            cost_q[FracSteps*row+step] <= write_cost[phase][step];
            eligible_q[FracSteps*row+step] <= write_eligible[phase][step];
          end
        end
      end
    end
  end

  // rounds. the half-then-quarter mode runs its half-sample round as soon as the rows it needs
  // are in, which hides it behind the last pass, and its quarter round after the last pass.
  for (genvar position = 0; position < FracPositions; position++) begin : g_mask
    logic signed [FracWidth:0] distance_x;
    logic signed [FracWidth:0] distance_y;

    assign half_mask[position] = is_half(position);
    assign distance_x = (FracWidth + 1)'(position_fx(position)) - (FracWidth + 1)'(centre_fx);
    assign distance_y = (FracWidth + 1)'(position_fy(position)) - (FracWidth + 1)'(centre_fy);
    assign neighbour_mask[position] = distance_x >= -4'sd1 && distance_x <= 4'sd1 &&
        distance_y >= -4'sd1 && distance_y <= 4'sd1;
  end

  assign rows_next = rows_q | rows_written;
  assign half_now = winner_valid && !winner_last;
  assign centre_fx = half_now ? winner.fx : half_fx_q;
  assign centre_fy = half_now ? winner.fy : half_fy_q;
  assign winner_final = winner_valid && winner_last;

  assign issue_half = write_valid && write_half_quarter && !half_issued_q &&
      (rows_next & HalfRows) == HalfRows;

  always_comb begin
    issue_final = 1'b0;
    if (write_valid && write_last_pass)
      issue_final = !write_half_quarter || half_done_q || half_now;
    else if (last_seen_q && half_now) issue_final = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      rows_q <= '0;
      last_seen_q <= 1'b0;
      half_issued_q <= 1'b0;
      half_done_q <= 1'b0;
      round_valid_q <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      if (write_valid) active_q <= 1'b1;
      else if (winner_final) active_q <= 1'b0;
      if (write_valid) rows_q <= write_last_pass ? '0 : rows_next;
      if (write_valid && write_last_pass) last_seen_q <= 1'b1;
      else if (winner_final) last_seen_q <= 1'b0;
      if (issue_half) half_issued_q <= 1'b1;
      else if (winner_final) half_issued_q <= 1'b0;
      if (half_now) half_done_q <= 1'b1;
      else if (winner_final) half_done_q <= 1'b0;
      round_valid_q <= issue_half || issue_final;
      result_valid  <= winner_final;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      parity_q <= write_parity;
      half_quarter_q <= write_half_quarter;
      base_x_q <= write_mv_x;
      base_y_q <= write_mv_y;
    end
    if (half_now) begin
      half_fx_q <= winner.fx;
      half_fy_q <= winner.fy;
    end
    if (issue_half || issue_final) begin
      round_final_q <= issue_final;
      if (issue_half) round_mask_q <= half_mask;
      else if (write_valid ? write_half_quarter : half_quarter_q) round_mask_q <= neighbour_mask;
      else round_mask_q <= '1;
    end
  end

  // leaves
  for (genvar step = 0; step < FracSteps; step++) begin : g_vector
    assign vector_x[step] = (MvWidth'(base_x_q) <<< 2) + MvWidth'(step - 3);
    assign vector_y[step] = (MvWidth'(base_y_q) <<< 2) + MvWidth'(step - 3);
  end

  for (genvar position = 0; position < FracPositions; position++) begin : g_leaf
    assign leaf[position] = '{
            valid: eligible_q[position] && round_mask_q[position],
            cost: cost_q[position],
            mv_x: vector_x[position%FracSteps],
            mv_y: vector_y[position/FracSteps],
            fx: position_fx(position),
            fy: position_fy(position)
        };
  end

  // compare tree, one compare-select a stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_valid_q <= '0;
    else level_valid_q <= {level_valid_q[Levels-1:1], round_valid_q};
  end

  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = nodes(level);
    localparam int unsigned Inputs = nodes(level - 1);
    logic enable;
    logic previous_last;
    candidate_t [Inputs-1:0] entrant;
    logic last;
    candidate_t [Nodes-1:0] survivor;

    if (level == 1) begin : g_leaves
      assign enable = round_valid_q;
      assign previous_last = round_final_q;
      assign entrant = leaf;
    end else begin : g_inner
      assign enable = level_valid_q[level-1];
      assign previous_last = g_level[level-1].last;
      assign entrant = g_level[level-1].survivor;
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        last <= previous_last;
        for (int node = 0; node < Nodes; node++) begin
          if (2 * node + 1 < Inputs) survivor[node] <= pick(entrant[2*node], entrant[2*node+1]);
          else survivor[node] <= entrant[2*node];
        end
      end
    end
  end

  assign winner_valid = level_valid_q[Levels];
  assign winner_last = g_level[Levels].last;
  assign winner = g_level[Levels].survivor[0];

  // a round always holds the whole position, so the winner is valid
  assign winner_unused = winner.valid;

  always_ff @(posedge clk) begin
    if (winner_final) begin
      result_parity <= parity_q;
      result_mv_x   <= winner.mv_x;
      result_mv_y   <= winner.mv_y;
      result_cost   <= winner.cost;
    end
  end

  assign busy = active_q || result_valid;

endmodule
