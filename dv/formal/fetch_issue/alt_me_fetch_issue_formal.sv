module alt_me_fetch_issue_formal
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       plan_issue_run_valid,
    input fetch_run_t plan_issue_run,
    input logic       axi_arready,
    input logic       axi_rvalid,
    input logic       axi_rready,
    input logic       axi_rlast
);

  localparam int unsigned CountWidth = 8;

  logic                 issue_plan_run_ready;
  logic [AddrWidth-1:0] axi_araddr;
  logic [          7:0] axi_arlen;
  logic                 axi_arvalid;

  alt_me_fetch_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .plan_issue_run_valid(plan_issue_run_valid),
      .plan_issue_run      (plan_issue_run),
      .issue_plan_run_ready(issue_plan_run_ready),
      .axi_araddr          (axi_araddr),
      .axi_arlen           (axi_arlen),
      .axi_arvalid         (axi_arvalid),
      .axi_arready         (axi_arready),
      .axi_rvalid          (axi_rvalid),
      .axi_rready          (axi_rready),
      .axi_rlast           (axi_rlast)
  );

  // start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  // bursts accepted and not yet finished
  logic ar_taken;
  logic burst_done;
  logic run_taken;
  logic [CountWidth-1:0] outstanding;

  assign ar_taken   = axi_arvalid && axi_arready;
  assign burst_done = axi_rvalid && axi_rready && axi_rlast;
  assign run_taken  = plan_issue_run_valid && issue_plan_run_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (ar_taken != burst_done) begin
      outstanding <= ar_taken ? outstanding + 1'b1 : outstanding - 1'b1;
    end
  end

  // the plan never hands over an empty run, and the memory ends only bursts it has accepted
  always_comb begin
    if (first) assume (!rst_n);
    if (rst_n && plan_issue_run_valid) assume (plan_issue_run.beats != '0);
    if (rst_n && burst_done) assume (outstanding != '0);
  end

  // address channel as last offered
  logic                 ar_waiting;
  logic [AddrWidth-1:0] ar_waiting_addr;
  logic [          7:0] ar_waiting_len;
  logic                 ar_new;
  logic [         12:0] burst_end;
  logic [          8:0] burst_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
    end else begin
      ar_waiting <= axi_arvalid && !axi_arready;
    end
  end

  always_ff @(posedge clk) begin
    ar_waiting_addr <= axi_araddr;
    ar_waiting_len  <= axi_arlen;
  end

  assign ar_new = axi_arvalid && !ar_waiting;
  assign burst_beats = 9'(axi_arlen) + 9'd1;
  assign burst_end = 13'(axi_araddr[11:0]) + 13'(burst_beats * 9'(AxiBeatBytes));

  // beats of the current run not yet offered, and where the next burst must start
  logic [BeatCountWidth-1:0] run_left;
  logic [ BeatAddrWidth-1:0] run_next;
  logic [BeatCountWidth-1:0] run_left_after;
  logic [ BeatAddrWidth-1:0] run_next_after;

  assign run_left_after = run_left - (ar_new ? BeatCountWidth'(burst_beats) : '0);
  assign run_next_after = run_next + (ar_new ? BeatAddrWidth'(burst_beats) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_left <= '0;
      run_next <= '0;
    end else if (run_taken) begin
      run_left <= plan_issue_run.beats;
      run_next <= plan_issue_run.beat_addr;
    end else begin
      run_left <= run_left_after;
      run_next <= run_next_after;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_outstanding : assert (outstanding <= CountWidth'(AxiMaxOutstanding));
      a_ar_held :
      assert (!ar_waiting ||
          (axi_arvalid && axi_araddr == ar_waiting_addr && axi_arlen == ar_waiting_len));
      a_ar_length : assert (!axi_arvalid || axi_arlen < 8'(AxiMaxBurst));
      a_ar_aligned : assert (!axi_arvalid || axi_araddr[BeatOffsetWidth-1:0] == '0);
      a_ar_within_page : assert (!axi_arvalid || burst_end <= 13'(PageBytes));
      a_burst_in_run :
      assert (!ar_new ||
          (9'(run_left) >= burst_beats && axi_araddr[AddrWidth-1:BeatOffsetWidth] == run_next));
      a_run_complete : assert (!run_taken || run_left_after == '0);
    end
  end

  // reachability of eight bursts outstanding, a stalled address and a run cut at a page end
  logic seen_eight;
  logic seen_stall;
  logic seen_page_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_eight <= 1'b0;
      seen_stall <= 1'b0;
      seen_page_cut <= 1'b0;
    end else begin
      if (outstanding == CountWidth'(AxiMaxOutstanding)) seen_eight <= 1'b1;
      if (ar_waiting) seen_stall <= 1'b1;
      if (ar_new && burst_end == 13'(PageBytes) && run_left_after != '0 && axi_arlen != 8'd15) begin
        seen_page_cut <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_cases : cover (seen_eight && seen_stall && seen_page_cut);
    end
  end

  // internal state, for the induction
  always_comb begin
    if (rst_n) begin
      a_count_internal :
      assert (CountWidth'(u_issue.outstanding_i) == outstanding + CountWidth'(axi_arvalid));
      a_count_internal_range :
      assert (u_issue.outstanding_i <= OutstandingWidth'(AxiMaxOutstanding));
      a_left_internal : assert (run_left_after == (u_issue.busy_i ? u_issue.left_i : '0));
      a_next_internal :
      assert (!u_issue.busy_i || run_next_after == {u_issue.page_i, u_issue.index_i});
      a_busy_internal : assert (!u_issue.busy_i || u_issue.left_i != '0);
    end
  end

endmodule
