module alt_reset_armed (
    input  logic clk,
    input  logic rst_n,
    output logic armed
);

  // Power-on flops see no reset edge until the first clock, so reset checks wait for armed, which
  // rises at the first clock edge that samples rst_n low.
  logic armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  assign armed = armed_q;

endmodule
