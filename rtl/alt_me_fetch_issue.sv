module alt_me_fetch_issue
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       plan_issue_run_valid,
    input  fetch_run_t                 plan_issue_run,
    output logic                       issue_plan_run_ready,
    output logic       [AddrWidth-1:0] axi_araddr,
    output logic       [          7:0] axi_arlen,
    output logic                       axi_arvalid,
    input  logic                       axi_arready,
    input  logic                       axi_rvalid,
    input  logic                       axi_rready,
    input  logic                       axi_rlast
);

  localparam int unsigned PageAddrWidth = BeatAddrWidth - PageBeatWidth;
  localparam int unsigned BurstWidth = $clog2(AxiMaxBurst + 1);

  logic busy_i;
  logic [PageAddrWidth-1:0] page_i;
  logic [PageBeatWidth-1:0] index_i;
  logic [BeatCountWidth-1:0] left_i;
  logic [OutstandingWidth-1:0] outstanding_i;

  logic start_i;
  logic send_i;
  logic burst_done_i;
  logic [PageBeatWidth:0] page_left_i;
  logic [BurstWidth-1:0] burst_beats_i;
  logic [PageBeatWidth:0] index_sum_i;

  // burst size, limited by the run and the 4 KB page
  assign page_left_i = (PageBeatWidth + 1)'(PageBeats) - (PageBeatWidth + 1)'(index_i);

  always_comb begin
    burst_beats_i = BurstWidth'(AxiMaxBurst);
    if (left_i < BeatCountWidth'(burst_beats_i)) burst_beats_i = BurstWidth'(left_i);
    if (page_left_i < (PageBeatWidth + 1)'(burst_beats_i)) burst_beats_i = BurstWidth'(page_left_i);
  end

  assign index_sum_i = (PageBeatWidth + 1)'(index_i) + (PageBeatWidth + 1)'(burst_beats_i);

  // the address register counts as outstanding from the cycle it is loaded
  assign issue_plan_run_ready = !busy_i;
  assign start_i = plan_issue_run_valid && !busy_i;
  assign send_i = busy_i && (!axi_arvalid || axi_arready) &&
      outstanding_i < OutstandingWidth'(AxiMaxOutstanding);
  assign burst_done_i = axi_rvalid && axi_rready && axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_i <= 1'b0;
    end else if (start_i || send_i) begin
      busy_i <= start_i || left_i != BeatCountWidth'(burst_beats_i);
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      {page_i, index_i} <= plan_issue_run.beat_addr;
      left_i <= plan_issue_run.beats;
    end else if (send_i) begin
      page_i  <= page_i + PageAddrWidth'(index_sum_i[PageBeatWidth]);
      index_i <= index_sum_i[PageBeatWidth-1:0];
      left_i  <= left_i - BeatCountWidth'(burst_beats_i);
    end
  end

  // address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid <= 1'b0;
    end else if (send_i || axi_arready) begin
      axi_arvalid <= send_i;
    end
  end

  always_ff @(posedge clk) begin
    if (send_i) begin
      axi_araddr <= {page_i, index_i, BeatOffsetWidth'(0)};
      axi_arlen  <= 8'(burst_beats_i - 1'b1);
    end
  end

  // bursts in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_i <= '0;
    end else if (send_i != burst_done_i) begin
      outstanding_i <= send_i ? outstanding_i + 1'b1 : outstanding_i - 1'b1;
    end
  end

endmodule
