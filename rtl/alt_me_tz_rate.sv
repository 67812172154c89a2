module alt_me_tz_rate
  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;
#(
    parameter int unsigned RateTagWidth = 5
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ctl_rate_valid,
    input  logic        [RateTagWidth-1:0] ctl_rate_tag,
    input  logic        [ LambdaWidth-1:0] ctl_rate_lambda,
    input  logic signed [    MvpWidth-1:0] ctl_rate_mvp_x,
    input  logic signed [    MvpWidth-1:0] ctl_rate_mvp_y,
    input  logic signed [  IntMvWidth-1:0] ctl_rate_mv_x,
    input  logic signed [  IntMvWidth-1:0] ctl_rate_mv_y,
    output logic                           rate_ctl_valid,
    output logic        [RateTagWidth-1:0] rate_ctl_tag,
    output logic        [   RateWidth-1:0] rate_ctl_rate
);

  localparam int unsigned DiffWidth = MvpWidth + 1;
  localparam int unsigned MagnitudeWidth = MvpWidth;
  localparam int unsigned LengthWidth = 6;
  localparam int unsigned BitsWidth = LengthWidth + 1;
  localparam int unsigned ProductWidth = LambdaWidth + BitsWidth;

  // exp-golomb length from |d|: 1 for zero, else 2 * msb + 3
  function automatic logic [LengthWidth-1:0] code_length(
      input logic [MagnitudeWidth-1:0] magnitude);
    logic [LengthWidth-1:0] length;
    length = LengthWidth'(1);
    for (int unsigned bit_index = 0; bit_index < MagnitudeWidth; bit_index++) begin
      if (magnitude[bit_index]) length = LengthWidth'(2 * bit_index + 3);
    end
    return length;
  endfunction

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic [RateTagWidth-1:0] tag_s1;
  logic [RateTagWidth-1:0] tag_s2;
  logic [RateTagWidth-1:0] tag_s3;
  logic [LambdaWidth-1:0] lambda_s1;
  logic [LambdaWidth-1:0] lambda_s2;
  logic [LambdaWidth-1:0] lambda_s3;
  logic signed [DiffWidth-1:0] diff_x_s1;
  logic signed [DiffWidth-1:0] diff_y_s1;
  logic [MagnitudeWidth-1:0] magnitude_x_s2;
  logic [MagnitudeWidth-1:0] magnitude_y_s2;
  logic [BitsWidth-1:0] bits_s3;
  logic [ProductWidth-1:0] product;

  // valid pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      rate_ctl_valid <= 1'b0;
    end else begin
      valid_s1 <= ctl_rate_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      rate_ctl_valid <= valid_s3;
    end
  end

  // mvd in quarter samples
  always_ff @(posedge clk) begin
    if (ctl_rate_valid) begin
      tag_s1 <= ctl_rate_tag;
      lambda_s1 <= ctl_rate_lambda;
      diff_x_s1 <= (DiffWidth'(ctl_rate_mv_x) <<< 2) - DiffWidth'(ctl_rate_mvp_x);
      diff_y_s1 <= (DiffWidth'(ctl_rate_mv_y) <<< 2) - DiffWidth'(ctl_rate_mvp_y);
    end
  end

  // magnitudes
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2 <= tag_s1;
      lambda_s2 <= lambda_s1;
      magnitude_x_s2 <= MagnitudeWidth'(diff_x_s1 < 0 ? -diff_x_s1 : diff_x_s1);
      magnitude_y_s2 <= MagnitudeWidth'(diff_y_s1 < 0 ? -diff_y_s1 : diff_y_s1);
    end
  end

  // code lengths
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      tag_s3 <= tag_s2;
      lambda_s3 <= lambda_s2;
      bits_s3 <= BitsWidth'(code_length(magnitude_x_s2)) + BitsWidth'(code_length(magnitude_y_s2));
    end
  end

  // lambda times bits, the product needs at most 31 bits
  assign product = ProductWidth'(lambda_s3) * ProductWidth'(bits_s3);

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      rate_ctl_tag  <= tag_s3;
      rate_ctl_rate <= RateWidth'(product >> LambdaFracBits);
    end
  end

endmodule
