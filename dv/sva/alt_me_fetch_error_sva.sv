module alt_me_fetch_error_sva
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      axi_rvalid,
    input logic                      axi_rready,
    input logic [               1:0] axi_rresp,
    input logic                      fetch_ctrl_done_valid,
    input logic                      fetch_ctrl_done_error,
    // internal state
    input logic                      plan_unpack_cmd_valid,
    input logic                      plan_fifo_cmd_ready,
    input logic [BeatCountWidth-1:0] plan_unpack_beats,
    input logic                      fifo_unpack_cmd_valid,
    input logic                      unpack_fifo_cmd_ready,
    input logic                      fifo_unpack_beat_valid,
    input logic                      unpack_fifo_beat_ready
);

  localparam int unsigned SeqWidth = 4;
  localparam int unsigned Commands = 1 << SeqWidth;
  localparam int unsigned BeatSeqWidth = 16;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [BeatSeqWidth-1:0] beat_seq_t;

  logic cmd_push;
  logic cmd_load;
  logic beat_in;
  logic beat_out;

  assign cmd_push = plan_unpack_cmd_valid && plan_fifo_cmd_ready;
  assign cmd_load = fifo_unpack_cmd_valid && unpack_fifo_cmd_ready;
  assign beat_in  = axi_rvalid && axi_rready;
  assign beat_out = fifo_unpack_beat_valid && unpack_fifo_beat_ready;

  // commands numbered from their push into the command queue, beats from their arrival
  seq_t pushed_cmds;
  seq_t loaded_cmds;
  seq_t done_cmds;
  beat_seq_t pushed_beats;
  beat_seq_t received_beats;
  beat_seq_t consumed_beats;
  beat_seq_t start[Commands];
  logic [BeatCountWidth-1:0] beats[Commands];
  logic [BeatCountWidth-1:0] consumed[Commands];
  logic error[Commands];

  seq_t held_cmd;
  seq_t receive_cmd;
  logic receive_found;

  assign held_cmd = loaded_cmds - 1'b1;

  // the command whose run the arriving beat belongs to
  always_comb begin
    receive_cmd   = done_cmds;
    receive_found = 1'b0;
    for (int offset = 0; offset < Commands; offset++) begin
      seq_t command;
      command = done_cmds + seq_t'(offset);
      if (!receive_found && command != pushed_cmds && received_beats - start[command] <
          beat_seq_t'(beats[command])) begin
        receive_cmd   = command;
        receive_found = 1'b1;
      end
      if (command == pushed_cmds) break;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_cmds    <= '0;
      loaded_cmds    <= '0;
      done_cmds      <= '0;
      pushed_beats   <= '0;
      received_beats <= '0;
      consumed_beats <= '0;
    end else begin
      if (cmd_push) begin
        pushed_cmds  <= pushed_cmds + 1'b1;
        pushed_beats <= pushed_beats + beat_seq_t'(plan_unpack_beats);
      end
      if (cmd_load) loaded_cmds <= loaded_cmds + 1'b1;
      if (fetch_ctrl_done_valid) done_cmds <= done_cmds + 1'b1;
      if (beat_in) received_beats <= received_beats + 1'b1;
      if (beat_out) consumed_beats <= consumed_beats + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_push) begin
      start[pushed_cmds] <= pushed_beats;
      beats[pushed_cmds] <= plan_unpack_beats;
      consumed[pushed_cmds] <= '0;
      error[pushed_cmds] <= 1'b0;
    end
    if (beat_in && receive_found && axi_rresp[1]) error[receive_cmd] <= 1'b1;
    if (beat_out) consumed[held_cmd] <= consumed[held_cmd] + 1'b1;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // every beat belongs to a queued command
  a_beat_asked :
  assert property (beat_in |-> receive_found);

  a_done_has_command :
  assert property (fetch_ctrl_done_valid |-> done_cmds != loaded_cmds);

  // the unpacker takes a command once every beat of the commands before it is taken
  a_load_after_beats :
  assert property (cmd_load |-> loaded_cmds != pushed_cmds && consumed_beats == start[loaded_cmds]);

  // it takes only the beats of the command it holds, in order
  a_beat_of_command :
  assert property (beat_out |-> loaded_cmds != done_cmds &&
      consumed[held_cmd] != beats[held_cmd] &&
      consumed_beats == start[held_cmd] + beat_seq_t'(consumed[held_cmd]));

  // done ends the command after all its beats, flagged when any of them had an error
  a_done_after_beats :
  assert property (fetch_ctrl_done_valid |-> consumed[done_cmds] == beats[done_cmds]);

  a_done_error :
  assert property (fetch_ctrl_done_valid |-> fetch_ctrl_done_error == error[done_cmds]);

  c_error_done :
  cover property (fetch_ctrl_done_valid && fetch_ctrl_done_error);

endmodule

bind alt_me_fetch alt_me_fetch_error_sva u_alt_me_fetch_error_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .axi_rvalid            (axi_rvalid),
    .axi_rready            (axi_rready),
    .axi_rresp             (axi_rresp),
    .fetch_ctrl_done_valid (fetch_ctrl_done_valid),
    .fetch_ctrl_done_error (fetch_ctrl_done_error),
    .plan_unpack_cmd_valid (plan_unpack_cmd_valid),
    .plan_fifo_cmd_ready   (plan_fifo_cmd_ready),
    .plan_unpack_beats     (plan_unpack_cmd.beats),
    .fifo_unpack_cmd_valid (fifo_unpack_cmd_valid),
    .unpack_fifo_cmd_ready (unpack_fifo_cmd_ready),
    .fifo_unpack_beat_valid(fifo_unpack_beat_valid),
    .unpack_fifo_beat_ready(unpack_fifo_beat_ready)
);
