module alt_me_fetch_sva
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctrl_fetch_cmd_valid,
    input me_fetch_cmd_t                  ctrl_fetch_cmd,
    input logic                           fetch_ctrl_cmd_ready,
    input logic                           fetch_ctrl_done_valid,
    input logic                           fetch_ctrl_done_error,
    input logic          [AxiIdWidth-1:0] axi_arid,
    input logic          [ AddrWidth-1:0] axi_araddr,
    input logic          [           7:0] axi_arlen,
    input logic          [           2:0] axi_arsize,
    input logic          [           1:0] axi_arburst,
    input logic                           axi_arlock,
    input logic          [           3:0] axi_arcache,
    input logic          [           2:0] axi_arprot,
    input logic          [           3:0] axi_arqos,
    input logic                           axi_arvalid,
    input logic                           axi_arready,
    input logic                           axi_rlast,
    input logic                           axi_rvalid,
    input logic                           axi_rready,
    input logic                           fetch_win_wr_valid,
    input me_win_wr_t                     fetch_win_wr,
    input logic                           fetch_cur_wr_valid,
    input me_cur_wr_t                     fetch_cur_wr,
    // internal state
    input logic                           plan_issue_run_valid,
    input fetch_run_t                     plan_issue_run,
    input logic                           issue_plan_run_ready
);

  localparam int unsigned CountWidth = 16;
  localparam int unsigned PageBytes = 4096;

  logic ar_taken;
  logic burst_done;
  logic cmd_taken;
  logic [CountWidth-1:0] outstanding;
  logic [CountWidth-1:0] pending;
  logic [12:0] burst_end;

  assign ar_taken   = axi_arvalid && axi_arready;
  assign burst_done = axi_rvalid && axi_rready && axi_rlast;
  assign cmd_taken  = ctrl_fetch_cmd_valid && fetch_ctrl_cmd_ready;
  assign burst_end  = 13'(axi_araddr[11:0]) + 13'((axi_arlen + 9'd1) * AxiBeatBytes);

  // bursts accepted and not yet finished, commands accepted and not yet done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (ar_taken != burst_done) begin
      outstanding <= ar_taken ? outstanding + 1'b1 : outstanding - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (cmd_taken != fetch_ctrl_done_valid) begin
      pending <= cmd_taken ? pending + 1'b1 : pending - 1'b1;
    end
  end

  // beats of the current run not yet requested, and where its next burst starts
  logic ar_waiting;
  logic ar_new;
  logic run_taken;
  logic [8:0] burst_beats;
  logic [BeatCountWidth-1:0] run_left;
  logic [BeatAddrWidth-1:0] run_next;
  logic [BeatCountWidth-1:0] run_left_after;

  assign ar_new = axi_arvalid && !ar_waiting;
  assign run_taken = plan_issue_run_valid && issue_plan_run_ready;
  assign burst_beats = 9'(axi_arlen) + 9'd1;
  assign run_left_after = run_left - (ar_new ? BeatCountWidth'(burst_beats) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      run_left   <= '0;
      run_next   <= '0;
    end else begin
      ar_waiting <= axi_arvalid && !axi_arready;
      if (run_taken) begin
        run_left <= plan_issue_run.beats;
        run_next <= plan_issue_run.beat_addr;
      end else begin
        run_left <= run_left_after;
        run_next <= run_next + (ar_new ? BeatAddrWidth'(burst_beats) : '0);
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  // reset holds every transfer off
  logic reset_armed;

  alt_reset_armed u_reset_armed (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(reset_armed)
  );

  a_quiet_in_reset :
  assert property (@(posedge clk) reset_armed && !rst_n |-> !axi_arvalid && !axi_rready && !fetch_ctrl_cmd_ready);

  default disable iff (!rst_n);

  // address channel
  a_ar_held :
  assert property (axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache,
               axi_arprot, axi_arqos}
  ));

  a_ar_fields :
  assert property (axi_arvalid |-> axi_arid == '0 && axi_arsize == 3'd5 && axi_arburst == 2'b01 &&
      axi_arlock == 1'b0 && axi_arcache == 4'b0011 && axi_arprot == '0 && axi_arqos == '0);

  a_ar_aligned :
  assert property (axi_arvalid |-> axi_araddr[4:0] == '0 && axi_arlen < 8'(AxiMaxBurst));

  a_ar_within_page :
  assert property (axi_arvalid |-> burst_end <= 13'(PageBytes));

  // the bursts of a run follow each other and end with it
  a_burst_in_run :
  assert property (ar_new |-> 9'(run_left) >= burst_beats &&
      axi_araddr[AddrWidth-1:BeatOffsetWidth] == run_next);

  a_run_complete :
  assert property (run_taken |-> run_left_after == '0);

  a_arvalid_known :
  assert property (!$isunknown(axi_arvalid));

  a_ar_known :
  assert property (axi_arvalid |-> !$isunknown({axi_araddr, axi_arlen}));

  a_outstanding :
  assert property (outstanding <= CountWidth'(AxiMaxOutstanding));

  a_rready_known :
  assert property (!$isunknown(axi_rready));

  // commands and completion
  a_cmd_known :
  assert property (ctrl_fetch_cmd_valid |-> !$isunknown(ctrl_fetch_cmd));

  a_done_known :
  assert property (!$isunknown({fetch_ctrl_done_valid, fetch_ctrl_cmd_ready}));

  a_done_has_command :
  assert property (fetch_ctrl_done_valid |-> pending != '0);

  a_error_with_done :
  assert property (fetch_ctrl_done_error |-> fetch_ctrl_done_valid);

  // store writes
  a_write_has_command :
  assert property (fetch_win_wr_valid || fetch_cur_wr_valid |-> pending != '0);

  a_win_write_range :
  assert property (fetch_win_wr_valid |-> fetch_win_wr.slot < WinSlotWidth'(WinSlots) &&
      fetch_win_wr.lane_valid[0] &&
      9'(fetch_win_wr.row) + 9'(fetch_win_wr.lane_valid[1]) < 9'(WinRows));

  a_win_fill_shape :
  assert property (fetch_win_wr_valid && fetch_win_wr.fill |->
                   fetch_win_wr.row % WinRowWidth'(FillRows) == '0 &&
                   fetch_win_wr.lane_valid == 2'b01);

  a_cur_write_range :
  assert property (fetch_cur_wr_valid |-> fetch_cur_wr.lane_valid[0] &&
      7'(fetch_cur_wr.row) + 7'(fetch_cur_wr.lane_valid[1]) < 7'(CtuSize));

  a_write_valid_known :
  assert property (!$isunknown({fetch_win_wr_valid, fetch_cur_wr_valid}));

  a_win_write_known :
  assert property (fetch_win_wr_valid |-> !$isunknown(fetch_win_wr));

  a_cur_write_known :
  assert property (fetch_cur_wr_valid |-> !$isunknown(fetch_cur_wr));

  c_outstanding_full :
  cover property (outstanding == CountWidth'(AxiMaxOutstanding));

  c_read_stalled :
  cover property (axi_rvalid && !axi_rready);

  c_done_error :
  cover property (fetch_ctrl_done_error);

  c_both_writes :
  cover property (fetch_win_wr_valid && fetch_cur_wr_valid);

endmodule

bind alt_me_fetch alt_me_fetch_sva u_alt_me_fetch_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_fetch_cmd_valid (ctrl_fetch_cmd_valid),
    .ctrl_fetch_cmd       (ctrl_fetch_cmd),
    .fetch_ctrl_cmd_ready (fetch_ctrl_cmd_ready),
    .fetch_ctrl_done_valid(fetch_ctrl_done_valid),
    .fetch_ctrl_done_error(fetch_ctrl_done_error),
    .axi_arid             (axi_arid),
    .axi_araddr           (axi_araddr),
    .axi_arlen            (axi_arlen),
    .axi_arsize           (axi_arsize),
    .axi_arburst          (axi_arburst),
    .axi_arlock           (axi_arlock),
    .axi_arcache          (axi_arcache),
    .axi_arprot           (axi_arprot),
    .axi_arqos            (axi_arqos),
    .axi_arvalid          (axi_arvalid),
    .axi_arready          (axi_arready),
    .axi_rlast            (axi_rlast),
    .axi_rvalid           (axi_rvalid),
    .axi_rready           (axi_rready),
    .fetch_win_wr_valid   (fetch_win_wr_valid),
    .fetch_win_wr         (fetch_win_wr),
    .fetch_cur_wr_valid   (fetch_cur_wr_valid),
    .fetch_cur_wr         (fetch_cur_wr),
    .plan_issue_run_valid (plan_issue_run_valid),
    .plan_issue_run       (plan_issue_run),
    .issue_plan_run_ready (issue_plan_run_ready)
);
