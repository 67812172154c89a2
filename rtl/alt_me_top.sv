module alt_me_top
  import alt_me_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic test_en,
    output logic irq,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    output logic [AxiIdWidth-1:0] axi_arid,
    output logic [AddrWidth-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arlock,
    output logic [3:0] axi_arcache,
    output logic [2:0] axi_arprot,
    output logic [3:0] axi_arqos,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [AxiIdWidth-1:0] axi_rid,
    input logic [AxiDataWidth-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready,

    output logic res_valid,
    input logic res_ready,
    output logic [ResultWidth-1:0] res_data,
    output logic res_last
);

  logic rst_sync_n;

  // job and register unit
  logic regs_ctrl_desc_valid;
  me_desc_t regs_ctrl_desc;
  logic ctrl_regs_desc_ready;
  logic regs_ctrl_stop;
  logic ctrl_regs_idle;

  // fetch
  logic ctrl_fetch_cmd_valid;
  me_fetch_cmd_t ctrl_fetch_cmd;
  logic fetch_ctrl_cmd_ready;
  logic fetch_ctrl_done_valid;
  logic fetch_ctrl_done_error;
  logic fetch_win_wr_valid;
  me_win_wr_t fetch_win_wr;
  logic fetch_cur_wr_valid;
  me_cur_wr_t fetch_cur_wr;

  // engine clusters
  logic ctrl_eng_start_valid;
  me_ctu_job_t ctrl_eng_job;
  logic [Engines-1:0] eng_ctrl_win_release_valid;
  logic [Engines-1:0] eng_ctrl_win_release_slot;
  logic [Engines-1:0] eng_ctrl_done_valid;
  logic [Engines-1:0] eng_ctrl_done_slot;
  logic [Engines-1:0] fme_part_result_valid;
  me_pu_result_t [Engines-1:0] fme_part_result;

  // partition
  logic ctrl_part_job_valid;
  me_part_job_t ctrl_part_job;
  logic part_ctrl_job_ready;
  logic part_ctrl_done_valid;
  logic part_ctrl_done_bad;
  logic part_ctrl_done_slot;
  logic part_regs_done_valid;
  logic part_regs_done_error;

  alt_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  alt_me_regs u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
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
      .regs_ctrl_desc_valid(regs_ctrl_desc_valid),
      .regs_ctrl_desc(regs_ctrl_desc),
      .ctrl_regs_desc_ready(ctrl_regs_desc_ready),
      .regs_ctrl_stop(regs_ctrl_stop),
      .ctrl_regs_idle(ctrl_regs_idle),
      .part_regs_done_valid(part_regs_done_valid),
      .part_regs_done_error(part_regs_done_error),
      .irq(irq)
  );

  alt_me_ctu_ctrl u_ctu_ctrl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .regs_ctrl_desc_valid(regs_ctrl_desc_valid),
      .regs_ctrl_desc(regs_ctrl_desc),
      .ctrl_regs_desc_ready(ctrl_regs_desc_ready),
      .regs_ctrl_stop(regs_ctrl_stop),
      .ctrl_regs_idle(ctrl_regs_idle),
      .ctrl_fetch_cmd_valid(ctrl_fetch_cmd_valid),
      .ctrl_fetch_cmd(ctrl_fetch_cmd),
      .fetch_ctrl_cmd_ready(fetch_ctrl_cmd_ready),
      .fetch_ctrl_done_valid(fetch_ctrl_done_valid),
      .fetch_ctrl_done_error(fetch_ctrl_done_error),
      .ctrl_eng_start_valid(ctrl_eng_start_valid),
      .ctrl_eng_job(ctrl_eng_job),
      .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid),
      .eng_ctrl_win_release_slot(eng_ctrl_win_release_slot),
      .eng_ctrl_done_valid(eng_ctrl_done_valid),
      .eng_ctrl_done_slot(eng_ctrl_done_slot),
      .ctrl_part_job_valid(ctrl_part_job_valid),
      .ctrl_part_job(ctrl_part_job),
      .part_ctrl_job_ready(part_ctrl_job_ready),
      .part_ctrl_done_valid(part_ctrl_done_valid),
      .part_ctrl_done_bad(part_ctrl_done_bad),
      .part_ctrl_done_slot(part_ctrl_done_slot)
  );

  alt_me_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_fetch_cmd_valid(ctrl_fetch_cmd_valid),
      .ctrl_fetch_cmd(ctrl_fetch_cmd),
      .fetch_ctrl_cmd_ready(fetch_ctrl_cmd_ready),
      .fetch_ctrl_done_valid(fetch_ctrl_done_valid),
      .fetch_ctrl_done_error(fetch_ctrl_done_error),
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
      .fetch_win_wr_valid(fetch_win_wr_valid),
      .fetch_win_wr(fetch_win_wr),
      .fetch_cur_wr_valid(fetch_cur_wr_valid),
      .fetch_cur_wr(fetch_cur_wr)
  );

  // engine clusters with their own window and current replicas
  for (genvar e = 0; e < Engines; e++) begin : g_engine
    localparam int unsigned N = engine_pu_size(e);
    localparam int unsigned Part = engine_part(e);

    // an 8x8 engine reaches only the window rows around its quadrant
    localparam int unsigned RowFirst = N == 8 ? alt_me_tz_pkg::quadrant_row_first(Part) : 0;
    localparam int unsigned RowCount = N == 8 ? alt_me_tz_pkg::quadrant_row_count() : WinRows;

    me_win_rd_t [WinBanks-1:0] eng_win_rd;
    logic [WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data;
    me_cur_rd_t eng_cur_rd;
    logic [N*SampleWidth-1:0] cur_eng_data;
    me_cur_rd_t fme_cur_rd;
    logic [N*SampleWidth-1:0] cur_fme_data;

    alt_me_win_store #(
        .N(N),
        .RowFirst(RowFirst),
        .RowCount(RowCount)
    ) u_win_store (
        .clk(clk),
        .rst_n(rst_sync_n),
        .fetch_win_wr_valid(fetch_win_wr_valid),
        .fetch_win_wr(fetch_win_wr),
        .eng_win_rd(eng_win_rd),
        .win_eng_data(win_eng_data)
    );

    alt_me_cur_store #(
        .N(N)
    ) u_cur_store (
        .clk(clk),
        .rst_n(rst_sync_n),
        .fetch_cur_wr_valid(fetch_cur_wr_valid),
        .fetch_cur_wr(fetch_cur_wr),
        .eng_cur_rd(eng_cur_rd),
        .cur_eng_data(cur_eng_data),
        .fme_cur_rd(fme_cur_rd),
        .cur_fme_data(cur_fme_data)
    );

    alt_me_cluster #(
        .N(N),
        .Part(Part)
    ) u_cluster (
        .clk(clk),
        .rst_n(rst_sync_n),
        .test_en(test_en),
        .ctrl_eng_start_valid(ctrl_eng_start_valid),
        .ctrl_eng_job(ctrl_eng_job),
        .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid[e]),
        .eng_ctrl_win_release_slot(eng_ctrl_win_release_slot[e]),
        .eng_ctrl_done_valid(eng_ctrl_done_valid[e]),
        .eng_ctrl_done_slot(eng_ctrl_done_slot[e]),
        .eng_win_rd(eng_win_rd),
        .win_eng_data(win_eng_data),
        .eng_cur_rd(eng_cur_rd),
        .cur_eng_data(cur_eng_data),
        .fme_cur_rd(fme_cur_rd),
        .cur_fme_data(cur_fme_data),
        .fme_part_result_valid(fme_part_result_valid[e]),
        .fme_part_result(fme_part_result[e])
    );
  end

  alt_me_partition u_partition (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_part_job_valid(ctrl_part_job_valid),
      .ctrl_part_job(ctrl_part_job),
      .part_ctrl_job_ready(part_ctrl_job_ready),
      .fme_part_result_valid(fme_part_result_valid),
      .fme_part_result(fme_part_result),
      .eng_part_done_valid(eng_ctrl_done_valid),
      .eng_part_done_slot(eng_ctrl_done_slot),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .res_last(res_last),
      .part_ctrl_done_valid(part_ctrl_done_valid),
      .part_ctrl_done_bad(part_ctrl_done_bad),
      .part_ctrl_done_slot(part_ctrl_done_slot),
      .part_regs_done_valid(part_regs_done_valid),
      .part_regs_done_error(part_regs_done_error)
  );

endmodule
