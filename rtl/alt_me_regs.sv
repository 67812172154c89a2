module alt_me_regs
  import alt_me_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            apb_psel,
    input  logic            apb_penable,
    input  logic            apb_pwrite,
    // byte address, the low two bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [11:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [31:0] apb_pwdata,
    input  logic     [ 3:0] apb_pstrb,
    // protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [ 2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [31:0] apb_prdata,
    output logic            apb_pready,
    output logic            apb_pslverr,
    output logic            regs_ctrl_desc_valid,
    output me_desc_t        regs_ctrl_desc,
    input  logic            ctrl_regs_desc_ready,
    output logic            regs_ctrl_stop,
    input  logic            ctrl_regs_idle,
    input  logic            part_regs_done_valid,
    input  logic            part_regs_done_error,
    output logic            irq
);

  // word offsets
  localparam logic [9:0] AddrId = 10'h000;
  localparam logic [9:0] AddrVersion = 10'h001;
  localparam logic [9:0] AddrCtrl = 10'h002;
  localparam logic [9:0] AddrStatus = 10'h003;
  localparam logic [9:0] AddrIrqStatus = 10'h004;
  localparam logic [9:0] AddrIrqEnable = 10'h005;
  localparam logic [9:0] AddrQueueWatermark = 10'h006;
  localparam logic [9:0] AddrDebug = 10'h007;
  localparam logic [9:0] AddrOpC0 = 10'h008;
  localparam logic [9:0] AddrOpC6 = 10'h009;
  localparam logic [9:0] AddrOpC10 = 10'h00A;
  localparam logic [9:0] AddrPerfCtus = 10'h00C;
  localparam logic [9:0] AddrPerfBusy = 10'h00D;
  localparam logic [9:0] AddrRefBaseLo = 10'h010;
  localparam logic [9:0] AddrRefBaseHi = 10'h011;
  localparam logic [9:0] AddrCurBaseLo = 10'h012;
  localparam logic [9:0] AddrCurBaseHi = 10'h013;
  localparam logic [9:0] AddrPitch = 10'h014;
  localparam logic [9:0] AddrPicSize = 10'h015;
  localparam logic [9:0] AddrCtuPos = 10'h018;
  localparam logic [9:0] AddrCtuTag = 10'h019;
  localparam logic [9:0] AddrLambda = 10'h01A;
  localparam logic [9:0] AddrMvp = 10'h01B;
  localparam logic [9:0] AddrMode = 10'h01C;
  localparam logic [9:0] AddrPush = 10'h01D;

  localparam logic [31:0] IdValue = 32'h414D_4531;
  localparam logic [31:0] VersionValue = 32'h0001_0001;

  localparam int unsigned IrqBits = 4;
  localparam int unsigned IrqCtuDone = 0;
  localparam int unsigned IrqCtuError = 1;
  localparam int unsigned IrqQueueLow = 2;
  localparam int unsigned IrqOverflow = 3;

  localparam int unsigned QueueCountWidth = $clog2(DescQueueDepth + 1);
  localparam logic [QueueCountWidth-1:0] QueueFull = QueueCountWidth'(DescQueueDepth);

  typedef logic [31:0] word_t;

  localparam word_t ModeWritable = 32'h0007_FF3F;

  // byte-lane merge of a write
  function automatic word_t merge_bytes(input word_t old_value, input word_t new_value,
                                        input logic [3:0] strobe);
    word_t merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  logic                               ready_q;
  logic                               access;
  logic                               access_write;
  logic                               access_read;
  logic         [                9:0] word_address;
  logic                               address_mapped;
  logic                               address_read_only;
  logic                               access_error;
  logic                               push_request;
  logic                               push_accepted;
  logic                               push_overflow;
  logic                               pop;

  logic                               stop_q;
  logic         [        IrqBits-1:0] irq_status_q;
  logic         [        IrqBits-1:0] irq_status_d;
  logic         [        IrqBits-1:0] irq_enable_q;
  logic         [        IrqBits-1:0] irq_enable_d;
  logic         [        IrqBits-1:0] irq_event;
  logic         [        IrqBits-1:0] irq_clear;
  logic         [                3:0] watermark_q;
  logic                               nostop_q;
  size_mask_t                         op_c0_q;
  size_mask_t                         op_c6_q;
  size_mask_t                         op_c10_q;
  logic         [               31:0] perf_ctus_q;
  logic         [               31:0] perf_busy_q;
  logic                               perf_clear;
  logic         [               31:0] ref_base_lo_q;
  logic         [                7:0] ref_base_hi_q;
  logic         [               31:0] cur_base_lo_q;
  logic         [                7:0] cur_base_hi_q;
  logic         [               31:0] pitch_q;
  logic         [    PicDimWidth-1:0] width_q;
  logic         [    PicDimWidth-1:0] height_q;
  logic         [  CtuIndexWidth-1:0] ctu_x_q;
  logic         [  CtuIndexWidth-1:0] ctu_y_q;
  logic         [       TagWidth-1:0] tag_q;
  logic         [    LambdaWidth-1:0] lambda_q;
  logic         [               31:0] mvp_q;
  me_mode_reg_t                       mode_q;
  logic                               write_hit;
  word_t                              write_word;
  logic         [                3:0] write_ones;
  word_t                              register_word;

  logic         [QueueCountWidth-1:0] queue_count;
  logic         [QueueCountWidth-1:0] queue_count_next;
  logic                               queue_in_ready;
  logic                               queue_empty;
  logic                               queue_full;
  logic         [QueueCountWidth-1:0] queue_free;
  word_t                              status_value;

  me_desc_t                           push_desc;
  size_mask_t                         resolved_sizes;
  logic         [                2:0] resolved_size_count;
  logic         [               18:0] stripe_bytes;
  logic                               desc_bad_sizes;
  logic                               desc_bad_cap;
  logic                               desc_bad_width;
  logic                               desc_bad_height;
  logic                               desc_bad_alignment;
  logic                               desc_bad_pitch;
  logic                               desc_bad_position;

  // apb access
  assign access = apb_psel && apb_penable && ready_q;
  assign access_write = access && apb_pwrite;
  assign access_read = access && !apb_pwrite;
  assign word_address = apb_paddr[11:2];

  always_comb begin
    case (word_address)
      AddrId, AddrVersion, AddrStatus, AddrPerfCtus, AddrPerfBusy: begin
        address_mapped = 1'b1;
        address_read_only = 1'b1;
      end
      AddrCtrl, AddrIrqStatus, AddrIrqEnable, AddrQueueWatermark, AddrDebug, AddrOpC0, AddrOpC6,
          AddrOpC10, AddrRefBaseLo, AddrRefBaseHi, AddrCurBaseLo, AddrCurBaseHi, AddrPitch,
          AddrPicSize, AddrCtuPos, AddrCtuTag, AddrLambda, AddrMvp, AddrMode, AddrPush: begin
        address_mapped = 1'b1;
        address_read_only = 1'b0;
      end
      default: begin
        address_mapped = 1'b0;
        address_read_only = 1'b0;
      end
    endcase
  end

  assign push_request = access_write && word_address == AddrPush;
  assign push_accepted = push_request && queue_in_ready;
  assign push_overflow = push_request && !queue_in_ready;
  assign access_error = !address_mapped || (apb_pwrite && address_read_only) || push_overflow;

  assign apb_pready = ready_q;
  assign apb_pslverr = access && access_error;

  // the first edge after reset opens the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end
  end

  // writes merge their enabled byte lanes into the register's current value
  assign write_hit  = access_write && !access_error;
  assign write_word = merge_bytes(register_word, apb_pwdata, apb_pstrb);
  assign write_ones = apb_pstrb[0] ? apb_pwdata[3:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else if (write_hit && word_address == AddrCtrl) begin
      stop_q <= write_word[0];
    end
  end

  assign perf_clear = write_hit && word_address == AddrCtrl && write_ones[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_hit && word_address == AddrIrqEnable) begin
      irq_enable_q <= write_word[IrqBits-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark_q <= 4'd2;
    end else if (write_hit && word_address == AddrQueueWatermark) begin
      watermark_q <= write_word[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nostop_q <= 1'b0;
    end else if (write_hit && word_address == AddrDebug) begin
      nostop_q <= write_word[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_c0_q <= 4'hF;
    end else if (write_hit && word_address == AddrOpC0) begin
      op_c0_q <= write_word[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_c6_q <= 4'hF;
    end else if (write_hit && word_address == AddrOpC6) begin
      op_c6_q <= write_word[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_c10_q <= 4'hF;
    end else if (write_hit && word_address == AddrOpC10) begin
      op_c10_q <= write_word[3:0];
    end
  end

  // picture registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_base_lo_q <= '0;
    end else if (write_hit && word_address == AddrRefBaseLo) begin
      ref_base_lo_q <= write_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_base_hi_q <= '0;
    end else if (write_hit && word_address == AddrRefBaseHi) begin
      ref_base_hi_q <= write_word[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_base_lo_q <= '0;
    end else if (write_hit && word_address == AddrCurBaseLo) begin
      cur_base_lo_q <= write_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_base_hi_q <= '0;
    end else if (write_hit && word_address == AddrCurBaseHi) begin
      cur_base_hi_q <= write_word[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pitch_q <= '0;
    end else if (write_hit && word_address == AddrPitch) begin
      pitch_q <= write_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_q  <= '0;
      height_q <= '0;
    end else if (write_hit && word_address == AddrPicSize) begin
      width_q  <= write_word[PicDimWidth-1:0];
      height_q <= write_word[16+:PicDimWidth];
    end
  end

  // staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctu_x_q <= '0;
      ctu_y_q <= '0;
    end else if (write_hit && word_address == AddrCtuPos) begin
      ctu_x_q <= write_word[CtuIndexWidth-1:0];
      ctu_y_q <= write_word[16+:CtuIndexWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (write_hit && word_address == AddrCtuTag) begin
      tag_q <= write_word[TagWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lambda_q <= '0;
    end else if (write_hit && word_address == AddrLambda) begin
      lambda_q <= write_word[LambdaWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mvp_q <= '0;
    end else if (write_hit && word_address == AddrMvp) begin
      mvp_q <= write_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '0;
    end else if (write_hit && word_address == AddrMode) begin
      mode_q <= me_mode_reg_t'(write_word & ModeWritable);
    end
  end

  // interrupts, a same-cycle event wins over its clear
  assign irq_clear = write_hit && word_address == AddrIrqStatus ? write_ones[IrqBits-1:0] : '0;

  always_comb begin
    irq_event = '0;
    irq_event[IrqCtuDone] = part_regs_done_valid;
    irq_event[IrqCtuError] = part_regs_done_valid && part_regs_done_error;
    irq_event[IrqQueueLow] = pop && queue_count_next < watermark_q;
    irq_event[IrqOverflow] = push_overflow;
  end

  assign irq_status_d = irq_status_q & ~irq_clear | irq_event;
  assign irq_enable_d = write_hit && word_address == AddrIrqEnable ? write_word[IrqBits-1:0] :
      irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_status_d != irq_status_q) begin
      irq_status_q <= irq_status_d;
    end
  end

  // irq follows the registers it is made of
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_d & irq_enable_d);
    end
  end

  // counters, a clear wins over a same-cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_ctus_q <= '0;
    end else if (perf_clear) begin
      perf_ctus_q <= '0;
    end else if (part_regs_done_valid) begin
      perf_ctus_q <= perf_ctus_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_busy_q <= '0;
    end else if (perf_clear) begin
      perf_busy_q <= '0;
    end else if (!ctrl_regs_idle) begin
      perf_busy_q <= perf_busy_q + 1'b1;
    end
  end

  // push validation
  always_comb begin
    unique case (mode_q.size_sel)
      SizeSelC0: resolved_sizes = op_c0_q;
      SizeSelC6: resolved_sizes = op_c6_q;
      SizeSelC10: resolved_sizes = op_c10_q;
      SizeSelExplicit: resolved_sizes = mode_q.sizes;
    endcase
  end

  assign resolved_size_count = 3'(resolved_sizes[0]) + 3'(resolved_sizes[1]) +
      3'(resolved_sizes[2]) + 3'(resolved_sizes[3]);
  assign stripe_bytes = mode_q.bitdepth10 ? ({height_q, 4'b0} + {3'b0, height_q, 2'b0}) :
      {1'b0, height_q, 4'b0};

  assign desc_bad_sizes = resolved_size_count < 3'd2;
  assign desc_bad_cap = mode_q.cap == '0 || mode_q.cap > CapWidth'(CapMax);
  assign desc_bad_width = width_q == '0 || width_q > PicDimWidth'(PicDimMax) || width_q[2:0] != '0;
  assign desc_bad_height = height_q == '0 || height_q > PicDimWidth'(PicDimMax) ||
      height_q[2:0] != '0;
  assign desc_bad_alignment = ref_base_lo_q[4:0] != '0 || cur_base_lo_q[4:0] != '0 ||
      pitch_q[4:0] != '0;
  assign desc_bad_pitch = pitch_q < 32'(stripe_bytes);
  assign desc_bad_position = {1'b0, ctu_x_q, 6'b0} >= width_q || {1'b0, ctu_y_q, 6'b0} >= height_q;

  always_comb begin
    push_desc = '0;
    push_desc.bad = desc_bad_sizes || desc_bad_cap || desc_bad_width || desc_bad_height ||
        desc_bad_alignment || desc_bad_pitch || desc_bad_position;
    push_desc.tag = tag_q;
    push_desc.ctu_x = ctu_x_q;
    push_desc.ctu_y = ctu_y_q;
    push_desc.lambda = lambda_q;
    push_desc.mvp_x = mvp_q[15:0];
    push_desc.mvp_y = mvp_q[31:16];
    push_desc.mode.nostop = nostop_q;
    push_desc.mode.fme_half_quarter = mode_q.fme_half_quarter;
    push_desc.mode.fme_satd = mode_q.fme_satd;
    push_desc.mode.bitdepth10 = mode_q.bitdepth10;
    push_desc.mode.cap = mode_q.cap;
    push_desc.mode.sizes = resolved_sizes;
    push_desc.picture.ref_base = {ref_base_hi_q, ref_base_lo_q};
    push_desc.picture.cur_base = {cur_base_hi_q, cur_base_lo_q};
    push_desc.picture.pitch = pitch_q;
    push_desc.picture.width = width_q;
    push_desc.picture.height = height_q;
  end

  // descriptor queue
  alt_fifo #(
      .WIDTH($bits(me_desc_t)),
      .DEPTH(DescQueueDepth)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_request),
      .in_ready (queue_in_ready),
      .in_data  (push_desc),
      .out_valid(regs_ctrl_desc_valid),
      .out_ready(ctrl_regs_desc_ready),
      .out_data (regs_ctrl_desc),
      .count    (queue_count)
  );

  assign pop = regs_ctrl_desc_valid && ctrl_regs_desc_ready;
  assign queue_count_next = queue_count + QueueCountWidth'(push_accepted) - QueueCountWidth'(pop);
  assign regs_ctrl_stop = stop_q;

  // status
  assign queue_empty = queue_count == '0;
  assign queue_full = queue_count == QueueFull;
  assign queue_free = QueueFull - queue_count;

  always_comb begin
    status_value = '0;
    status_value[0] = ctrl_regs_idle;
    status_value[1] = queue_empty;
    status_value[2] = queue_full;
    status_value[8+:QueueCountWidth] = queue_free;
  end

  // read data, also the base of a partial write
  always_comb begin
    case (word_address)
      AddrId: register_word = IdValue;
      AddrVersion: register_word = VersionValue;
      AddrCtrl: register_word = {31'b0, stop_q};
      AddrStatus: register_word = status_value;
      AddrIrqStatus: register_word = 32'(irq_status_q);
      AddrIrqEnable: register_word = 32'(irq_enable_q);
      AddrQueueWatermark: register_word = 32'(watermark_q);
      AddrDebug: register_word = {31'b0, nostop_q};
      AddrOpC0: register_word = 32'(op_c0_q);
      AddrOpC6: register_word = 32'(op_c6_q);
      AddrOpC10: register_word = 32'(op_c10_q);
      AddrPerfCtus: register_word = perf_ctus_q;
      AddrPerfBusy: register_word = perf_busy_q;
      AddrRefBaseLo: register_word = ref_base_lo_q;
      AddrRefBaseHi: register_word = 32'(ref_base_hi_q);
      AddrCurBaseLo: register_word = cur_base_lo_q;
      AddrCurBaseHi: register_word = 32'(cur_base_hi_q);
      AddrPitch: register_word = pitch_q;
      AddrPicSize: register_word = {2'b0, height_q, 2'b0, width_q};
      AddrCtuPos: register_word = {9'b0, ctu_y_q, 9'b0, ctu_x_q};
      AddrCtuTag: register_word = 32'(tag_q);
      AddrLambda: register_word = 32'(lambda_q);
      AddrMvp: register_word = mvp_q;
      AddrMode: register_word = 32'(mode_q);
      default: register_word = '0;
    endcase
  end

  assign apb_prdata = access_read ? register_word : '0;

endmodule
