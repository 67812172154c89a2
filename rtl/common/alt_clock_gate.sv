module alt_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

`ifdef ALT_SYNTH_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(clk_gated)
  );
`else
  logic en_latched;

  // transparent while the clock is low, so the enable cannot glitch the high phase
  always_latch begin
    if (!clk) en_latched = en || test_en;
  end

  assign clk_gated = clk && en_latched;
`endif

endmodule
