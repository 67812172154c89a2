module alt_ram_1rw #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wr_data,
    output logic [     WIDTH-1:0] rd_data
);

  // en with wr_en low reads, and rd_data follows by one cycle and is undefined after a write

  // single-port sram macros of the pdk, none with a write mask
  localparam int FAKERAM_512X8 = 0;
  localparam int FAKERAM_256X32 = 1;
  localparam int FAKERAM_128X64 = 2;
  localparam int FAKERAM_256X64 = 3;
  localparam int FAKERAM_256X128 = 4;
  localparam int FAKERAM_64X256 = 5;
  localparam int FAKERAM_256X256 = 6;
  localparam int FAKERAM_2048X39 = 7;
  localparam int MACRO_KINDS = FAKERAM_2048X39 + 1;

  // flop bit and macro areas in 0.001 um2, from the slow corner liberty files
  localparam longint FLOP_BIT_AREA = 292;

  function automatic int macro_depth(int kind);
    case (kind)
      FAKERAM_512X8: return 512;
      FAKERAM_256X32: return 256;
      FAKERAM_128X64: return 128;
      FAKERAM_256X64: return 256;
      FAKERAM_256X128: return 256;
      FAKERAM_64X256: return 64;
      FAKERAM_256X256: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      FAKERAM_512X8: return 8;
      FAKERAM_256X32: return 32;
      FAKERAM_128X64: return 64;
      FAKERAM_256X64: return 64;
      FAKERAM_256X128: return 128;
      FAKERAM_64X256: return 256;
      FAKERAM_256X256: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic longint macro_area(int kind);
    case (kind)
      FAKERAM_512X8: return 171_993;
      FAKERAM_256X32: return 343_985;
      FAKERAM_128X64: return 343_985;
      FAKERAM_256X64: return 687_971;
      FAKERAM_256X128: return 1_375_941;
      FAKERAM_64X256: return 1_517_411;
      FAKERAM_256X256: return 2_751_883;
      default: return 3_353_857;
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

    logic [ROW_WIDTH-1:0] addr_row;
    logic [TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [COLUMNS*TILE_WIDTH-1:0] wr_tile_data;
    logic [COLUMNS*TILE_WIDTH-1:0] rd_row_data[ROWS];

    assign {addr_row, tile_addr} = FULL_ADDR_WIDTH'(addr);
    assign wr_tile_data = (COLUMNS * TILE_WIDTH)'(wr_data);

    // row select follows the read data by one cycle
    if (ROWS > 1) begin : g_rows
      logic [ROW_WIDTH-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (en && !wr_en) rd_row_q <= addr_row;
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
      logic row_en;

      assign row_en = en && addr_row == ROW_WIDTH'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_KIND == FAKERAM_512X8) begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO_KIND == FAKERAM_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO_KIND == FAKERAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO_KIND == FAKERAM_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO_KIND == FAKERAM_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO_KIND == FAKERAM_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO_KIND == FAKERAM_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_tile_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && wr_en) memory[addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (en && !wr_en) rd_data <= memory[addr];
    end
  end

endmodule
