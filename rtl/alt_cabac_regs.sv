module alt_cabac_regs
  import alt_cabac_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    // byte address, the low two bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [            11:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [            31:0] apb_pwdata,
    input  logic        [             3:0] apb_pstrb,
    // protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [             2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [            31:0] apb_prdata,
    output logic                           apb_pready,
    output logic                           apb_pslverr,
    output logic                           irq,
    output logic                           coder_enable,
    output logic                           estimator_enable,
    output logic                           abort,
    input  logic                           error_valid,
    input  error_kind_e                    error_kind,
    input  logic        [CtbAddrWidth-1:0] error_ctb_x,
    input  logic        [CtbAddrWidth-1:0] error_ctb_y,
    input  logic                           ctu_done,
    input  logic        [             3:0] bin_count,
    input  logic        [             2:0] byte_count,
    input  logic                           report_done,
    input  logic                           slice_done,
    input  logic                           estimate_done,
    input  logic                           estimate_error,
    input  logic                           block_idle,
    input  logic                           dropping
);

  // word offsets
  localparam logic [9:0] AddrId = 10'h000;
  localparam logic [9:0] AddrVersion = 10'h001;
  localparam logic [9:0] AddrControl = 10'h002;
  localparam logic [9:0] AddrStatus = 10'h003;
  localparam logic [9:0] AddrErrorInfo = 10'h004;
  localparam logic [9:0] AddrIrqStatus = 10'h005;
  localparam logic [9:0] AddrIrqEnable = 10'h006;
  localparam logic [9:0] AddrCtuCount = 10'h008;
  localparam logic [9:0] AddrBinCount = 10'h009;
  localparam logic [9:0] AddrByteCount = 10'h00A;
  localparam logic [9:0] AddrSubstreamCount = 10'h00B;
  localparam logic [9:0] AddrEstimateCount = 10'h00C;
  localparam logic [9:0] AddrCounterClear = 10'h00D;

  localparam logic [31:0] IdValue = 32'h4341_4241;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // CONTROL bits
  localparam int unsigned ControlCoderEnable = 0;
  localparam int unsigned ControlEstimatorEnable = 1;
  localparam int unsigned ControlAbort = 2;

  localparam int unsigned IrqBits = 3;
  localparam int unsigned IrqError = 0;
  localparam int unsigned IrqSliceDone = 1;
  localparam int unsigned IrqEstimateError = 2;

  localparam int unsigned ErrorKindLsb = 0;
  localparam int unsigned ErrorCtbXLsb = 4;
  localparam int unsigned ErrorCtbYLsb = 16;

  typedef logic [31:0] word_t;

  typedef struct packed {
    error_kind_e kind;
    logic [CtbAddrWidth-1:0] ctb_x;
    logic [CtbAddrWidth-1:0] ctb_y;
  } error_info_t;

  // byte-lane merge of a write
  function automatic word_t merge_bytes(input word_t old_value, input word_t new_value,
                                        input logic [3:0] strobe);
    word_t merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  logic                      ready_q;
  logic                      access;
  logic                      access_write;
  logic                      access_read;
  logic        [        9:0] word_address;
  logic                      address_mapped;
  logic                      address_read_only;
  logic                      address_write_only;
  logic                      access_error;
  logic                      write_hit;
  word_t                     write_word;
  logic        [        2:0] write_ones;
  word_t                     register_word;

  logic                      coder_enable_q;
  logic                      estimator_enable_q;
  logic                      abort_q;

  logic        [IrqBits-1:0] irq_status_q;
  logic        [IrqBits-1:0] irq_status_d;
  logic        [IrqBits-1:0] irq_enable_q;
  logic        [IrqBits-1:0] irq_enable_d;
  logic        [IrqBits-1:0] irq_event;
  logic        [IrqBits-1:0] irq_clear;
  error_info_t               error_info_q;
  logic                      error_capture;
  logic                      error_info_clear;
  word_t                     error_info_word;

  logic                      counter_clear;
  word_t                     ctu_count_q;
  word_t                     bin_count_q;
  word_t                     byte_count_q;
  word_t                     substream_count_q;
  word_t                     estimate_count_q;

  // apb access
  assign access = apb_psel && apb_penable && ready_q;
  assign access_write = access && apb_pwrite;
  assign access_read = access && !apb_pwrite;
  assign word_address = apb_paddr[11:2];

  always_comb begin
    address_mapped = 1'b1;
    address_read_only = 1'b0;
    address_write_only = 1'b0;
    case (word_address)
      AddrId, AddrVersion, AddrStatus, AddrErrorInfo, AddrCtuCount, AddrBinCount, AddrByteCount,
          AddrSubstreamCount, AddrEstimateCount:
      address_read_only = 1'b1;
      AddrControl, AddrIrqStatus, AddrIrqEnable: ;
      AddrCounterClear: address_write_only = 1'b1;
      default: address_mapped = 1'b0;
    endcase
  end

  assign access_error = !address_mapped || (apb_pwrite && address_read_only) ||
      (!apb_pwrite && address_write_only);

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
  assign write_ones = apb_pstrb[0] ? apb_pwdata[2:0] : '0;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coder_enable_q <= 1'b1;
      estimator_enable_q <= 1'b1;
    end else if (write_hit && word_address == AddrControl) begin
      coder_enable_q <= write_word[ControlCoderEnable];
      estimator_enable_q <= write_word[ControlEstimatorEnable];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= write_hit && word_address == AddrControl && write_ones[ControlAbort];
    end
  end

  assign coder_enable = coder_enable_q;
  assign estimator_enable = estimator_enable_q;
  assign abort = abort_q;

  // interrupts, a same-cycle event wins over its clear
  assign irq_clear = write_hit && word_address == AddrIrqStatus ? write_ones[IrqBits-1:0] : '0;

  always_comb begin
    irq_event = '0;
    irq_event[IrqError] = error_valid;
    irq_event[IrqSliceDone] = slice_done;
    irq_event[IrqEstimateError] = estimate_error;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_d != irq_enable_q) begin
      irq_enable_q <= irq_enable_d;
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

  // The first error after a clear is captured. An error in the cycle of the clear is the
  // first of the next period, so it is captured too.
  assign error_info_clear = irq_clear[IrqError];
  assign error_capture = error_valid && (!irq_status_q[IrqError] || error_info_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_info_q <= '0;
    end else if (error_capture) begin
      error_info_q.kind  <= error_kind;
      error_info_q.ctb_x <= error_ctb_x;
      error_info_q.ctb_y <= error_ctb_y;
    end else if (error_info_clear) begin
      error_info_q <= '0;
    end
  end

  always_comb begin
    error_info_word = '0;
    error_info_word[ErrorKindLsb+:4] = error_info_q.kind;
    error_info_word[ErrorCtbXLsb+:CtbAddrWidth] = error_info_q.ctb_x;
    error_info_word[ErrorCtbYLsb+:CtbAddrWidth] = error_info_q.ctb_y;
  end

  // counters, a clear wins over a same-cycle count
  assign counter_clear = write_hit && word_address == AddrCounterClear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctu_count_q <= '0;
    end else if (counter_clear) begin
      ctu_count_q <= '0;
    end else if (ctu_done) begin
      ctu_count_q <= ctu_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_count_q <= '0;
    end else if (counter_clear) begin
      bin_count_q <= '0;
    end else if (bin_count != '0) begin
      bin_count_q <= bin_count_q + 32'(bin_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_count_q <= '0;
    end else if (counter_clear) begin
      byte_count_q <= '0;
    end else if (byte_count != '0) begin
      byte_count_q <= byte_count_q + 32'(byte_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      substream_count_q <= '0;
    end else if (counter_clear) begin
      substream_count_q <= '0;
    end else if (report_done) begin
      substream_count_q <= substream_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_count_q <= '0;
    end else if (counter_clear) begin
      estimate_count_q <= '0;
    end else if (estimate_done) begin
      estimate_count_q <= estimate_count_q + 1'b1;
    end
  end

  // read data, also the base of a partial write
  always_comb begin
    case (word_address)
      AddrId: register_word = IdValue;
      AddrVersion: register_word = VersionValue;
      AddrControl: begin
        register_word = '0;
        register_word[ControlCoderEnable] = coder_enable_q;
        register_word[ControlEstimatorEnable] = estimator_enable_q;
      end
      AddrStatus: register_word = {30'b0, dropping, block_idle};
      AddrErrorInfo: register_word = error_info_word;
      AddrIrqStatus: register_word = 32'(irq_status_q);
      AddrIrqEnable: register_word = 32'(irq_enable_q);
      AddrCtuCount: register_word = ctu_count_q;
      AddrBinCount: register_word = bin_count_q;
      AddrByteCount: register_word = byte_count_q;
      AddrSubstreamCount: register_word = substream_count_q;
      AddrEstimateCount: register_word = estimate_count_q;
      default: register_word = '0;
    endcase
  end

  assign apb_prdata = access_read ? register_word : '0;

endmodule
