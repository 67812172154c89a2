module alt_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_data,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data
);

  // rd_data follows rd_en by one cycle, and a read of the word being written returns the old data

  // regfile macros of the pdk
  localparam int REGFILE_32X46 = 0;
  localparam int REGFILE_64X64 = 1;
  localparam int REGFILE_128X64 = 2;
  localparam int MACRO_KINDS = REGFILE_128X64 + 1;

  localparam alt_ram_pkg::ram_macro_table_t MACROS = '{
      REGFILE_32X46: '{depth: 32, width: 46, area: 82_413},
      REGFILE_64X64: '{depth: 64, width: 64, area: 229_324},
      REGFILE_128X64: '{depth: 128, width: 64, area: 275_188},
      default: '0
  };

  localparam int MACRO_KIND = alt_ram_pkg::macro_choice(MACROS, MACRO_KINDS, DEPTH, WIDTH);

`ifdef ALT_SYNTH_MACROS
  localparam bit SYNTH_MACROS = 1'b1;
`else
  localparam bit SYNTH_MACROS = 1'b0;
`endif
  localparam bit USE_MACROS = SYNTH_MACROS && MACRO_KIND != alt_ram_pkg::NO_MACRO;

  if (USE_MACROS) begin : g_macro
    localparam int TILE_DEPTH = MACROS[MACRO_KIND].depth;
    localparam int TILE_WIDTH = MACROS[MACRO_KIND].width;
    localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_WIDTH = ROW_WIDTH + TILE_ADDR_WIDTH;

    logic [         ROW_WIDTH-1:0] wr_row;
    logic [         ROW_WIDTH-1:0] rd_row;
    logic [   TILE_ADDR_WIDTH-1:0] wr_tile_addr;
    logic [   TILE_ADDR_WIDTH-1:0] rd_tile_addr;
    logic [COLUMNS*TILE_WIDTH-1:0] wr_tile_data;
    logic [COLUMNS*TILE_WIDTH-1:0] rd_row_data  [ROWS];

    assign {wr_row, wr_tile_addr} = FULL_ADDR_WIDTH'(wr_addr);
    assign {rd_row, rd_tile_addr} = FULL_ADDR_WIDTH'(rd_addr);
    assign wr_tile_data = (COLUMNS * TILE_WIDTH)'(wr_data);

    // row select follows the read data by one cycle
    if (ROWS > 1) begin : g_rows
      logic [ROW_WIDTH-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (rd_en) rd_row_q <= rd_row;
      end

      always_comb begin
        rd_data = rd_row_data[0][WIDTH-1:0];
        for (int row = 1; row < ROWS; row++) begin
          if (rd_row_q == ROW_WIDTH'(row)) rd_data = rd_row_data[row][WIDTH-1:0];
        end
      end
    end else begin : g_one_row
      assign rd_data = rd_row_data[0][WIDTH-1:0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && wr_row == ROW_WIDTH'(row);
      assign row_rd_en = rd_en && rd_row == ROW_WIDTH'(row);

      // the write mask is tied high, so a write sets every bit of the word
      // the kit gives no read-during-write behaviour for these macros, and old data is assumed
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_KIND == REGFILE_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (MACRO_KIND == REGFILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) memory[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= memory[rd_addr];
    end
  end

endmodule
