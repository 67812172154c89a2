module alt_me_part_tables
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = '1
) (
    input logic clk,

    input logic          [Engines-1:0] fme_part_result_valid,
    input me_pu_result_t [Engines-1:0] fme_part_result,

    input logic           table_read_valid,
    input logic           table_read_slot,
    input pu_size_e       table_read_size,
    input logic     [5:0] table_read_index,

    output logic signed [  MvWidth-1:0] table_mv_x_s1,
    output logic signed [  MvWidth-1:0] table_mv_y_s1,
    output logic        [CostWidth-1:0] table_cost_s1,
    output logic        [ CapWidth-1:0] table_evaluated_s1,
    output logic        [ CapWidth-1:0] table_charged_s1
);

  localparam int unsigned Slots = 2;
  localparam int unsigned EngineWidth = $clog2(Engines);

  typedef logic [EngineWidth-1:0] engine_t;

  typedef struct packed {
    logic signed [MvWidth-1:0] mv_x;
    logic signed [MvWidth-1:0] mv_y;
    logic [CostWidth-1:0] cost;
    logic [CapWidth-1:0] evaluated;
    logic [CapWidth-1:0] charged;
  } entry_t;

  function automatic pu_size_e engine_size(input int unsigned engine);
    return pu_size_e'(engine_size_code(engine));
  endfunction

  function automatic int unsigned size_blocks(input pu_size_e size);
    return 1 << (2 * (3 - int'(size)));
  endfunction

  function automatic engine_t size_first_engine(input pu_size_e size);
    case (size)
      Size8:   return engine_t'(0);
      Size16:  return engine_t'(4);
      Size32:  return engine_t'(6);
      default: return engine_t'(7);
    endcase
  endfunction

  // result ports
  logic     [Engines-1:0]      write_valid;
  logic     [Engines-1:0]      write_slot;
  logic     [Engines-1:0][5:0] write_index;
  pu_size_e [Engines-1:0]      write_size;

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      write_valid[engine] = fme_part_result_valid[engine] && EnginesPresent[engine];
      write_slot[engine]  = fme_part_result[engine].slot;
      write_index[engine] = fme_part_result[engine].pu_index;
      write_size[engine]  = fme_part_result[engine].size;
    end
  end

  // one ram per engine, a slot in the upper address bit
  entry_t [Engines-1:0] read_data_s1;

  for (genvar engine = 0; engine < Engines; engine++) begin : g_table
    localparam pu_size_e Size = engine_size(engine);
    localparam int unsigned Blocks = size_blocks(Size);
    localparam int unsigned IndexBits = $clog2(Blocks);
    localparam int unsigned TableAddrWidth = IndexBits + 1;

    if (EnginesPresent[engine]) begin : g_present
      entry_t                      write_entry;
      logic   [TableAddrWidth-1:0] write_addr;
      logic   [TableAddrWidth-1:0] read_addr;

      assign write_entry = '{
              mv_x: fme_part_result[engine].mv_x,
              mv_y: fme_part_result[engine].mv_y,
              cost: fme_part_result[engine].cost,
              evaluated: fme_part_result[engine].evaluated,
              charged: fme_part_result[engine].charged
          };

      if (IndexBits == 0) begin : g_single
        assign write_addr = write_slot[engine];
        assign read_addr  = table_read_slot;
      end else begin : g_blocks
        assign write_addr = {write_slot[engine], write_index[engine][IndexBits-1:0]};
        assign read_addr  = {table_read_slot, table_read_index[IndexBits-1:0]};
      end

      alt_ram_1r1w #(
          .WIDTH($bits(entry_t)),
          .DEPTH(Slots * Blocks)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_valid[engine]),
          .wr_addr(write_addr),
          .wr_data(write_entry),
          .rd_en  (table_read_valid && table_read_size == Size),
          .rd_addr(read_addr),
          .rd_data(read_data_s1[engine])
      );
    end else begin : g_absent
      assign read_data_s1[engine] = '0;
    end
  end

  // writer of each 8x8 and 16x16 block, which picks the ram that holds it
  logic [Slots-1:0][63:0][1:0] writer8;
  logic [Slots-1:0][15:0] writer16;

  if (|EnginesPresent[3:0]) begin : g_writer8
    always_ff @(posedge clk) begin
      for (int engine = 0; engine < 4; engine++) begin
        if (write_valid[engine] && write_size[engine] == Size8) begin
          writer8[write_slot[engine]][write_index[engine]] <= 2'(engine);
        end
      end
    end
  end else begin : g_no_writer8
    assign writer8 = '0;
  end

  if (|EnginesPresent[5:4]) begin : g_writer16
    always_ff @(posedge clk) begin
      for (int engine = 4; engine < 6; engine++) begin
        if (write_valid[engine] && write_size[engine] == Size16) begin
          writer16[write_slot[engine]][write_index[engine][3:0]] <= 1'(engine - 4);
        end
      end
    end
  end else begin : g_no_writer16
    assign writer16 = '0;
  end

  // read
  engine_t read_engine;
  engine_t read_engine_s1;
  entry_t  read_entry_s1;

  always_comb begin
    read_engine = size_first_engine(table_read_size);
    if (table_read_size == Size8) begin
      read_engine = read_engine + engine_t'(writer8[table_read_slot][table_read_index]);
    end else if (table_read_size == Size16) begin
      read_engine = read_engine + engine_t'(writer16[table_read_slot][table_read_index[3:0]]);
    end
  end

  always_ff @(posedge clk) begin
    if (table_read_valid) read_engine_s1 <= read_engine;
  end

  assign read_entry_s1 = read_data_s1[read_engine_s1];
  assign table_mv_x_s1 = read_entry_s1.mv_x;
  assign table_mv_y_s1 = read_entry_s1.mv_y;
  assign table_cost_s1 = read_entry_s1.cost;
  assign table_evaluated_s1 = read_entry_s1.evaluated;
  assign table_charged_s1 = read_entry_s1.charged;

endmodule
