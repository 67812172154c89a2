module alt_me_fme_lane
  import alt_me_pkg::*;
  import alt_me_fme_pkg::*;
#(
    parameter  int unsigned N         = 16,
    parameter  int unsigned TAG_WIDTH = 1,
    localparam int unsigned DistBits  = fme_dist_width(N)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic                                  in_satd,
    input  logic [          5:0]                  in_row,
    input  logic [TAG_WIDTH-1:0]                  in_tag,
    input  logic [        N-1:0][SampleWidth-1:0] in_pred,
    input  logic [        N-1:0][SampleWidth-1:0] in_cur,
    output logic                                  distortion_valid,
    output logic [TAG_WIDTH-1:0]                  distortion_tag,
    output logic [ DistBits-1:0]                  distortion
);

  localparam int unsigned Segments = N / 8;
  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned MidWidth = DiffWidth + 2;
  localparam int unsigned RowTransformWidth = DiffWidth + 3;
  localparam int unsigned CoefficientWidth = DiffWidth + 6;
  localparam int unsigned PairWidth = CoefficientWidth + 1;
  localparam int unsigned BlockSumWidth = PairWidth + 5;
  // (sum |T| + 2) >> 2 of an 8x8 block is at most 130944 because sum |T| is at most
  // 8 * sqrt(64 * sum e^2)
  localparam int unsigned RoundedWidth = 17;
  localparam int unsigned SadRowWidth = SampleWidth + $clog2(N);
  localparam int unsigned SegmentSumWidth = RoundedWidth + $clog2(Segments);
  localparam int unsigned SadWidth = DistBits - 1;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [MidWidth-1:0] mid_t;
  typedef logic signed [RowTransformWidth-1:0] row_transform_t;
  typedef logic signed [CoefficientWidth-1:0] coefficient_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [TAG_WIDTH-1:0] tag;
  } span_t;

  typedef struct packed {
    logic [2:0] group_row;
    span_t span;
  } satd_ctl_t;

  // sad
  logic sad_valid_s1;
  span_t sad_span_s1;
  logic [N-1:0][SampleWidth-1:0] sad_abs_in;
  logic [N-1:0][SampleWidth-1:0] sad_abs_s1;
  logic sad_row_valid;
  span_t sad_row_span;
  logic [SadRowWidth-1:0] sad_row_sum;
  logic [SadWidth-1:0] sad_acc_q;
  logic [SadWidth-1:0] sad_total;

  // satd
  logic satd_valid_s1;
  logic satd_valid_s2;
  satd_ctl_t satd_ctl_s1;
  satd_ctl_t satd_ctl_s2;
  diff_t [N-1:0] diff_in;
  diff_t [N-1:0] diff_s1;
  mid_t [N-1:0] mid_in;
  mid_t [N-1:0] mid_s2;
  row_transform_t [N-1:0] row_transform;
  coefficient_t [Segments-1:0][63:0] coefficient_next;
  coefficient_t [Segments-1:0][63:0] coefficient_q;
  logic block_valid_s3;
  span_t block_span_s3;
  logic block_valid_s4;
  span_t block_span_s4;
  logic [Segments-1:0][31:0][PairWidth-1:0] pair_in;
  logic [Segments-1:0][31:0][PairWidth-1:0] pair_s4;
  logic block_sum_valid;
  span_t block_sum_span;
  logic [Segments-1:0][BlockSumWidth-1:0] block_sum;
  logic [Segments-1:0][RoundedWidth-1:0] block_rounded;
  logic segment_valid;
  span_t segment_span;
  logic [SegmentSumWidth-1:0] segment_sum;
  logic [DistBits-1:0] segment_term;
  logic [DistBits-1:0] satd_acc_q;
  logic [DistBits-1:0] satd_total;

  // sad, absolute differences
  always_comb begin
    for (int column = 0; column < N; column++) begin
      if (in_cur[column] >= in_pred[column]) sad_abs_in[column] = in_cur[column] - in_pred[column];
      else sad_abs_in[column] = in_pred[column] - in_cur[column];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sad_valid_s1   <= 1'b0;
      satd_valid_s1  <= 1'b0;
      satd_valid_s2  <= 1'b0;
      block_valid_s3 <= 1'b0;
      block_valid_s4 <= 1'b0;
    end else begin
      sad_valid_s1   <= in_valid && !in_satd;
      satd_valid_s1  <= in_valid && in_satd;
      satd_valid_s2  <= satd_valid_s1;
      block_valid_s3 <= satd_valid_s2 && satd_ctl_s2.group_row == 3'd7;
      block_valid_s4 <= block_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_satd) begin
      sad_abs_s1 <= sad_abs_in;
      sad_span_s1.first <= in_row == 6'd0;
      sad_span_s1.last <= in_row == 6'(N - 1);
      sad_span_s1.tag <= in_tag;
    end
  end

  alt_me_fme_tree #(
      .COUNT    (N),
      .IN_WIDTH (SampleWidth),
      .TAG_WIDTH($bits(span_t))
  ) u_sad_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sad_valid_s1),
      .in_tag   (sad_span_s1),
      .in_terms (sad_abs_s1),
      .out_valid(sad_row_valid),
      .out_tag  (sad_row_span),
      .out_sum  (sad_row_sum)
  );

  assign sad_total = (sad_row_span.first ? '0 : sad_acc_q) + SadWidth'(sad_row_sum);

  always_ff @(posedge clk) begin
    if (sad_row_valid) sad_acc_q <= sad_total;
  end

  // satd, differences
  always_comb begin
    for (int column = 0; column < N; column++) begin
      diff_in[column] = diff_t'({1'b0, in_cur[column]}) - diff_t'({1'b0, in_pred[column]});
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_satd) begin
      diff_s1 <= diff_in;
      satd_ctl_s1.group_row <= in_row[2:0];
      satd_ctl_s1.span.first <= in_row < 6'd8;
      satd_ctl_s1.span.last <= in_row[5:3] == 3'(Segments - 1);
      satd_ctl_s1.span.tag <= in_tag;
    end
  end

  // row transforms, spans 1 and 2
  always_comb begin
    for (int segment = 0; segment < Segments; segment++) begin
      mid_t stage[8];
      for (int index = 0; index < 8; index++) begin
        stage[index] = mid_t'(diff_s1[8*segment+index]);
      end
      for (int index = 0; index < 8; index += 2) begin
        mid_t low;
        mid_t high;
        low = stage[index];
        high = stage[index+1];
        stage[index] = low + high;
        stage[index+1] = low - high;
      end
      for (int index = 0; index < 8; index++) begin
        if ((index & 2) == 0) begin
          mid_t low;
          mid_t high;
          low = stage[index];
          high = stage[index+2];
          stage[index] = low + high;
          stage[index+2] = low - high;
        end
      end
      for (int index = 0; index < 8; index++) mid_in[8*segment+index] = stage[index];
    end
  end

  always_ff @(posedge clk) begin
    if (satd_valid_s1) begin
      mid_s2 <= mid_in;
      satd_ctl_s2 <= satd_ctl_s1;
    end
  end

  // span 4, then the column transform accumulates row by row with the signs of row
  // group_row of the hadamard matrix
  always_comb begin
    for (int segment = 0; segment < Segments; segment++) begin
      for (int index = 0; index < 4; index++) begin
        row_transform[8*segment+index] = row_transform_t'(mid_s2[8*segment+index]) +
            row_transform_t'(mid_s2[8*segment+index+4]);
        row_transform[8*segment+index+4] = row_transform_t'(mid_s2[8*segment+index]) -
            row_transform_t'(mid_s2[8*segment+index+4]);
      end
    end
  end

  always_comb begin
    for (int segment = 0; segment < Segments; segment++) begin
      for (int vertical = 0; vertical < 8; vertical++) begin
        for (int horizontal = 0; horizontal < 8; horizontal++) begin
          coefficient_t base;
          coefficient_t term;
          base = satd_ctl_s2.group_row == 3'd0 ? '0 : coefficient_q[segment][8*vertical+horizontal];
          term = coefficient_t'(row_transform[8*segment+horizontal]);
          if ($countones(3'(vertical) & satd_ctl_s2.group_row) % 2 == 1) begin
            coefficient_next[segment][8*vertical+horizontal] = base - term;
          end else begin
            coefficient_next[segment][8*vertical+horizontal] = base + term;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (satd_valid_s2) coefficient_q <= coefficient_next;
  end

  always_ff @(posedge clk) begin
    if (satd_valid_s2 && satd_ctl_s2.group_row == 3'd7) block_span_s3 <= satd_ctl_s2.span;
    if (block_valid_s3) block_span_s4 <= block_span_s3;
  end

  // absolute values in pairs. |a| is (a ^ s) + s with s the sign, and the first pair also
  // carries the 2 of the block rounding.
  always_comb begin
    for (int segment = 0; segment < Segments; segment++) begin
      for (int pair = 0; pair < 32; pair++) begin
        coefficient_t first;
        coefficient_t second;
        logic first_sign;
        logic second_sign;
        first = coefficient_q[segment][2*pair];
        second = coefficient_q[segment][2*pair+1];
        first_sign = first[CoefficientWidth-1];
        second_sign = second[CoefficientWidth-1];
        pair_in[segment][pair] = PairWidth'(first ^ {CoefficientWidth{first_sign}}) +
            PairWidth'(second ^ {CoefficientWidth{second_sign}}) + PairWidth'(first_sign) +
            PairWidth'(second_sign) + (pair == 0 ? PairWidth'(2) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid_s3) pair_s4 <= pair_in;
  end

  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    logic  sum_valid;
    span_t sum_span;

    // the segments run in step, so the first one times them all
    if (segment == 0) begin : g_lead
      assign block_sum_valid = sum_valid;
      assign block_sum_span  = sum_span;
    end else begin : g_follow
      logic  sum_valid_unused;
      span_t sum_span_unused;
      assign sum_valid_unused = sum_valid;
      assign sum_span_unused  = sum_span;
    end

    alt_me_fme_tree #(
        .COUNT    (32),
        .IN_WIDTH (PairWidth),
        .TAG_WIDTH($bits(span_t))
    ) u_block_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (block_valid_s4),
        .in_tag   (block_span_s4),
        .in_terms (pair_s4[segment]),
        .out_valid(sum_valid),
        .out_tag  (sum_span),
        .out_sum  (block_sum[segment])
    );

    assign block_rounded[segment] = RoundedWidth'(block_sum[segment] >> 2);
  end

  if (Segments == 1) begin : g_one_segment
    assign segment_valid = block_sum_valid;
    assign segment_span  = block_sum_span;
    assign segment_sum   = block_rounded;
  end else begin : g_segments
    alt_me_fme_tree #(
        .COUNT    (Segments),
        .IN_WIDTH (RoundedWidth),
        .TAG_WIDTH($bits(span_t))
    ) u_segment_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (block_sum_valid),
        .in_tag   (block_sum_span),
        .in_terms (block_rounded),
        .out_valid(segment_valid),
        .out_tag  (segment_span),
        .out_sum  (segment_sum)
    );
  end

  // the segment sum already has the distortion's width at 8x8
  if (SegmentSumWidth < DistBits) begin : g_widen
    assign segment_term = DistBits'(segment_sum);
  end else begin : g_same
    assign segment_term = segment_sum;
  end

  assign satd_total = (segment_span.first ? '0 : satd_acc_q) + segment_term;

  always_ff @(posedge clk) begin
    if (segment_valid) satd_acc_q <= satd_total;
  end

  // pass result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) distortion_valid <= 1'b0;
    else
      distortion_valid <= (sad_row_valid && sad_row_span.last) || (segment_valid && segment_span.last);
  end

  always_ff @(posedge clk) begin
    if (sad_row_valid && sad_row_span.last) begin
      distortion <= DistBits'(sad_total);
      distortion_tag <= sad_row_span.tag;
    end else if (segment_valid && segment_span.last) begin
      distortion <= satd_total;
      distortion_tag <= segment_span.tag;
    end
  end

endmodule
