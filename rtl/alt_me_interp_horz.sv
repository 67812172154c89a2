module alt_me_interp_horz
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter int unsigned N = 16,
    localparam int unsigned Columns = N + 8,
    localparam int unsigned RowWidth = $clog2(Columns)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 in_valid,
    input  logic                                                 in_bitdepth10,
    input  logic [ RowWidth-1:0]                                 in_row,
    input  logic [  Columns-1:0][SampleWidth-1:0]                in_samples,
    output logic                                                 out_valid,
    output logic [ RowWidth-1:0]                                 out_row,
    output logic [FracKinds-1:0][            N:0][HorzWidth-1:0] out_frac,
    output logic [        N-1:0][SampleWidth-1:0]                out_whole,
    output logic                                                 busy
);

  localparam int unsigned SumWidth = 18;

  typedef logic signed [SumWidth-1:0] sum_t;

  // multiples of every sample, shared by the three filters
  typedef struct packed {
    logic [SampleWidth-1:0] times1;
    logic [SampleWidth+2:0] times5;
    logic [SampleWidth+3:0] times11;
    logic [SampleWidth+4:0] times17;
    logic [SampleWidth+5:0] times58;
  } multiples_t;

  logic                                             valid_s1;
  logic                                             valid_s2;
  logic                                             bitdepth10_s1;
  logic                                             bitdepth10_s2;
  logic       [ RowWidth-1:0]                       row_s1;
  logic       [ RowWidth-1:0]                       row_s2;
  multiples_t [  Columns-1:0]                       multiples_in;
  multiples_t [  Columns-1:0]                       multiples_s1;
  sum_t       [FracKinds-1:0][            N:0][1:0] partial_s1;
  sum_t       [FracKinds-1:0][            N:0][1:0] partial_s2;
  logic       [        N-1:0][SampleWidth-1:0]      whole_s1;
  logic       [        N-1:0][SampleWidth-1:0]      whole_s2;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  // stage 1, sample multiples
  always_comb begin
    for (int column = 0; column < Columns; column++) begin
      logic [SampleWidth+5:0] sample;
      sample = (SampleWidth + 6)'(in_samples[column]);
      multiples_in[column].times1 = in_samples[column];
      multiples_in[column].times5 = (SampleWidth + 3)'((sample << 2) + sample);
      multiples_in[column].times11 = (SampleWidth + 4)'((sample << 3) + (sample << 1) + sample);
      multiples_in[column].times17 = (SampleWidth + 5)'((sample << 4) + sample);
      multiples_in[column].times58 = (sample << 6) - ((sample << 2) + (sample << 1));
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      bitdepth10_s1 <= in_bitdepth10;
      row_s1 <= in_row;
      multiples_s1 <= multiples_in;
      for (int column = 0; column < N; column++) begin
        whole_s1[column] <= in_samples[column+FilterMargin];
      end
    end
  end

  // stage 2, two tree levels of each filter
  always_comb begin
    for (int column = 0; column <= N; column++) begin
      multiples_t tap[FilterTaps];
      for (int index = 0; index < FilterTaps; index++) begin
        tap[index] = multiples_s1[column+index];
      end

      // f1 = -1 4 -10 58 17 -5 1 0
      partial_s1[0][column][0] = ((sum_t'(tap[1].times1) <<< 2) - sum_t'(tap[0].times1)) +
          (sum_t'(tap[3].times58) - (sum_t'(tap[2].times5) <<< 1));
      partial_s1[0][column][1] = (sum_t'(tap[4].times17) - sum_t'(tap[5].times5)) +
          sum_t'(tap[6].times1);

      // f2 = -1 4 -11 40 40 -11 4 -1
      partial_s1[1][column][0] = ((sum_t'(tap[1].times1) <<< 2) - sum_t'(tap[0].times1)) +
          ((sum_t'(tap[3].times5) <<< 3) - sum_t'(tap[2].times11));
      partial_s1[1][column][1] = ((sum_t'(tap[4].times5) <<< 3) - sum_t'(tap[5].times11)) +
          ((sum_t'(tap[6].times1) <<< 2) - sum_t'(tap[7].times1));

      // f3 = 0 1 -5 17 58 -10 4 -1
      partial_s1[2][column][0] = sum_t'(tap[1].times1) +
          (sum_t'(tap[3].times17) - sum_t'(tap[2].times5));
      partial_s1[2][column][1] = (sum_t'(tap[4].times58) - (sum_t'(tap[5].times5) <<< 1)) +
          ((sum_t'(tap[6].times1) <<< 2) - sum_t'(tap[7].times1));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      bitdepth10_s2 <= bitdepth10_s1;
      row_s2 <= row_s1;
      whole_s2 <= whole_s1;
      partial_s2 <= partial_s1;
    end
  end

  // stage 3, last level and the bit depth shift, written by the caller in this cycle
  always_comb begin
    for (int kind = 0; kind < FracKinds; kind++) begin
      for (int column = 0; column <= N; column++) begin
        sum_t sum;
        sum = partial_s2[kind][column][0] + partial_s2[kind][column][1];
        if (bitdepth10_s2) sum = sum >>> 2;
        out_frac[kind][column] = HorzWidth'(sum);
      end
    end
  end

  assign out_valid = valid_s2;
  assign out_row = row_s2;
  assign out_whole = whole_s2;
  assign busy = valid_s1 || valid_s2;

endmodule
