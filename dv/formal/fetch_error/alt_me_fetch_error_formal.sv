module alt_me_fetch_error_formal
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
#(
    parameter int unsigned MaxRows = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cmd_valid,
    input logic                        cmd_window,
    input logic                        cmd_bitdepth10,
    input logic                        cmd_pad_left,
    input logic                        cmd_pad_right,
    input logic                        cmd_edge_left,
    input logic                        cmd_edge_right,
    input logic [    WinSlotWidth-1:0] cmd_dest,
    input logic [SampleIndexWidth-1:0] cmd_edge_sample,
    input logic [ ChunkIndexWidth-1:0] cmd_offset,
    input logic [     WinRowWidth-1:0] cmd_row_top,
    input logic [     WinRowWidth-1:0] cmd_rows_fetched,
    input logic                        axi_rvalid,
    input logic [                 1:0] axi_rresp,
    input logic [    AxiDataWidth-1:0] axi_rdata,
    input logic                        mark
);

  localparam int unsigned SeqWidth = 4;
  localparam int unsigned BeatSeqWidth = 6;
  localparam int unsigned ByteWidth = 12;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [BeatSeqWidth-1:0] beat_seq_t;

  // unpack command as the planner builds it from one stripe
  fetch_unpack_cmd_t cmd;
  logic padded;
  logic [WinRowWidth-1:0] row_bottom;
  logic [WinRowWidth-1:0] rows;
  logic [ByteWidth-1:0] byte_last;
  logic [BeatCountWidth-1:0] beats;

  assign padded = cmd_window && (cmd_pad_left || cmd_pad_right);
  assign row_bottom = cmd_window ? cmd_row_top + cmd_rows_fetched - 1'b1 : cmd_rows_fetched - 1'b1;
  assign rows = cmd_window ? WinRowWidth'(WinRows) : cmd_rows_fetched;
  assign byte_last = ByteWidth'(cmd_offset) * ByteWidth'(ChunkBytes) +
      ByteWidth'(cmd_rows_fetched) * ByteWidth'(cmd_bitdepth10 ? RowBytes10 : RowBytes8) - 1'b1;
  assign beats = BeatCountWidth'(byte_last >> BeatOffsetWidth) + 1'b1;

  always_comb begin
    cmd = '0;
    cmd.kind = cmd_window ? FetchWindow : FetchCurrent;
    cmd.dest = cmd_dest;
    cmd.bitdepth10 = cmd_bitdepth10;
    cmd.padded = padded;
    cmd.pad_right = cmd_pad_right;
    cmd.edge_left = cmd_window && cmd_edge_left && !padded;
    cmd.edge_right = cmd_window && cmd_edge_right && !padded;
    cmd.replicate = cmd_edge_right && !padded;
    cmd.edge_sample = cmd_edge_sample;
    cmd.offset = cmd_offset;
    cmd.beats = padded ? '0 : beats;
    cmd.row_top = cmd_window ? cmd_row_top : '0;
    cmd.row_bottom = row_bottom;
    cmd.rows = rows;
    cmd.second_new = cmd.row_top == '0 && row_bottom != '0;
    cmd.lane1_valid = rows >= WinRowWidth'(2);
    cmd.last_pair = rows <= WinRowWidth'(2);
  end

  // the fetcher from its command queue to the done pulse, with its read data path
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  logic cmd_ready;
  logic fifo_unpack_cmd_valid;
  fetch_unpack_cmd_t fifo_unpack_cmd;
  logic unpack_fifo_cmd_ready;
  logic [$clog2(CmdFifoDepth+1)-1:0] cmd_count;

  alt_fifo #(
      .WIDTH($bits(fetch_unpack_cmd_t)),
      .DEPTH(CmdFifoDepth)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid),
      .in_ready (cmd_ready),
      .in_data  (cmd),
      .out_valid(fifo_unpack_cmd_valid),
      .out_ready(unpack_fifo_cmd_ready),
      .out_data (fifo_unpack_cmd),
      .count    (cmd_count)
  );

  logic axi_rready;
  logic beat_fifo_in_ready;
  fetch_beat_t axi_fifo_beat;
  logic fifo_unpack_beat_valid;
  fetch_beat_t fifo_unpack_beat;
  logic unpack_fifo_beat_ready;
  logic [$clog2(BeatFifoDepth+1)-1:0] beat_count;

  assign axi_rready = running && beat_fifo_in_ready;
  assign axi_fifo_beat.error = axi_rresp[1];
  assign axi_fifo_beat.data = axi_rdata;

  alt_fifo #(
      .WIDTH($bits(fetch_beat_t)),
      .DEPTH(BeatFifoDepth)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_rvalid && running),
      .in_ready (beat_fifo_in_ready),
      .in_data  (axi_fifo_beat),
      .out_valid(fifo_unpack_beat_valid),
      .out_ready(unpack_fifo_beat_ready),
      .out_data (fifo_unpack_beat),
      .count    (beat_count)
  );

  logic unpack_edge_rd_en;
  logic [EdgeGroupWidth-1:0] unpack_edge_rd_addr;
  logic unpack_write_valid;
  fetch_row_pair_t unpack_write_pair;

  alt_me_fetch_unpack u_unpack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .plan_unpack_cmd_valid(fifo_unpack_cmd_valid),
      .plan_unpack_cmd      (fifo_unpack_cmd),
      .unpack_plan_cmd_ready(unpack_fifo_cmd_ready),
      .beat_unpack_valid    (fifo_unpack_beat_valid),
      .beat_unpack_beat     (fifo_unpack_beat),
      .unpack_beat_ready    (unpack_fifo_beat_ready),
      .unpack_edge_rd_en    (unpack_edge_rd_en),
      .unpack_edge_rd_addr  (unpack_edge_rd_addr),
      .unpack_write_valid   (unpack_write_valid),
      .unpack_write_pair    (unpack_write_pair)
  );

  logic       fetch_ctrl_done_valid;
  logic       fetch_ctrl_done_error;
  logic       fetch_win_wr_valid;
  me_win_wr_t fetch_win_wr;
  logic       fetch_cur_wr_valid;
  me_cur_wr_t fetch_cur_wr;

  alt_me_fetch_write u_write (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unpack_edge_rd_en    (unpack_edge_rd_en),
      .unpack_edge_rd_addr  (unpack_edge_rd_addr),
      .unpack_write_valid   (unpack_write_valid),
      .unpack_write_pair    (unpack_write_pair),
      .fetch_ctrl_done_valid(fetch_ctrl_done_valid),
      .fetch_ctrl_done_error(fetch_ctrl_done_error),
      .fetch_win_wr_valid   (fetch_win_wr_valid),
      .fetch_win_wr         (fetch_win_wr),
      .fetch_cur_wr_valid   (fetch_cur_wr_valid),
      .fetch_cur_wr         (fetch_cur_wr)
  );

  // start in reset, then stay out of it
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    assume (rst_n == !first);
  end

  // beats the memory owes, from the runs of the queued commands
  logic cmd_push;
  logic beat_in;
  logic beat_out;
  logic cmd_load;
  beat_seq_t pushed_beats;
  beat_seq_t received_beats;
  beat_seq_t consumed_beats;
  seq_t pushed_cmds;
  seq_t loaded_cmds;
  seq_t done_cmds;

  assign cmd_push = cmd_valid && cmd_ready;
  assign beat_in  = axi_rvalid && axi_rready;
  assign beat_out = fifo_unpack_beat_valid && unpack_fifo_beat_ready;
  assign cmd_load = fifo_unpack_cmd_valid && unpack_fifo_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_beats   <= '0;
      received_beats <= '0;
      consumed_beats <= '0;
      pushed_cmds    <= '0;
      loaded_cmds    <= '0;
      done_cmds      <= '0;
    end else begin
      if (cmd_push) pushed_beats <= pushed_beats + BeatSeqWidth'(cmd.beats);
      if (beat_in) received_beats <= received_beats + 1'b1;
      if (beat_out) consumed_beats <= consumed_beats + 1'b1;
      if (cmd_push) pushed_cmds <= pushed_cmds + 1'b1;
      if (cmd_load) loaded_cmds <= loaded_cmds + 1'b1;
      if (fetch_ctrl_done_valid) done_cmds <= done_cmds + 1'b1;
    end
  end

  // The memory sends only beats that were asked for, holds a stalled beat, and may answer
  // SLVERR or DECERR on any of them. Stripes are short, so the window and the tracked counts
  // stay small.
  logic r_waiting;
  logic [1:0] r_waiting_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_waiting <= 1'b0;
    end else begin
      r_waiting <= axi_rvalid && !axi_rready;
    end
  end

  always_ff @(posedge clk) r_waiting_resp <= axi_rresp;

  always_comb begin
    if (rst_n) begin
      if (axi_rvalid) assume (received_beats != pushed_beats);
      if (r_waiting) assume (axi_rvalid && axi_rresp == r_waiting_resp);
      if (cmd_valid) begin
        assume (cmd_rows_fetched != '0 && cmd_rows_fetched <= WinRowWidth'(MaxRows));
        assume (!cmd_window || 9'(cmd_row_top) + 9'(cmd_rows_fetched) <= 9'(WinRows));
        assume (!(cmd_pad_left && cmd_pad_right));
      end
    end
  end

  // One command chosen by the solver is followed from its push to its done pulse: its beats,
  // the errors they carry, and the beats the unpacker takes while it holds the command.
  logic tracked;
  logic tracking;
  logic take;
  seq_t track_seq;
  beat_seq_t track_start;
  logic [BeatCountWidth-1:0] track_beats;
  logic [BeatCountWidth-1:0] track_received;
  logic [BeatCountWidth-1:0] track_consumed;
  logic track_error;
  logic track_loads;
  logic track_held;
  logic track_done;
  logic track_beat_in;

  assign take = cmd_push && mark && !tracked;
  assign track_loads = tracking && cmd_load && loaded_cmds == track_seq;
  assign track_held = tracking && loaded_cmds == track_seq + 1'b1;
  assign track_done = tracking && fetch_ctrl_done_valid && done_cmds == track_seq;
  assign track_beat_in = tracking && beat_in && track_received != track_beats &&
      received_beats == track_start + BeatSeqWidth'(track_received);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      tracking <= 1'b0;
      track_seq <= '0;
      track_start <= '0;
      track_beats <= '0;
      track_received <= '0;
      track_consumed <= '0;
      track_error <= 1'b0;
    end else if (take) begin
      tracked <= 1'b1;
      tracking <= 1'b1;
      track_seq <= pushed_cmds;
      track_start <= pushed_beats;
      track_beats <= cmd.beats;
      track_received <= '0;
      track_consumed <= '0;
      track_error <= 1'b0;
    end else begin
      if (track_done) tracking <= 1'b0;
      if (track_beat_in) begin
        track_received <= track_received + 1'b1;
        track_error <= track_error || axi_rresp[1];
      end
      if (track_held && beat_out) track_consumed <= track_consumed + 1'b1;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // every done pulse ends a command the unpacker took
      a_done_has_command : assert (!fetch_ctrl_done_valid || done_cmds != loaded_cmds);

      // the unpacker takes the command with every beat of the commands before it taken
      a_load_after_beats : assert (!track_loads || consumed_beats == track_start);

      // while it holds the command it takes only the command's own beats, in order
      a_beat_of_command :
      assert (!(track_held && beat_out) || (track_consumed != track_beats &&
          consumed_beats == track_start + BeatSeqWidth'(track_consumed)));

      // done ends the command after all its beats, with the error of any of them
      a_done_after_beats : assert (!track_done || track_consumed == track_beats);
      a_done_error : assert (!track_done || fetch_ctrl_done_error == track_error);
    end
  end

  // reachability of an error flag on the tracked command, then a command or a fill after it
  logic seen_error_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_error_done <= 1'b0;
    end else if (track_done && fetch_ctrl_done_error && track_beats > 8'd1) begin
      seen_error_done <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_error_then_next :
      cover (seen_error_done && fetch_ctrl_done_valid && !fetch_ctrl_done_error);
      c_error_then_fill : cover (seen_error_done && fetch_win_wr_valid && fetch_win_wr.fill);
    end
  end

  // internal state, for the induction
  localparam int unsigned CmdPointerWidth = $clog2(CmdFifoDepth);
  localparam int unsigned BeatPointerWidth = $clog2(BeatFifoDepth);
  localparam int unsigned CmdCountWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned BeatCountFifoWidth = $clog2(BeatFifoDepth + 1);
  localparam int unsigned RowWidth = WinRowWidth + 1;
  localparam int unsigned FillRowWidth = $clog2(FillRows);
  localparam int unsigned MaxBeats = (7 * ChunkBytes + MaxRows * RowBytes10 - 1) / AxiBeatBytes + 1;

  typedef logic [RowWidth-1:0] row_t;

  function automatic logic [BeatCountWidth-1:0] command_beats(input fetch_unpack_cmd_t command);
    logic [ByteWidth-1:0] last;
    last = ByteWidth'(command.offset) * ByteWidth'(ChunkBytes) +
        ByteWidth'(command.row_bottom - command.row_top + 1'b1) *
        ByteWidth'(command.bitdepth10 ? RowBytes10 : RowBytes8) - 1'b1;
    return BeatCountWidth'(last >> BeatOffsetWidth) + 1'b1;
  endfunction

  // the shapes the planner hands over, as built above
  function automatic logic well_formed(input fetch_unpack_cmd_t command);
    row_t top;
    row_t bottom;
    row_t rows;
    top = RowWidth'(command.row_top);
    bottom = RowWidth'(command.row_bottom);
    rows = RowWidth'(command.rows);
    return bottom >= top && bottom - top < RowWidth'(MaxRows) &&
        (command.kind == FetchWindow ? rows == RowWidth'(WinRows) && bottom < rows :
         top == '0 && rows == bottom + 1'b1 && !command.padded) &&
        command.beats == (command.padded ? '0 : command_beats(
        command
    )) && command.second_new == (top == '0 && bottom != '0) && command.lane1_valid ==
        (rows >= RowWidth'(2)) && command.last_pair == (rows <= RowWidth'(2));
  endfunction

  function automatic logic row_new(input fetch_unpack_cmd_t command, input row_t row);
    return row == '0 || (row > RowWidth'(command.row_top) && row <= RowWidth'(command.row_bottom));
  endfunction

  // rows taken from memory by the pairs before this row
  function automatic row_t rows_taken(input fetch_unpack_cmd_t command, input row_t row);
    row_t last;
    if (row == '0) return '0;
    last = row - 1'b1 < RowWidth'(command.row_bottom) ? row - 1'b1 : RowWidth'(command.row_bottom);
    return last > RowWidth'(command.row_top) ? last - RowWidth'(command.row_top) + 1'b1 : 1'b1;
  endfunction

  fetch_unpack_cmd_t held;
  fetch_unpack_cmd_t queued[CmdFifoDepth];
  fetch_beat_t buffered[BeatFifoDepth];
  logic [CmdCountWidth-1:0] queued_count;
  logic [BeatCountFifoWidth-1:0] buffered_count;
  logic [CmdPointerWidth-1:0] queued_read;
  logic [BeatPointerWidth-1:0] buffered_read;
  row_t held_row;
  logic [5:0] held_chunks;
  logic [BeatCountWidth-1:0] held_left;
  logic last_pair_out;
  logic [2:0] pipe_count;

  assign held = u_unpack.cmd_u;
  assign held_row = RowWidth'(u_unpack.row_u);
  assign held_chunks = 6'(held.offset) + 6'(rows_taken(
      held, held_row
  )) * 6'(held.bitdepth10 ? RowChunks10 : RowChunks8);
  assign held_left = u_unpack.cmd_valid_u ? held.beats - u_unpack.loaded_u : '0;
  assign queued_count = u_cmd_fifo.count;
  assign buffered_count = u_beat_fifo.count;
  assign queued_read = u_cmd_fifo.read_pointer;
  assign buffered_read = u_beat_fifo.read_pointer;
  assign last_pair_out = unpack_write_valid && unpack_write_pair.last;
  assign pipe_count = 3'(u_unpack.cmd_valid_u) + 3'(last_pair_out) + 3'(u_write.last_write) +
      3'(fetch_ctrl_done_valid);

  always_comb begin
    for (int entry = 0; entry < CmdFifoDepth; entry++) begin
      queued[entry] = u_cmd_fifo.storage[CmdPointerWidth'(queued_read+CmdPointerWidth'(entry))];
    end
    for (int entry = 0; entry < BeatFifoDepth; entry++) begin
      buffered[entry] = u_beat_fifo.storage[BeatPointerWidth'(buffered_read +
          BeatPointerWidth'(entry))];
    end
  end

  // beats still owed by the held and queued commands, and those ahead of the tracked one
  seq_t track_place;
  seq_t track_pipe;
  logic track_queued;
  logic track_in_unpack;
  beat_seq_t queued_beats;
  beat_seq_t beats_before_track;
  logic queued_ok;
  logic buffered_error;
  beat_seq_t track_offset;

  assign track_place = track_seq - loaded_cmds;
  assign track_pipe = track_seq - done_cmds;
  assign track_queued = tracking && 5'(track_place) < 5'(queued_count);
  assign track_in_unpack = tracking && u_unpack.cmd_valid_u && loaded_cmds == track_seq + 1'b1;
  assign track_offset = received_beats - track_start;

  always_comb begin
    queued_beats = '0;
    beats_before_track = consumed_beats + BeatSeqWidth'(held_left);
    queued_ok = 1'b1;
    for (int entry = 0; entry < CmdFifoDepth; entry++) begin
      if (CmdCountWidth'(entry) < queued_count) begin
        queued_beats = queued_beats + BeatSeqWidth'(queued[entry].beats);
        queued_ok &= well_formed(queued[entry]);
        if (4'(entry) < 4'(track_place)) begin
          beats_before_track = beats_before_track + BeatSeqWidth'(queued[entry].beats);
        end
      end
    end
    buffered_error = track_in_unpack && u_unpack.error_u;
    for (int entry = 0; entry < BeatFifoDepth; entry++) begin
      if (BeatCountFifoWidth'(entry) < buffered_count && consumed_beats + BeatSeqWidth'(entry) -
          track_start < BeatSeqWidth'(track_beats)) begin
        buffered_error |= buffered[entry].error;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_queue_pointers :
      assert (queued_count <= CmdCountWidth'(CmdFifoDepth) && u_cmd_fifo.write_pointer ==
          CmdPointerWidth'(queued_read + CmdPointerWidth'(queued_count)));
      a_buffer_pointers :
      assert (buffered_count <= BeatCountFifoWidth'(BeatFifoDepth) && u_beat_fifo.write_pointer ==
          BeatPointerWidth'(buffered_read + BeatPointerWidth'(buffered_count)));
      a_queued_commands : assert (queued_ok && 4'(queued_count) == pushed_cmds - loaded_cmds);
      a_commands_in_flight : assert (loaded_cmds - done_cmds == 4'(pipe_count));
      a_buffered_beats : assert (received_beats - consumed_beats == BeatSeqWidth'(buffered_count));
      a_owed_beats :
      assert (consumed_beats + queued_beats + BeatSeqWidth'(held_left) == pushed_beats &&
          pushed_beats - received_beats <= BeatSeqWidth'(5 * MaxBeats));

      // the held command against its row, read position and window
      if (u_unpack.cmd_valid_u) begin
        a_held_shape :
        assert (well_formed(held) && !held_row[0] && held_row < RowWidth'(held.rows));

        // a padded stripe moves a fill of eight rows at a time and keeps its load flags
        if (held.padded) begin
          a_held_fill :
          assert (held_row[FillRowWidth-1:0] == '0 && u_unpack.first_new_u &&
              u_unpack.second_new_u == held.second_new &&
              u_unpack.lane1_valid_u == held.lane1_valid &&
              u_unpack.last_pair_u == (held_row + RowWidth'(FillRows) >= RowWidth'(held.rows)));
        end else begin
          a_held_flags :
          assert (u_unpack.first_new_u == row_new(
              held, held_row
          ) && u_unpack.second_new_u == row_new(
              held, held_row + 1'b1
          ) && u_unpack.lane1_valid_u == (held_row + 1'b1 < RowWidth'(held.rows)) &&
              u_unpack.last_pair_u == (held_row + 2'd2 >= RowWidth'(held.rows)));
        end

        a_held_window :
        assert (held.padded ? u_unpack.loaded_u == '0 && u_unpack.count_u == '0 :
            u_unpack.position_u == held_chunks[2:0] && u_unpack.loaded_u <= held.beats &&
            (held_row == '0 || 11'(held_chunks) <= 11'(u_unpack.loaded_u) << 3) &&
            BeatCountWidth'(u_unpack.count_u) + BeatCountWidth'(held_chunks[5:3]) ==
            u_unpack.loaded_u);
      end else begin
        a_idle_window : assert (u_unpack.count_u == '0);
      end

      // where the tracked command stands
      if (tracking) begin
        a_track_in_flight :
        assert (track_pipe < pushed_cmds - done_cmds && track_beats <= BeatCountWidth'(MaxBeats));
        a_track_received :
        assert (track_received == (track_offset[BeatSeqWidth-1] ? '0 :
            BeatCountWidth'(track_offset) < track_beats ? BeatCountWidth'(track_offset) :
            track_beats));
        if (track_queued) begin
          a_track_queued :
          assert (queued[track_place].beats == track_beats && track_consumed == '0 &&
              track_start == beats_before_track && track_error == buffered_error);
        end else if (track_in_unpack) begin
          a_track_held :
          assert (held.beats == track_beats && u_unpack.loaded_u == track_consumed &&
              consumed_beats == track_start + BeatSeqWidth'(track_consumed) &&
              track_error == buffered_error);
        end else begin
          a_track_unpacked :
          assert (track_consumed == track_beats && track_received == track_beats &&
              consumed_beats - track_start - BeatSeqWidth'(track_beats) -
              BeatSeqWidth'(u_unpack.cmd_valid_u ? u_unpack.loaded_u : '0) <=
              BeatSeqWidth'(loaded_cmds - track_seq - 1'b1 - 4'(u_unpack.cmd_valid_u)) *
              BeatSeqWidth'(MaxBeats));
          a_track_pair :
          assert (!(last_pair_out && track_pipe == 4'(fetch_ctrl_done_valid) +
              4'(u_write.last_write)) || unpack_write_pair.error == track_error);
          a_track_last_write :
          assert (!(u_write.last_write && track_pipe == 4'(fetch_ctrl_done_valid)) ||
              u_write.error_write == track_error);
        end
      end
    end
  end

endmodule
