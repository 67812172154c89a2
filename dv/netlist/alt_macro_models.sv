module alt_macro_regfile #(
    parameter int WORDS = 64,
    parameter int BITS = 64,
    localparam int ADDR_WIDTH = $clog2(WORDS)
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [      BITS-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [      BITS-1:0] wmask_in
);

  logic [BITS-1:0] memory[WORDS];

  // a read of the word being written returns the old data, as the RAM wrapper assumes
  always_ff @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end

endmodule

module alt_macro_ram #(
    parameter int WORDS = 256,
    parameter int BITS = 64,
    localparam int ADDR_WIDTH = $clog2(WORDS)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  logic [BITS-1:0] memory[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) memory[addr_in] <= wd_in;
  end

  // the read data holds across a write
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= memory[addr_in];
  end

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  alt_macro_regfile #(
      .WORDS(32),
      .BITS (46)
  ) u_model (
      .*
  );

endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  alt_macro_regfile #(
      .WORDS(64),
      .BITS (64)
  ) u_model (
      .*
  );

endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  alt_macro_regfile #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .*
  );

endmodule

module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  alt_macro_ram #(
      .WORDS(512),
      .BITS (8)
  ) u_model (
      .*
  );

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  alt_macro_ram #(
      .WORDS(256),
      .BITS (32)
  ) u_model (
      .*
  );

endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  alt_macro_ram #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .*
  );

endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  alt_macro_ram #(
      .WORDS(256),
      .BITS (64)
  ) u_model (
      .*
  );

endmodule

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  alt_macro_ram #(
      .WORDS(256),
      .BITS (128)
  ) u_model (
      .*
  );

endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  alt_macro_ram #(
      .WORDS(64),
      .BITS (256)
  ) u_model (
      .*
  );

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  alt_macro_ram #(
      .WORDS(256),
      .BITS (256)
  ) u_model (
      .*
  );

endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  alt_macro_ram #(
      .WORDS(2048),
      .BITS (39)
  ) u_model (
      .*
  );

endmodule
