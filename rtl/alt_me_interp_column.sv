module alt_me_interp_column
  import alt_me_fme_pkg::*;
#(
    parameter int unsigned IN_WIDTH = 16,
    parameter bit IN_SIGNED = 1'b1,
    localparam int unsigned ExtWidth = IN_WIDTH + (IN_SIGNED ? 0 : 1),
    localparam int unsigned SumWidth = ExtWidth + 7
) (
    input  logic                                       clk,
    input  logic                                       product_enable,
    input  logic                                       partial_enable,
    input  vert_mode_e                                 mode,
    input  logic        [FilterTaps-1:0][IN_WIDTH-1:0] taps,
    output logic signed [           1:0][SumWidth-1:0] partial
);

  typedef logic signed [SumWidth-1:0] sum_t;

  sum_t [FilterTaps-1:0] product_in;
  sum_t [FilterTaps-1:0] product_s1;

  // bits a tap's product needs beyond its input, from the largest weight of the tap in any mode
  function automatic int unsigned growth(input int tap);
    case (tap)
      0, 7: return 1;
      1, 6: return 2;
      2, 5: return 4;
      default: return 6;
    endcase
  endfunction

  // quarter   -1 4 -10 58 17 -5 1 0
  // half      -1 4 -11 40 40 -11 4 -1
  // copy       0 0 0 0 64 0 0 0
  function automatic sum_t weigh(input int tap, input vert_mode_e weights, input sum_t x);
    case (tap)
      0: return weights == VertCopy ? '0 : -x;
      1: return weights == VertCopy ? '0 : x <<< 2;
      2: begin
        case (weights)
          VertQuarter: return -((x <<< 3) + (x <<< 1));
          VertHalf: return -((x <<< 3) + (x <<< 1) + x);
          default: return '0;
        endcase
      end
      3: begin
        case (weights)
          VertQuarter: return (x <<< 6) - (x <<< 3) + (x <<< 1);
          VertHalf: return (x <<< 5) + (x <<< 3);
          default: return '0;
        endcase
      end
      4: begin
        case (weights)
          VertQuarter: return (x <<< 4) + x;
          VertHalf: return (x <<< 5) + (x <<< 3);
          default: return x <<< 6;
        endcase
      end
      5: begin
        case (weights)
          VertQuarter: return -((x <<< 2) + x);
          VertHalf: return -((x <<< 3) + (x <<< 1) + x);
          default: return '0;
        endcase
      end
      6: begin
        case (weights)
          VertQuarter: return x;
          VertHalf: return x <<< 2;
          default: return '0;
        endcase
      end
      default: return weights == VertHalf ? -x : '0;
    endcase
  endfunction

  // tap products
  always_comb begin
    for (int tap = 0; tap < FilterTaps; tap++) begin
      sum_t x;
      if (IN_SIGNED) x = sum_t'(signed'(taps[tap]));
      else x = sum_t'({1'b0, taps[tap]});
      product_in[tap] = weigh(tap, mode, x);
    end
  end

  // each product is kept at its own width and sign-extended for the tree
  for (genvar tap = 0; tap < FilterTaps; tap++) begin : g_product
    localparam int unsigned Width = ExtWidth + growth(tap);
    logic signed [Width-1:0] product_q;

    always_ff @(posedge clk) begin
      if (product_enable) product_q <= Width'(product_in[tap]);
    end

    assign product_s1[tap] = sum_t'(product_q);
  end

  // two tree levels
  always_ff @(posedge clk) begin
    if (partial_enable) begin
      partial[0] <= (product_s1[0] + product_s1[1]) + (product_s1[2] + product_s1[3]);
      partial[1] <= (product_s1[4] + product_s1[5]) + (product_s1[6] + product_s1[7]);
    end
  end

endmodule
