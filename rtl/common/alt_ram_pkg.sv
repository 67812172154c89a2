package alt_ram_pkg;

  // one memory macro of the pdk, area in 0.001 um2 from the slow corner liberty files
  typedef struct packed {
    int     depth;
    int     width;
    longint area;
  } ram_macro_t;

  localparam int MAX_MACRO_KINDS = 8;

  typedef ram_macro_t [MAX_MACRO_KINDS-1:0] ram_macro_table_t;

  localparam longint FLOP_BIT_AREA = 292;

  function automatic longint tiling_area(ram_macro_t macro, int depth, int width);
    int rows = (depth + macro.depth - 1) / macro.depth;
    int columns = (width + macro.width - 1) / macro.width;
    return longint'(rows * columns) * macro.area;
  endfunction

  localparam int NO_MACRO = -1;

  // The first of the smallest tilings among the first kinds entries of the table, or NO_MACRO.
  // Arrays of up to 4,096 bits stay in flops, and so does a larger one whose best tiling takes
  // more area than flops (a very narrow and deep one), because it has no useful macro tiling.
  function automatic int macro_choice(ram_macro_table_t macros, int kinds, int depth, int width);
    longint flop_area = longint'(width) * longint'(depth) * FLOP_BIT_AREA;
    int best = 0;
    for (int kind = 1; kind < kinds; kind++) begin
      if (tiling_area(macros[kind], depth, width) < tiling_area(macros[best], depth, width)) begin
        best = kind;
      end
    end
    if (width * depth <= 4096 || tiling_area(macros[best], depth, width) >= flop_area) begin
      best = NO_MACRO;
    end
    return best;
  endfunction

endpackage
