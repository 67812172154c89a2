module alt_me_fme_rate
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    localparam int unsigned LengthWidth  = 6,
    localparam int unsigned ProductWidth = LambdaWidth + LengthWidth
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           start_valid,
    input  logic                                                           start_parity,
    input  logic        [LambdaWidth-1:0]                                  start_lambda,
    input  logic signed [ IntMvWidth-1:0]                                  start_mv_x,
    input  logic signed [ IntMvWidth-1:0]                                  start_mv_y,
    input  logic signed [   MvpWidth-1:0]                                  start_mvp_x,
    input  logic signed [   MvpWidth-1:0]                                  start_mvp_y,
    output logic                                                           busy,
    output logic        [            1:0][FracSteps-1:0][ProductWidth-1:0] rate_x,
    output logic        [            1:0][FracSteps-1:0][ProductWidth-1:0] rate_y,
    output logic        [            1:0][FracSteps-1:0]                   excluded_x,
    output logic        [            1:0][FracSteps-1:0]                   excluded_y
);

  localparam int unsigned StepWidth = 3;
  localparam int unsigned DeltaWidth = MvpWidth + 2;
  localparam int unsigned CodeWidth = DeltaWidth + 1;

  localparam logic signed [MvWidth-1:0] Limit = MvWidth'(FracRange);

  typedef logic signed [DeltaWidth-1:0] delta_t;

  typedef struct packed {
    logic parity;
    logic [StepWidth-1:0] step;
  } slot_t;

  logic [StepWidth-1:0] step_q;
  logic stepping;
  logic parity_q;
  logic [LambdaWidth-1:0] lambda_q;
  logic signed [IntMvWidth-1:0] mv_x_q;
  logic signed [IntMvWidth-1:0] mv_y_q;
  logic signed [MvpWidth-1:0] mvp_x_q;
  logic signed [MvpWidth-1:0] mvp_y_q;
  logic signed [MvWidth-1:0] offset;
  logic signed [MvWidth-1:0] vector_x;
  logic signed [MvWidth-1:0] vector_y;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  slot_t slot_s1;
  slot_t slot_s2;
  slot_t slot_s3;
  delta_t [1:0] delta_s1;
  logic [1:0] excluded_s1;
  logic [1:0][LengthWidth-1:0] length_in;
  logic [1:0][LengthWidth-1:0] length_s2;
  logic [1:0][1:0][ProductWidth-1:0] partial_in;
  logic [1:0][1:0][ProductWidth-1:0] partial_s3;

  // one fraction a cycle for seven cycles, x and y side by side
  assign stepping = step_q < StepWidth'(FracSteps);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= StepWidth'(FracSteps);
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      if (start_valid) step_q <= '0;
      else if (stepping) step_q <= step_q + 1'b1;
      valid_s1 <= stepping;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      parity_q <= start_parity;
      lambda_q <= start_lambda;
      mv_x_q   <= start_mv_x;
      mv_y_q   <= start_mv_y;
      mvp_x_q  <= start_mvp_x;
      mvp_y_q  <= start_mvp_y;
    end
  end

  // stage 1, vector minus predictor
  assign offset   = MvWidth'(signed'({1'b0, step_q}) - 3);
  assign vector_x = (MvWidth'(mv_x_q) <<< 2) + offset;
  assign vector_y = (MvWidth'(mv_y_q) <<< 2) + offset;

  always_ff @(posedge clk) begin
    if (stepping) begin
      slot_s1 <= '{parity: parity_q, step: step_q};
      delta_s1[0] <= DeltaWidth'(vector_x) - DeltaWidth'(mvp_x_q);
      delta_s1[1] <= DeltaWidth'(vector_y) - DeltaWidth'(mvp_y_q);
      excluded_s1[0] <= vector_x > Limit || vector_x < -Limit;
      excluded_s1[1] <= vector_y > Limit || vector_y < -Limit;
    end
  end

  // stage 2, signed exp-golomb length 2 * floor(log2(u)) + 1
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      logic [  CodeWidth-1:0] code;
      logic [LengthWidth-1:0] top;
      if (delta_s1[axis] > 0) code = CodeWidth'(delta_s1[axis]) << 1;
      else code = CodeWidth'(1) - (CodeWidth'(delta_s1[axis]) << 1);
      top = '0;
      for (int bit_index = 1; bit_index < CodeWidth; bit_index++) begin
        if (code[bit_index]) top = LengthWidth'(bit_index);
      end
      length_in[axis] = (top << 1) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      slot_s2   <= slot_s1;
      length_s2 <= length_in;
    end
  end

  // stage 3, lambda times the length as two partial sums
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      logic [LengthWidth-1:0][ProductWidth-1:0] term;
      for (int bit_index = 0; bit_index < LengthWidth; bit_index++) begin
        term[bit_index] = length_s2[axis][bit_index] ? ProductWidth'(lambda_q) << bit_index : '0;
      end
      partial_in[axis][0] = term[0] + term[1] + term[2];
      partial_in[axis][1] = term[3] + term[4] + term[5];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      slot_s3 <= slot_s2;
      partial_s3 <= partial_in;
    end
  end

  // stage 4, products into the table of the pu's parity
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      rate_x[slot_s3.parity][slot_s3.step] <= partial_s3[0][0] + partial_s3[0][1];
      rate_y[slot_s3.parity][slot_s3.step] <= partial_s3[1][0] + partial_s3[1][1];
    end
    if (valid_s1) begin
      excluded_x[slot_s1.parity][slot_s1.step] <= excluded_s1[0];
      excluded_y[slot_s1.parity][slot_s1.step] <= excluded_s1[1];
    end
  end

  assign busy = stepping || valid_s1 || valid_s2 || valid_s3;

endmodule
