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

  // flop bit and macro areas in 0.001 um2, from the slow corner liberty files
  localparam longint FLOP_BIT_AREA = 292;

  function automatic int macro_depth(int kind);
    case (kind)
      REGFILE_32X46: return 32;
      REGFILE_64X64: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      REGFILE_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic longint macro_area(int kind);
    case (kind)
      REGFILE_32X46: return 82_413;
      REGFILE_64X64: return 229_324;
      default: return 275_188;
    endcase
  endfunction

  function automatic longint tiling_area(int kind);
    int rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    int columns = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return longint'(rows * columns) * macro_area(kind);
  endfunction

  function automatic int smallest_tiling();
    int best = 0;
    for (int kind = 1; kind < MACRO_KINDS; kind++) begin
      if (tiling_area(kind) < tiling_area(best)) best = kind;
    end
    return best;
  endfunction

  localparam int MACRO_KIND = smallest_tiling();

  localparam longint FLOP_AREA = longint'(WIDTH) * DEPTH * FLOP_BIT_AREA;
  localparam longint MACRO_AREA = tiling_area(MACRO_KIND);

  // arrays of up to 4,096 bits stay in flops, and so does a larger one whose best tiling takes
  // more area than flops (a very narrow and deep one), because it has no useful macro tiling
`ifdef ALT_SYNTH_MACROS
  localparam bit SYNTH_MACROS = 1'b1;
`else
  localparam bit SYNTH_MACROS = 1'b0;
`endif
  localparam bit USE_MACROS = SYNTH_MACROS && WIDTH * DEPTH > 4096 && MACRO_AREA < FLOP_AREA;

  if (USE_MACROS) begin : g_macro
    localparam int TILE_DEPTH = macro_depth(MACRO_KIND);
    localparam int TILE_WIDTH = macro_width(MACRO_KIND);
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
