module alt_me_cover
  import alt_me_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rst_sync_n,
    input logic                            apb_psel,
    input logic                            apb_penable,
    input logic                            apb_pwrite,
    input logic          [           11:0] apb_paddr,
    input logic                            apb_pready,
    input logic                            apb_pslverr,
    input logic                            axi_arvalid,
    input logic                            axi_arready,
    input logic                            axi_rvalid,
    input logic                            axi_rready,
    input logic                            axi_rlast,
    input logic                            res_valid,
    input logic                            res_ready,
    input logic          [ResultWidth-1:0] res_data,
    input logic                            regs_ctrl_desc_valid,
    input me_desc_t                        regs_ctrl_desc,
    input logic                            ctrl_regs_desc_ready,
    input logic                            regs_ctrl_stop,
    input logic                            ctrl_regs_idle,
    input logic                            ctrl_fetch_cmd_valid,
    input me_fetch_cmd_t                   ctrl_fetch_cmd,
    input logic                            fetch_ctrl_cmd_ready,
    input logic                            fetch_ctrl_done_valid,
    input logic                            fetch_ctrl_done_error,
    input logic                            ctrl_eng_start_valid,
    input me_ctu_job_t                     ctrl_eng_job,
    input logic          [    Engines-1:0] fme_part_result_valid,
    input me_pu_result_t [    Engines-1:0] fme_part_result,
    input logic                            part_ctrl_done_valid,
    input logic                            part_ctrl_done_bad,
    input logic                            part_ctrl_done_slot
);

  localparam logic [9:0] AddrPush = 10'h01D;
  localparam int unsigned CtuQueueDepth = 16;
  localparam int unsigned CommandQueueDepth = 64;
  localparam logic [5:0] StallCycles = 6'd32;
  localparam int unsigned WindowStripes = WinWords;
  localparam int unsigned SlideStripes = 4;
  localparam int unsigned Slots = 2;
  localparam int unsigned SumWidth = CostWidth + 6;
  localparam logic [MvWidth-1:0] RangeHigh = MvWidth'(FracRange);
  localparam logic [MvWidth-1:0] RangeLow = -MvWidth'(FracRange);

  localparam logic [2:0] EdgeWhole = 3'd0;
  localparam logic [2:0] EdgeRight = 3'd1;
  localparam logic [2:0] EdgeBottom = 3'd2;
  localparam logic [2:0] EdgeCorner = 3'd3;
  localparam logic [2:0] EdgeNarrow = 3'd4;

  typedef logic [SumWidth-1:0] cost_sum_t;

  // ports
  logic apb_access;
  logic push_write;
  logic desc_pop;
  logic desc_fetched;
  logic command_accept;
  logic ar_accept;
  logic r_last_accept;
  logic beat_take;
  me_result_header_t header;
  me_result_pu_t pu_record;

  assign apb_access = apb_psel && apb_penable && apb_pready;
  assign push_write = apb_access && apb_pwrite && apb_paddr[11:2] == AddrPush;
  assign desc_pop = regs_ctrl_desc_valid && ctrl_regs_desc_ready;
  assign desc_fetched = desc_pop && !regs_ctrl_desc.bad;
  assign command_accept = ctrl_fetch_cmd_valid && fetch_ctrl_cmd_ready;
  assign ar_accept = axi_arvalid && axi_arready;
  assign r_last_accept = axi_rvalid && axi_rready && axi_rlast;
  assign beat_take = res_valid && res_ready;
  assign header = me_result_header_t'(res_data);
  assign pu_record = me_result_pu_t'(res_data);

  // descriptor shape
  logic [PicDimWidth:0] ctu_left;
  logic [PicDimWidth:0] ctu_top;
  logic [PicDimWidth:0] columns_left;
  logic [PicDimWidth:0] rows_left;
  logic right_partial;
  logic bottom_partial;
  logic interior;
  logic [2:0] desc_edge;

  assign ctu_left = (PicDimWidth + 1)'({regs_ctrl_desc.ctu_x, 6'd0});
  assign ctu_top = (PicDimWidth + 1)'({regs_ctrl_desc.ctu_y, 6'd0});
  assign columns_left = {1'b0, regs_ctrl_desc.picture.width} - ctu_left;
  assign rows_left = {1'b0, regs_ctrl_desc.picture.height} - ctu_top;
  assign right_partial = columns_left < (PicDimWidth + 1)'(CtuSize);
  assign bottom_partial = rows_left < (PicDimWidth + 1)'(CtuSize);
  assign desc_edge = columns_left <= (PicDimWidth + 1)'(WordSamples) ? EdgeNarrow :
      right_partial && bottom_partial ? EdgeCorner :
      right_partial ? EdgeRight : bottom_partial ? EdgeBottom : EdgeWhole;
  assign interior = regs_ctrl_desc.ctu_x != '0 && regs_ctrl_desc.ctu_y != '0 &&
      columns_left > (PicDimWidth + 1)'(CtuSize) && rows_left > (PicDimWidth + 1)'(CtuSize);

  // window record of the last fetched ctu
  logic record_valid_q;
  logic [AddrWidth-1:0] record_ref_base_q;
  logic [PitchWidth-1:0] record_pitch_q;
  logic [PicDimWidth-1:0] record_width_q;
  logic [PicDimWidth-1:0] record_height_q;
  logic record_bitdepth10_q;
  logic [CtuIndexWidth-1:0] record_ctu_x_q;
  logic [CtuIndexWidth-1:0] record_ctu_y_q;
  me_desc_t previous_desc_q;
  logic desc_continues;
  logic [7:0] desc_changes;

  assign desc_continues = record_valid_q &&
      record_ref_base_q == regs_ctrl_desc.picture.ref_base &&
      record_pitch_q == regs_ctrl_desc.picture.pitch &&
      record_width_q == regs_ctrl_desc.picture.width &&
      record_height_q == regs_ctrl_desc.picture.height &&
      record_bitdepth10_q == regs_ctrl_desc.mode.bitdepth10 &&
      record_ctu_y_q == regs_ctrl_desc.ctu_y && record_ctu_x_q + 1'b1 == regs_ctrl_desc.ctu_x;
  assign desc_changes = {
    previous_desc_q.mvp_x != regs_ctrl_desc.mvp_x || previous_desc_q.mvp_y != regs_ctrl_desc.mvp_y,
    previous_desc_q.lambda != regs_ctrl_desc.lambda,
    previous_desc_q.mode.nostop != regs_ctrl_desc.mode.nostop,
    previous_desc_q.mode.fme_half_quarter != regs_ctrl_desc.mode.fme_half_quarter,
    previous_desc_q.mode.fme_satd != regs_ctrl_desc.mode.fme_satd,
    previous_desc_q.mode.bitdepth10 != regs_ctrl_desc.mode.bitdepth10,
    previous_desc_q.mode.cap != regs_ctrl_desc.mode.cap,
    previous_desc_q.mode.sizes != regs_ctrl_desc.mode.sizes
  };

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      record_valid_q <= 1'b0;
      record_ref_base_q <= '0;
      record_pitch_q <= '0;
      record_width_q <= '0;
      record_height_q <= '0;
      record_bitdepth10_q <= 1'b0;
      record_ctu_x_q <= '0;
      record_ctu_y_q <= '0;
      previous_desc_q <= '0;
    end else if (desc_fetched) begin
      record_valid_q <= 1'b1;
      record_ref_base_q <= regs_ctrl_desc.picture.ref_base;
      record_pitch_q <= regs_ctrl_desc.picture.pitch;
      record_width_q <= regs_ctrl_desc.picture.width;
      record_height_q <= regs_ctrl_desc.picture.height;
      record_bitdepth10_q <= regs_ctrl_desc.mode.bitdepth10;
      record_ctu_x_q <= regs_ctrl_desc.ctu_x;
      record_ctu_y_q <= regs_ctrl_desc.ctu_y;
      previous_desc_q <= regs_ctrl_desc;
    end
  end

  // fetched ctus in order, until their window commands have been accepted
  logic ctu_continues_q[CtuQueueDepth];
  logic [$clog2(CtuQueueDepth)-1:0] ctu_head_q;
  logic [$clog2(CtuQueueDepth)-1:0] ctu_tail_q;
  logic [4:0] window_commands_q;
  logic window_accept;
  logic window_group_end;
  logic window_slide;

  assign window_accept = command_accept && ctrl_fetch_cmd.kind == FetchWindow;
  assign window_slide = ctu_continues_q[ctu_head_q];
  assign window_group_end = window_accept &&
      window_commands_q + 1'b1 == 5'(window_slide ? SlideStripes : WindowStripes);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctu_head_q <= '0;
      ctu_tail_q <= '0;
      window_commands_q <= '0;
    end else begin
      if (desc_fetched) begin
        ctu_continues_q[ctu_tail_q] <= desc_continues;
        ctu_tail_q <= ctu_tail_q + 1'b1;
      end
      if (window_group_end) begin
        ctu_head_q <= ctu_head_q + 1'b1;
        window_commands_q <= '0;
      end else if (window_accept) begin
        window_commands_q <= window_commands_q + 1'b1;
      end
    end
  end

  // fetch commands in order until done, labelled current, slide or reload
  typedef enum logic [1:0] {
    CommandCurrent,
    CommandSlide,
    CommandReload
  } command_label_e;

  command_label_e command_label_q[CommandQueueDepth];
  logic command_bitdepth10_q[CommandQueueDepth];
  logic [$clog2(CommandQueueDepth)-1:0] command_head_q;
  logic [$clog2(CommandQueueDepth)-1:0] command_tail_q;
  command_label_e done_label;
  logic done_bitdepth10;

  assign done_label = command_label_q[command_head_q];
  assign done_bitdepth10 = command_bitdepth10_q[command_head_q];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      command_head_q <= '0;
      command_tail_q <= '0;
    end else begin
      if (command_accept) begin
        command_label_q[command_tail_q] <= ctrl_fetch_cmd.kind == FetchCurrent ? CommandCurrent :
            window_slide ? CommandSlide : CommandReload;
        command_bitdepth10_q[command_tail_q] <= ctrl_fetch_cmd.bitdepth10;
        command_tail_q <= command_tail_q + 1'b1;
      end
      if (fetch_ctrl_done_valid) command_head_q <= command_head_q + 1'b1;
    end
  end

  // per slot mode, shape and pu costs
  logic ctu_whole_q[CtuQueueDepth];
  size_mask_t ctu_sizes_q[CtuQueueDepth];
  size_mask_t start_sizes;
  logic [$clog2(CtuQueueDepth)-1:0] whole_head_q;
  logic [$clog2(CtuQueueDepth)-1:0] whole_tail_q;
  me_mode_t slot_mode_q[Slots];
  logic [Slots-1:0] slot_whole_q;
  size_mask_t slot_sizes_q[Slots];
  logic [CostWidth-1:0] cost8_q[Slots][64];
  logic [CostWidth-1:0] cost16_q[Slots][16];
  logic [CostWidth-1:0] cost32_q[Slots][4];
  logic [CostWidth-1:0] cost64_q[Slots];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      whole_head_q <= '0;
      whole_tail_q <= '0;
      slot_whole_q <= '0;
    end else begin
      if (desc_fetched) begin
        ctu_whole_q[whole_tail_q] <= !right_partial && !bottom_partial;
        ctu_sizes_q[whole_tail_q] <= regs_ctrl_desc.mode.sizes;
        whole_tail_q <= whole_tail_q + 1'b1;
      end
      if (ctrl_eng_start_valid) begin
        slot_whole_q[ctrl_eng_job.slot] <= ctu_whole_q[whole_head_q];
        slot_sizes_q[ctrl_eng_job.slot] <= start_sizes;
        whole_head_q <= whole_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_eng_start_valid) slot_mode_q[ctrl_eng_job.slot] <= ctrl_eng_job.mode;
    for (int engine = 0; engine < Engines; engine++) begin
      if (fme_part_result_valid[engine]) begin
        case (fme_part_result[engine].size)
          Size8:
          cost8_q[fme_part_result[engine].slot][fme_part_result[engine].pu_index] <=
              fme_part_result[engine].cost;
          Size16:
          cost16_q[fme_part_result[engine].slot][fme_part_result[engine].pu_index[3:0]] <=
              fme_part_result[engine].cost;
          Size32:
          cost32_q[fme_part_result[engine].slot][fme_part_result[engine].pu_index[1:0]] <=
              fme_part_result[engine].cost;
          default: cost64_q[fme_part_result[engine].slot] <= fme_part_result[engine].cost;
        endcase
      end
    end
  end

  // bottom-up merge of a whole ctu
  size_mask_t done_sizes;
  cost_sum_t best8[64];
  cost_sum_t best16[16];
  cost_sum_t best32[4];
  cost_sum_t best64;
  logic [2:0] merge_tie;

  assign start_sizes = ctu_sizes_q[whole_head_q];
  assign done_sizes  = slot_sizes_q[part_ctrl_done_slot];

  always_comb begin
    cost_sum_t split;
    merge_tie = '0;
    for (int block = 0; block < 64; block++) begin
      best8[block] = cost_sum_t'(cost8_q[part_ctrl_done_slot][block]);
    end
    for (int block = 0; block < 16; block++) begin
      split = best8[4*block] + best8[4*block+1] + best8[4*block+2] + best8[4*block+3];
      best16[block] = split;
      if (done_sizes[1]) begin
        best16[block] = cost_sum_t'(cost16_q[part_ctrl_done_slot][block]);
        if (done_sizes[0] && split == best16[block]) merge_tie[0] = 1'b1;
        if (done_sizes[0] && split < best16[block]) best16[block] = split;
      end
    end
    for (int block = 0; block < 4; block++) begin
      split = best16[4*block] + best16[4*block+1] + best16[4*block+2] + best16[4*block+3];
      best32[block] = split;
      if (done_sizes[2]) begin
        best32[block] = cost_sum_t'(cost32_q[part_ctrl_done_slot][block]);
        if (done_sizes[1:0] != '0 && split == best32[block]) merge_tie[1] = 1'b1;
        if (done_sizes[1:0] != '0 && split < best32[block]) best32[block] = split;
      end
    end
    split  = best32[0] + best32[1] + best32[2] + best32[3];
    best64 = cost_sum_t'(cost64_q[part_ctrl_done_slot]);
    if (done_sizes[3] && done_sizes[2:0] != '0 && split == best64) merge_tie[2] = 1'b1;
  end

  // bursts outstanding and result stalls
  logic [3:0] outstanding_q;
  logic [5:0] stall_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      outstanding_q <= '0;
      stall_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 4'(ar_accept) - 4'(r_last_accept);
      if (!res_valid || res_ready) stall_q <= '0;
      else if (stall_q != StallCycles) stall_q <= stall_q + 1'b1;
    end
  end

  // traffic at the edge of an external reset
  logic reset_armed;
  logic rst_n_q;
  logic outstanding_before_q;
  logic res_valid_before_q;

  alt_reset_armed u_reset_armed (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(reset_armed)
  );

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    outstanding_before_q <= outstanding_q != '0;
    res_valid_before_q <= res_valid;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_sync_n);

  // ctu and window shapes
  c_ctu_interior :
  cover property (desc_fetched && interior);

  c_ctu_top_left :
  cover property (desc_fetched && regs_ctrl_desc.ctu_x == '0 && regs_ctrl_desc.ctu_y == '0);

  c_ctu_bottom_right :
  cover property (desc_fetched && columns_left <= (PicDimWidth + 1)'(CtuSize) &&
                  rows_left <= (PicDimWidth + 1)'(CtuSize));

  c_ctu_one_stripe :
  cover property (desc_fetched && columns_left == (PicDimWidth + 1)'(WordSamples));

  c_ctu_forced :
  cover property (ctrl_eng_start_valid &&
                  ((ctrl_eng_job.search.map8 != '0 && !start_sizes[0]) ||
                   (ctrl_eng_job.search.map16 != '0 && !start_sizes[1]) ||
                   (ctrl_eng_job.search.map32 != '0 && !start_sizes[2])));

  // descriptors and queue
  c_desc_invalid :
  cover property (desc_pop && regs_ctrl_desc.bad);

  c_desc_slide :
  cover property (desc_fetched && desc_continues);

  c_queue_full_push :
  cover property (push_write && apb_pslverr);

  c_push_with_pop :
  cover property (push_write && !apb_pslverr && desc_pop);

  c_stop_held :
  cover property (regs_ctrl_stop && regs_ctrl_desc_valid && ctrl_regs_idle);

  // read errors
  c_error_flag_streamed :
  cover property (beat_take && header.is_header && header.read_error);

  // search stop
  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    me_mode_t mode;
    assign mode = slot_mode_q[fme_part_result[engine].slot];

    c_nostop_at_cap :
    cover property (fme_part_result_valid[engine] && mode.nostop &&
                    fme_part_result[engine].charged == mode.cap);

    c_cap_reached :
    cover property (fme_part_result_valid[engine] && !mode.nostop &&
                    fme_part_result[engine].charged == mode.cap);

    c_stopped_early :
    cover property (fme_part_result_valid[engine] && fme_part_result[engine].charged < mode.cap);
  end

  // partition merge ties, own against split, on a whole ctu
  c_tie_16 :
  cover property (part_ctrl_done_valid && !part_ctrl_done_bad &&
                  slot_whole_q[part_ctrl_done_slot] && merge_tie[0]);

  c_tie_32 :
  cover property (part_ctrl_done_valid && !part_ctrl_done_bad &&
                  slot_whole_q[part_ctrl_done_slot] && merge_tie[1]);

  c_tie_64 :
  cover property (part_ctrl_done_valid && !part_ctrl_done_bad &&
                  slot_whole_q[part_ctrl_done_slot] && merge_tie[2]);

  // vectors
  c_vector_at_range :
  cover property (beat_take && !pu_record.is_header &&
                  (pu_record.mv_x == RangeHigh || pu_record.mv_x == RangeLow ||
                   pu_record.mv_y == RangeHigh || pu_record.mv_y == RangeLow));

  c_vector_quarter :
  cover property (beat_take && !pu_record.is_header && pu_record.mv_x[0] && pu_record.mv_y[0]);

  // memory and result stream
  c_eight_outstanding :
  cover property (outstanding_q == 4'(AxiMaxOutstanding));

  c_result_stall :
  cover property (stall_q == StallCycles);

  // external reset in traffic
  c_reset_with_bursts :
  cover property (disable iff (1'b0) reset_armed && rst_n_q && !rst_n && outstanding_before_q);

  c_reset_with_result :
  cover property (disable iff (1'b0) reset_armed && rst_n_q && !rst_n && res_valid_before_q);

  c_apb_after_reset :
  cover property (disable iff (1'b0) reset_armed && !rst_n_q && rst_n && apb_psel);

  // Each valid descriptor is sampled as it leaves the queue for the ctu controller. Crosses are
  // plain, so a cross bin that no descriptor can reach is excluded by name in the coverage
  // exclusions.
  covergroup cg_desc @(posedge clk iff (rst_sync_n && desc_fetched));
    cp_sizes: coverpoint regs_ctrl_desc.mode.sizes {
      bins sizes_8_16 = {4'b0011};
      bins sizes_8_32 = {4'b0101};
      bins sizes_16_32 = {4'b0110};
      bins sizes_8_16_32 = {4'b0111};
      bins sizes_8_64 = {4'b1001};
      bins sizes_16_64 = {4'b1010};
      bins sizes_8_16_64 = {4'b1011};
      bins sizes_32_64 = {4'b1100};
      bins sizes_8_32_64 = {4'b1101};
      bins sizes_16_32_64 = {4'b1110};
      bins sizes_all = {4'b1111};
    }
    cp_cap: coverpoint regs_ctrl_desc.mode.cap {
      bins cap_1 = {1};
      bins cap_2 = {2};
      bins cap_16 = {16};
      bins cap_17 = {17};
      bins cap_239 = {CapMax - 1};
      bins cap_240 = {CapMax};
    }
    cp_nostop: coverpoint regs_ctrl_desc.mode.nostop {bins stops = {1'b0}; bins nostop = {1'b1};}
    cp_depth: coverpoint regs_ctrl_desc.mode.bitdepth10 {
      bins bits_8 = {1'b0}; bins bits_10 = {1'b1};
    }
    cp_metric: coverpoint regs_ctrl_desc.mode.fme_satd {bins sad = {1'b0}; bins satd = {1'b1};}
    cp_search: coverpoint regs_ctrl_desc.mode.fme_half_quarter {
      bins all_48 = {1'b0}; bins half_quarter = {1'b1};
    }
    cp_edge: coverpoint desc_edge {
      bins whole = {EdgeWhole};
      bins right = {EdgeRight};
      bins bottom = {EdgeBottom};
      bins corner = {EdgeCorner};
      bins narrow = {EdgeNarrow};
    }
    x_sizes_refinement: cross cp_sizes, cp_depth, cp_metric, cp_search;
    x_edge_sizes: cross cp_edge, cp_sizes;
    x_edge_depth: cross cp_edge, cp_depth;
    x_cap_nostop: cross cp_cap, cp_nostop;
  endgroup

  // what changed from the previous valid descriptor, and whether the window slides
  covergroup cg_change @(posedge clk iff (rst_sync_n && desc_fetched && record_valid_q));
    cp_change: coverpoint desc_changes {
      bins same = {8'b0};
      wildcard bins sizes = {8'b???????1};
      wildcard bins cap = {8'b??????1?};
      wildcard bins depth = {8'b?????1??};
      wildcard bins metric = {8'b????1???};
      wildcard bins search = {8'b???1????};
      wildcard bins nostop = {8'b??1?????};
      wildcard bins lambda = {8'b?1??????};
      wildcard bins mvp = {8'b1???????};
    }
    cp_window: coverpoint desc_continues {bins reload = {1'b0}; bins slide = {1'b1};}
    x_change_window: cross cp_change, cp_window;
  endgroup

  // error responses by the fetch they end
  covergroup cg_error @(posedge clk iff (rst_sync_n && fetch_ctrl_done_valid &&
                                          fetch_ctrl_done_error));
    cp_phase: coverpoint done_label {
      bins current = {CommandCurrent}; bins slide = {CommandSlide}; bins reload = {CommandReload};
    }
    cp_depth: coverpoint done_bitdepth10 {bins bits_8 = {1'b0}; bins bits_10 = {1'b1};}
    x_phase_depth: cross cp_phase, cp_depth;
  endgroup

  cg_desc   desc_group = new();
  cg_change change_group = new();
  cg_error  error_group = new();

endmodule

bind alt_me_top alt_me_cover u_alt_me_cover (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rst_sync_n           (rst_sync_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .axi_arvalid          (axi_arvalid),
    .axi_arready          (axi_arready),
    .axi_rvalid           (axi_rvalid),
    .axi_rready           (axi_rready),
    .axi_rlast            (axi_rlast),
    .res_valid            (res_valid),
    .res_ready            (res_ready),
    .res_data             (res_data),
    .regs_ctrl_desc_valid (regs_ctrl_desc_valid),
    .regs_ctrl_desc       (regs_ctrl_desc),
    .ctrl_regs_desc_ready (ctrl_regs_desc_ready),
    .regs_ctrl_stop       (regs_ctrl_stop),
    .ctrl_regs_idle       (ctrl_regs_idle),
    .ctrl_fetch_cmd_valid (ctrl_fetch_cmd_valid),
    .ctrl_fetch_cmd       (ctrl_fetch_cmd),
    .fetch_ctrl_cmd_ready (fetch_ctrl_cmd_ready),
    .fetch_ctrl_done_valid(fetch_ctrl_done_valid),
    .fetch_ctrl_done_error(fetch_ctrl_done_error),
    .ctrl_eng_start_valid (ctrl_eng_start_valid),
    .ctrl_eng_job         (ctrl_eng_job),
    .fme_part_result_valid(fme_part_result_valid),
    .fme_part_result      (fme_part_result),
    .part_ctrl_done_valid (part_ctrl_done_valid),
    .part_ctrl_done_bad   (part_ctrl_done_bad),
    .part_ctrl_done_slot  (part_ctrl_done_slot)
);
