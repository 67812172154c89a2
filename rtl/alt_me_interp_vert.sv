module alt_me_interp_vert
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned TAG_WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [TAG_WIDTH-1:0] in_tag,
    input vert_mode_e in_mode,
    input logic in_bitdepth10,
    input logic [FilterTaps-1:0][FracKinds-1:0][N:0][HorzWidth-1:0] in_frac,
    input logic [FilterTaps-1:0][N-1:0][SampleWidth-1:0] in_whole,
    output logic head_valid,
    output logic [TAG_WIDTH-1:0] head_tag,
    output logic out_valid,
    output logic [FracSteps-1:0][N-1:0][SampleWidth-1:0] out_pred
);

  localparam int unsigned FracSumWidth = HorzWidth + 7;
  localparam int unsigned WholeSumWidth = SampleWidth + 8;

  typedef logic signed [FracSumWidth-1:0] frac_sum_t;
  typedef logic signed [WholeSumWidth-1:0] whole_sum_t;

  logic                                                         valid_s1;
  logic                                                         valid_s2;
  logic                                                         valid_s3;
  logic       [TAG_WIDTH-1:0]                                   tag_s1;
  logic       [TAG_WIDTH-1:0]                                   tag_s2;
  logic                                                         bitdepth10_s1;
  logic                                                         bitdepth10_s2;
  frac_sum_t  [FracKinds-1:0][            N:0][            1:0] frac_partial_s2;
  whole_sum_t [        N-1:0][            1:0]                  whole_partial_s2;
  logic       [FracKinds-1:0][            N:0][SampleWidth-1:0] frac_pred_in;
  logic       [        N-1:0][SampleWidth-1:0]                  whole_pred_in;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_s1 <= in_tag;
      bitdepth10_s1 <= in_bitdepth10;
    end
    if (valid_s1) begin
      tag_s2 <= tag_s1;
      bitdepth10_s2 <= bitdepth10_s1;
    end
  end

  // filters over the intermediate columns and the whole samples
  for (genvar kind = 0; kind < FracKinds; kind++) begin : g_kind
    for (genvar column = 0; column <= N; column++) begin : g_column
      logic [FilterTaps-1:0][HorzWidth-1:0] taps;

      for (genvar tap = 0; tap < FilterTaps; tap++) begin : g_tap
        assign taps[tap] = in_frac[tap][kind][column];
      end

      alt_me_interp_column #(
          .IN_WIDTH (HorzWidth),
          .IN_SIGNED(1'b1)
      ) u_column (
          .clk           (clk),
          .product_enable(in_valid),
          .partial_enable(valid_s1),
          .mode          (in_mode),
          .taps          (taps),
          .partial       (frac_partial_s2[kind][column])
      );
    end
  end

  for (genvar column = 0; column < N; column++) begin : g_whole
    logic [FilterTaps-1:0][SampleWidth-1:0] taps;

    for (genvar tap = 0; tap < FilterTaps; tap++) begin : g_tap
      assign taps[tap] = in_whole[tap][column];
    end

    alt_me_interp_column #(
        .IN_WIDTH (SampleWidth),
        .IN_SIGNED(1'b0)
    ) u_column (
        .clk           (clk),
        .product_enable(in_valid),
        .partial_enable(valid_s1),
        .mode          (in_mode),
        .taps          (taps),
        .partial       (whole_partial_s2[column])
    );
  end

  function automatic logic [SampleWidth-1:0] clip(input logic signed [FracSumWidth-1:0] value,
                                                  input logic bitdepth10);
    logic [SampleWidth-1:0] high;
    high = bitdepth10 ? SampleWidth'(1023) : SampleWidth'(255);
    if (value < 0) return '0;
    if (value > FracSumWidth'(signed'({1'b0, high}))) return high;
    return SampleWidth'(value);
  endfunction

  // final sum, rounding and clipping. the intermediate shift folds into the final one:
  // (v >> 6) + (1 << (s3 - 1)) >> s3 equals (v + (1 << (s3 + 5))) >> (s3 + 6), and the whole
  // samples skip the 6-bit shift but also need shift1 + shift3 = 6.
  always_comb begin
    for (int kind = 0; kind < FracKinds; kind++) begin
      for (int column = 0; column <= N; column++) begin
        frac_sum_t sum;
        sum = frac_partial_s2[kind][column][0] + frac_partial_s2[kind][column][1] +
            (bitdepth10_s2 ? frac_sum_t'(512) : frac_sum_t'(2048));
        sum = bitdepth10_s2 ? sum >>> 10 : sum >>> 12;
        frac_pred_in[kind][column] = clip(sum, bitdepth10_s2);
      end
    end
    for (int column = 0; column < N; column++) begin
      whole_sum_t sum;
      sum = whole_partial_s2[column][0] + whole_partial_s2[column][1] + whole_sum_t'(32);
      sum = sum >>> 6;
      whole_pred_in[column] = clip(FracSumWidth'(sum), bitdepth10_s2);
    end
  end

  // lanes fx = -3 .. 3
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int column = 0; column < N; column++) begin
        out_pred[0][column] <= frac_pred_in[0][column];
        out_pred[1][column] <= frac_pred_in[1][column];
        out_pred[2][column] <= frac_pred_in[2][column];
        out_pred[3][column] <= whole_pred_in[column];
        out_pred[4][column] <= frac_pred_in[0][column+1];
        out_pred[5][column] <= frac_pred_in[1][column+1];
        out_pred[6][column] <= frac_pred_in[2][column+1];
      end
    end
  end

  assign head_valid = valid_s2;
  assign head_tag   = tag_s2;
  assign out_valid  = valid_s3;

endmodule
