`timescale 1ns / 1ps

module alt_me_reset_x_tb;

  import alt_me_pkg::*;

  localparam int ResetCycles = 4;
  localparam int CheckCycles = 40;

  // the third edge after rst_n rises sets apb_pready
  localparam int ReadyCycle = 3;

  logic clk;
  logic rst_n;
  logic test_en;
  logic irq;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [AxiIdWidth-1:0] axi_arid;
  logic [AddrWidth-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_arvalid;
  logic axi_arready;
  logic [AxiIdWidth-1:0] axi_rid;
  logic [AxiDataWidth-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic res_valid;
  logic res_ready;
  logic [ResultWidth-1:0] res_data;
  logic res_last;

  int cycle;
  int failures;
  int unknown_cycles[string];

  alt_me_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .irq(irq),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arqos(axi_arqos),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .res_last(res_last)
  );

  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  // an unknown signal is reported at its first cycle, counted from the rise of rst_n
  `define ALT_KNOWN_AS(signal, name) \
  if ($isunknown(signal)) begin \
    if (!unknown_cycles.exists(name)) begin \
      $error("%s is %b, %0d cycles after rst_n rose", name, signal, cycle); \
      unknown_cycles[name] = 0; \
    end \
    unknown_cycles[name]++; \
    failures++; \
  end

  `define ALT_KNOWN(signal) `ALT_KNOWN_AS(signal, `"signal`")

  `define ALT_EQUAL(signal, value) \
  if (signal !== value) begin \
    $error("%s is %b, %0d cycles after rst_n rose, expected %b", `"signal`", signal, cycle, value); \
    failures++; \
  end

  // top-level control and fixed outputs
  task automatic check_top();
    `ALT_KNOWN(irq)
    `ALT_KNOWN(apb_pready)
    `ALT_KNOWN(apb_pslverr)
    `ALT_KNOWN(axi_arvalid)
    `ALT_KNOWN(axi_rready)
    `ALT_KNOWN(res_valid)
    `ALT_KNOWN(res_last)
    `ALT_EQUAL(axi_arid, '0)
    `ALT_EQUAL(axi_arsize, 3'd5)
    `ALT_EQUAL(axi_arburst, 2'b01)
    `ALT_EQUAL(axi_arlock, 1'b0)
    `ALT_EQUAL(axi_arcache, 4'b0011)
    `ALT_EQUAL(axi_arprot, 3'b000)
    `ALT_EQUAL(axi_arqos, 4'd0)
  endtask

  // handshakes between the units
  task automatic check_units();
`ifndef ALT_NETLIST_SHELL
    `ALT_KNOWN(dut.rst_sync_n)
    `ALT_KNOWN(dut.regs_ctrl_desc_valid)
    `ALT_KNOWN(dut.regs_ctrl_stop)
    `ALT_KNOWN(dut.ctrl_regs_desc_ready)
    `ALT_KNOWN(dut.ctrl_regs_idle)
    `ALT_KNOWN(dut.ctrl_fetch_cmd_valid)
    `ALT_KNOWN(dut.fetch_ctrl_cmd_ready)
    `ALT_KNOWN(dut.fetch_ctrl_done_valid)
    `ALT_KNOWN(dut.fetch_win_wr_valid)
    `ALT_KNOWN(dut.fetch_cur_wr_valid)
    `ALT_KNOWN(dut.ctrl_eng_start_valid)
    `ALT_KNOWN(dut.eng_ctrl_win_release_valid)
    `ALT_KNOWN(dut.eng_ctrl_done_valid)
    `ALT_KNOWN(dut.fme_part_result_valid)
    `ALT_KNOWN(dut.ctrl_part_job_valid)
    `ALT_KNOWN(dut.part_ctrl_job_ready)
    `ALT_KNOWN(dut.part_ctrl_done_valid)
    `ALT_KNOWN(dut.part_regs_done_valid)
`else
    // the shell netlist keeps the clusters and stores as instances with escaped names
    `ALT_KNOWN(dut.\g_engine[0].u_cluster .ctrl_eng_start_valid)
    `ALT_KNOWN(dut.\g_engine[0].u_win_store .fetch_win_wr_valid)
    `ALT_KNOWN(dut.\g_engine[0].u_cur_store .fetch_cur_wr_valid)
`endif
  endtask

  // store reads and cluster handshakes of every engine
  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    always @(negedge clk) begin
      if (rst_n === 1'b1) begin
`ifndef ALT_NETLIST_SHELL
        for (int bank = 0; bank < WinBanks; bank++) begin
          `ALT_KNOWN_AS(dut.g_engine[engine].eng_win_rd[bank].valid, $sformatf(
                        "eng_win_rd[%0d].valid of engine %0d", bank, engine))
        end
        `ALT_KNOWN_AS(dut.g_engine[engine].eng_cur_rd.valid, $sformatf(
                      "eng_cur_rd.valid of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].fme_cur_rd.valid, $sformatf(
                      "fme_cur_rd.valid of engine %0d", engine))
`ifndef ALT_NETLIST_CLUSTER
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.cluster_clock_enable, $sformatf(
                      "cluster_clock_enable of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.eng_clock_request, $sformatf(
                      "eng_clock_request of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.interp_busy, $sformatf(
                      "interp_busy of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.fme_busy, $sformatf(
                      "fme_busy of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.eng_fme_job_valid, $sformatf(
                      "eng_fme_job_valid of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.fme_eng_job_ready, $sformatf(
                      "fme_eng_job_ready of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.eng_fme_block_valid, $sformatf(
                      "eng_fme_block_valid of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.fme_eng_done_valid, $sformatf(
                      "fme_eng_done_valid of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.interp_cost_job_valid, $sformatf(
                      "interp_cost_job_valid of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.cost_interp_job_ready, $sformatf(
                      "cost_interp_job_ready of engine %0d", engine))
        `ALT_KNOWN_AS(dut.g_engine[engine].u_cluster.interp_cost_row_valid, $sformatf(
                      "interp_cost_row_valid of engine %0d", engine))
`endif
`endif
      end
    end
  end

  initial begin
    failures = 0;
    cycle = -ResetCycles;
    test_en = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    axi_arready = 1'b1;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    axi_rvalid = 1'b0;
    res_ready = 1'b1;

    // reset from unknown state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    `ALT_EQUAL(apb_pready, 1'b0)
    `ALT_EQUAL(axi_arvalid, 1'b0)
    `ALT_EQUAL(axi_rready, 1'b0)
    `ALT_EQUAL(res_valid, 1'b0)
    `ALT_EQUAL(irq, 1'b0)

    // release between edges and watch every cycle
    rst_n = 1'b1;
    for (cycle = 0; cycle < CheckCycles; cycle++) begin
      check_top();
      check_units();
      if (cycle < ReadyCycle) begin
        `ALT_EQUAL(apb_pready, 1'b0)
      end
      @(negedge clk);
    end

    // idle after reset
    `ALT_EQUAL(apb_pready, 1'b1)
    `ALT_EQUAL(axi_arvalid, 1'b0)
    `ALT_EQUAL(res_valid, 1'b0)
    `ALT_EQUAL(irq, 1'b0)

    foreach (unknown_cycles[name]) begin
      $display("unknown %s in %0d of %0d cycles", name, unknown_cycles[name], CheckCycles);
    end
    if (failures == 0) $display("reset from X: every control output known");
    else $error("reset from X: %0d failures", failures);
    $finish;
  end

endmodule
