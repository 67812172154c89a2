module alt_me_fetch_unpack
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   plan_unpack_cmd_valid,
    input  fetch_unpack_cmd_t                      plan_unpack_cmd,
    output logic                                   unpack_plan_cmd_ready,
    input  logic                                   beat_unpack_valid,
    input  fetch_beat_t                            beat_unpack_beat,
    output logic                                   unpack_beat_ready,
    output logic                                   unpack_edge_rd_en,
    output logic              [EdgeGroupWidth-1:0] unpack_edge_rd_addr,
    output logic                                   unpack_write_valid,
    output fetch_row_pair_t                        unpack_write_pair
);

  localparam int unsigned WindowChunks = WindowBeats * BeatChunks;
  localparam int unsigned WindowCountWidth = $clog2(WindowBeats + 1);
  localparam int unsigned ChunkSumWidth = ChunkIndexWidth + 2;
  localparam int unsigned WindowInWidth = WindowCountWidth + 1;
  localparam int unsigned WindowInEntries = 2 ** WindowInWidth;

  // current command
  logic cmd_valid_u;
  fetch_unpack_cmd_t cmd_u;
  logic [WinRowWidth-1:0] row_u;
  logic first_new_u;
  logic second_new_u;
  logic lane1_valid_u;
  logic last_pair_u;
  logic error_u;

  // beats of the command not yet consumed
  logic [AxiDataWidth-1:0] window_u[WindowBeats];
  logic [WindowCountWidth-1:0] count_u;
  logic [ChunkIndexWidth-1:0] position_u;
  logic [BeatCountWidth-1:0] loaded_u;
  logic [RowRawWidth-1:0] held_u;

  logic cmd_load;
  logic fire;
  logic last_fire;
  logic beat_load;
  logic [1:0] consume;
  logic [ChunkSumWidth-1:0] row_chunks;
  logic [ChunkSumWidth-1:0] consume_chunks;
  logic [ChunkSumWidth-1:0] position_sum;
  logic [1:0] pops;
  logic [1:0] window_pops;

  // rows needed by this pair
  assign consume = 2'(first_new_u) + 2'(second_new_u);
  assign row_chunks = cmd_u.bitdepth10 ? ChunkSumWidth'(RowChunks10) : ChunkSumWidth'(RowChunks8);

  always_comb begin
    case (consume)
      2'd0: consume_chunks = '0;
      2'd1: consume_chunks = row_chunks;
      default: consume_chunks = row_chunks << 1;
    endcase
  end

  assign position_sum = ChunkSumWidth'(position_u) + consume_chunks;
  assign pops = position_sum[ChunkSumWidth-1:ChunkIndexWidth];
  assign window_pops = fire && !cmd_u.padded ? pops : 2'd0;

  always_comb begin
    fire = cmd_valid_u;
    if (!cmd_u.padded && consume != '0 && position_sum > {count_u, ChunkIndexWidth'(0)}) begin
      fire = 1'b0;
    end
  end

  assign last_fire = fire && last_pair_u;
  assign cmd_load = plan_unpack_cmd_valid && (!cmd_valid_u || last_fire);
  assign unpack_plan_cmd_ready = cmd_load;

  // the window takes a beat only when it has room before this cycle's rows leave
  assign beat_load = cmd_valid_u && !cmd_u.padded && loaded_u != cmd_u.beats &&
      count_u != WindowCountWidth'(WindowBeats) && beat_unpack_valid;
  assign unpack_beat_ready = beat_load;

  // command state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_u <= 1'b0;
    end else if (cmd_load || last_fire) begin
      cmd_valid_u <= cmd_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) cmd_u <= plan_unpack_cmd;
  end

  // the start fields are taken straight from the queue when the command loads
  logic unused_start;

  assign unused_start = ^{cmd_u.offset, cmd_u.second_new, cmd_u.lane1_valid, cmd_u.last_pair};

  // pair flags, a row is new when the window row before it maps to an older picture row
  logic [WinRowWidth-1:0] row_plus1;
  logic [WinRowWidth-1:0] row_plus2;
  logic [WinRowWidth-1:0] row_plus3;
  logic [WinRowWidth-1:0] row_plus4;
  logic [WinRowWidth-1:0] row_plus_fill;
  logic [WinRowWidth-1:0] row_plus_fill2;

  assign row_plus1 = row_u + WinRowWidth'(1);
  assign row_plus2 = row_u + WinRowWidth'(2);
  assign row_plus3 = row_u + WinRowWidth'(3);
  assign row_plus4 = row_u + WinRowWidth'(4);
  assign row_plus_fill = row_u + WinRowWidth'(FillRows);
  assign row_plus_fill2 = row_u + WinRowWidth'(2 * FillRows);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_u <= '0;
      first_new_u <= 1'b0;
      second_new_u <= 1'b0;
      lane1_valid_u <= 1'b0;
      last_pair_u <= 1'b0;
    end else if (cmd_load) begin
      row_u <= '0;
      first_new_u <= 1'b1;
      second_new_u <= plan_unpack_cmd.second_new;
      lane1_valid_u <= plan_unpack_cmd.lane1_valid;
      last_pair_u <= plan_unpack_cmd.last_pair;
    end else if (fire && cmd_u.padded) begin
      row_u <= row_plus_fill;
      last_pair_u <= row_plus_fill2 >= cmd_u.rows;
    end else if (fire) begin
      row_u <= row_plus2;
      first_new_u <= row_plus1 >= cmd_u.row_top && row_plus1 < cmd_u.row_bottom;
      second_new_u <= row_plus2 >= cmd_u.row_top && row_plus2 < cmd_u.row_bottom;
      lane1_valid_u <= row_plus3 < cmd_u.rows;
      last_pair_u <= row_plus4 >= cmd_u.rows;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_u  <= 1'b0;
      loaded_u <= '0;
    end else if (cmd_load) begin
      error_u  <= 1'b0;
      loaded_u <= '0;
    end else if (beat_load) begin
      error_u  <= error_u || beat_unpack_beat.error;
      loaded_u <= loaded_u + 1'b1;
    end
  end

  // window occupancy and read position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_u <= '0;
    end else if (cmd_load || last_fire) begin
      count_u <= '0;
    end else if (fire || beat_load) begin
      count_u <= count_u + WindowCountWidth'(beat_load) - window_pops;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_u <= '0;
    end else if (cmd_load) begin
      position_u <= plan_unpack_cmd.offset;
    end else if (fire && !cmd_u.padded) begin
      position_u <= position_sum[ChunkIndexWidth-1:0];
    end
  end

  // beats shift down by the pops, and the new beat lands after the last one held
  logic [AxiDataWidth-1:0] window_in[WindowInEntries];

  always_comb begin
    for (int unsigned entry = 0; entry < WindowInEntries; entry++) begin
      window_in[entry] = beat_unpack_beat.data;
      if (entry < WindowBeats && count_u != WindowCountWidth'(entry)) begin
        window_in[entry] = window_u[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load || window_pops != '0) begin
      for (int unsigned beat = 0; beat < WindowBeats; beat++) begin
        window_u[beat] <= window_in[WindowInWidth'(beat)+WindowInWidth'(window_pops)];
      end
    end
  end

  // row extraction at the read position
  logic [ChunkWidth-1:0] window_chunks[WindowChunks];
  logic [BeatChunks-1:0][RowRawWidth-1:0] first_at;
  logic [BeatChunks-1:0][RowRawWidth-1:0] second8_at;
  logic [BeatChunks-1:0][RowRawWidth-1:0] second10_at;
  logic [RowRawWidth-1:0] row_first;
  logic [RowRawWidth-1:0] row_second;

  always_comb begin
    for (int unsigned beat = 0; beat < WindowBeats; beat++) begin
      for (int unsigned chunk = 0; chunk < BeatChunks; chunk++) begin
        window_chunks[beat*BeatChunks+chunk] = window_u[beat][chunk*ChunkWidth+:ChunkWidth];
      end
    end
  end

  for (genvar position = 0; position < BeatChunks; position++) begin : g_position
    for (genvar chunk = 0; chunk < RowChunks10; chunk++) begin : g_chunk
      assign first_at[position][chunk*ChunkWidth+:ChunkWidth] = window_chunks[position+chunk];
      assign second8_at[position][chunk*ChunkWidth+:ChunkWidth] =
          window_chunks[position+RowChunks8+chunk];
      assign second10_at[position][chunk*ChunkWidth+:ChunkWidth] =
          window_chunks[position+RowChunks10+chunk];
    end
  end

  assign row_first  = first_at[position_u];
  assign row_second = cmd_u.bitdepth10 ? second10_at[position_u] : second8_at[position_u];

  // lane sources
  logic [RowRawWidth-1:0] lane0_row;
  logic [RowRawWidth-1:0] lane1_row;

  assign lane0_row = first_new_u ? row_first : held_u;
  assign lane1_row = second_new_u ? (first_new_u ? row_second : row_first) : lane0_row;

  always_ff @(posedge clk) begin
    if (fire && !cmd_u.padded) held_u <= lane1_row;
  end

  // padded stripes read the edge buffer, eight rows at a time
  assign unpack_edge_rd_en   = fire && cmd_u.padded;
  assign unpack_edge_rd_addr = EdgeGroupWidth'(row_u >> $clog2(FillRows));

  // row pair to the stores
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpack_write_valid <= 1'b0;
    end else begin
      unpack_write_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      unpack_write_pair.kind <= cmd_u.kind;
      unpack_write_pair.dest <= cmd_u.dest;
      unpack_write_pair.row <= row_u;
      unpack_write_pair.lane_valid <= {lane1_valid_u, 1'b1};
      unpack_write_pair.data <= {lane1_row, lane0_row};
      unpack_write_pair.bitdepth10 <= cmd_u.bitdepth10;
      unpack_write_pair.padded <= cmd_u.padded;
      unpack_write_pair.pad_right <= cmd_u.pad_right;
      unpack_write_pair.edge_left <= cmd_u.edge_left;
      unpack_write_pair.edge_right <= cmd_u.edge_right;
      unpack_write_pair.replicate <= cmd_u.replicate;
      unpack_write_pair.edge_sample <= cmd_u.edge_sample;
      unpack_write_pair.last <= last_pair_u;
      unpack_write_pair.error <= error_u;
    end
  end

endmodule
