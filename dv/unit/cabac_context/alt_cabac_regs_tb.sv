module alt_cabac_regs_tb;
  import alt_cabac_pkg::*;

  localparam logic [11:0] Id = 12'h000;
  localparam logic [11:0] Version = 12'h004;
  localparam logic [11:0] Control = 12'h008;
  localparam logic [11:0] Status = 12'h00C;
  localparam logic [11:0] ErrorInfo = 12'h010;
  localparam logic [11:0] IrqStatus = 12'h014;
  localparam logic [11:0] IrqEnable = 12'h018;
  localparam logic [11:0] Unmapped = 12'h01C;
  localparam logic [11:0] CtuCount = 12'h020;
  localparam logic [11:0] BinCount = 12'h024;
  localparam logic [11:0] ByteCount = 12'h028;
  localparam logic [11:0] SubstreamCount = 12'h02C;
  localparam logic [11:0] EstimateCount = 12'h030;
  localparam logic [11:0] CounterClear = 12'h034;

  logic clk = 1'b0;
  logic rst_n;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic coder_enable;
  logic estimator_enable;
  logic abort;
  logic error_valid;
  error_kind_e error_kind;
  logic [CtbAddrWidth-1:0] error_ctb_x;
  logic [CtbAddrWidth-1:0] error_ctb_y;
  logic ctu_done;
  logic [3:0] bin_count;
  logic [2:0] byte_count;
  logic report_done;
  logic slice_done;
  logic estimate_done;
  logic estimate_error;
  logic block_idle;
  logic dropping;

  alt_cabac_regs dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (3'b000),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .irq             (irq),
      .coder_enable    (coder_enable),
      .estimator_enable(estimator_enable),
      .abort           (abort),
      .error_valid     (error_valid),
      .error_kind      (error_kind),
      .error_ctb_x     (error_ctb_x),
      .error_ctb_y     (error_ctb_y),
      .ctu_done        (ctu_done),
      .bin_count       (bin_count),
      .byte_count      (byte_count),
      .report_done     (report_done),
      .slice_done      (slice_done),
      .estimate_done   (estimate_done),
      .estimate_error  (estimate_error),
      .block_idle      (block_idle),
      .dropping        (dropping)
  );

  always #5 clk = ~clk;

  int errors;
  int aborts;

  always @(posedge clk) if (abort === 1'b1) aborts++;

  task automatic access (input bit is_write, input logic [11:0] address, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = is_write;
    apb_paddr = address;
    apb_pwdata = data;
    apb_pstrb = is_write ? strobe : 4'b0000;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    #1;
    if (apb_pready !== 1'b1) begin
      errors++;
      $display("FAIL: pready low in the access cycle at %h", address);
    end
    read_data = apb_prdata;
    error = apb_pslverr;
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input bit expected_error = 0);
    logic [31:0] data;
    bit error;
    access (0, address, '0, '0, data, error);
    if (error != expected_error || (!expected_error && data !== expected)) begin
      errors++;
      $display("FAIL: read %h gave %h error %0d, expected %h error %0d", address, data, error,
               expected, expected_error);
    end
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF, input bit expected_error = 0);
    logic [31:0] unused;
    bit error;
    access (1, address, data, strobe, unused, error);
    if (error != expected_error) begin
      errors++;
      $display("FAIL: write %h gave error %0d, expected %0d", address, error, expected_error);
    end
  endtask

  task automatic pulse_events(int cycles);
    repeat (cycles) begin
      ctu_done = 1'b1;
      bin_count = 4'd3;
      byte_count = 3'd4;
      report_done = 1'b1;
      estimate_done = 1'b1;
      @(posedge clk);
      #1;
    end
    ctu_done = 1'b0;
    bin_count = '0;
    byte_count = '0;
    report_done = 1'b0;
    estimate_done = 1'b0;
  endtask

  task automatic raise_error(error_kind_e kind, int x, int y);
    error_valid = 1'b1;
    error_kind  = kind;
    error_ctb_x = CtbAddrWidth'(x);
    error_ctb_y = CtbAddrWidth'(y);
    @(posedge clk);
    #1;
    error_valid = 1'b0;
  endtask

  initial begin
    errors = 0;
    aborts = 0;
    rst_n = 1'b0;
    {apb_psel, apb_penable, apb_pwrite} = '0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    {error_valid, ctu_done, report_done, slice_done, estimate_done, estimate_error} = '0;
    error_kind = ErrorNone;
    error_ctb_x = '0;
    error_ctb_y = '0;
    bin_count = '0;
    byte_count = '0;
    block_idle = 1'b1;
    dropping = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (apb_pready !== 1'b0) begin
      errors++;
      $display("FAIL: pready high in reset");
    end
    rst_n = 1'b1;

    // reset values
    expect_read(Id, 32'h4341_4241);
    expect_read(Version, 32'h0001_0000);
    expect_read(Control, 32'h0000_0003);
    expect_read(Status, 32'h0000_0001);
    expect_read(ErrorInfo, '0);
    expect_read(IrqStatus, '0);
    expect_read(IrqEnable, '0);
    expect_read(CtuCount, '0);
    expect_read(EstimateCount, '0);

    // errors on unmapped, read-only and write-only
    expect_read(Unmapped, '0, 1);
    expect_read(12'h038, '0, 1);
    expect_read(CounterClear, '0, 1);
    write(Id, 32'hFFFF_FFFF, 4'hF, 1);
    write(Status, 32'hFFFF_FFFF, 4'hF, 1);
    write(BinCount, 32'hFFFF_FFFF, 4'hF, 1);
    write(Unmapped, 32'hFFFF_FFFF, 4'hF, 1);
    expect_read(BinCount, '0);

    // byte lanes and the abort pulse
    write(Control, 32'h0000_0000, 4'b0010);
    expect_read(Control, 32'h0000_0003);
    write(Control, 32'h0000_0002, 4'b0001);
    expect_read(Control, 32'h0000_0002);
    if (coder_enable !== 1'b0 || estimator_enable !== 1'b1) begin
      errors++;
      $display("FAIL: enables %b %b after CONTROL 2", coder_enable, estimator_enable);
    end
    write(Control, 32'h0000_0007, 4'b0001);
    expect_read(Control, 32'h0000_0003);
    write(Control, 32'h0000_0004, 4'b1110);
    if (aborts != 1) begin
      errors++;
      $display("FAIL: %0d abort pulses, expected 1", aborts);
    end

    // status follows its inputs
    block_idle = 1'b0;
    dropping   = 1'b1;
    expect_read(Status, 32'h0000_0002);
    block_idle = 1'b1;
    dropping   = 1'b0;

    // counters and their clear
    pulse_events(5);
    expect_read(CtuCount, 32'd5);
    expect_read(BinCount, 32'd15);
    expect_read(ByteCount, 32'd20);
    expect_read(SubstreamCount, 32'd5);
    expect_read(EstimateCount, 32'd5);
    write(CounterClear, '0, 4'h0);
    expect_read(CtuCount, '0);
    expect_read(ByteCount, '0);

    // the first error is captured until cleared, and irq follows the enable
    raise_error(ErrorGroup, 17, 260);
    raise_error(ErrorParity, 3, 4);
    expect_read(ErrorInfo, {7'b0, 9'd260, 3'b0, 9'd17, 4'd6});
    expect_read(IrqStatus, 32'h1);
    if (irq !== 1'b0) begin
      errors++;
      $display("FAIL: irq with nothing enabled");
    end
    write(IrqEnable, 32'h0000_0005, 4'b0001);
    @(posedge clk);
    #1;
    if (irq !== 1'b1) begin
      errors++;
      $display("FAIL: irq low with ERROR enabled");
    end
    write(IrqStatus, 32'h0000_0001, 4'b0001);
    expect_read(IrqStatus, '0);
    expect_read(ErrorInfo, '0);
    if (irq !== 1'b0) begin
      errors++;
      $display("FAIL: irq high after the clear");
    end
    raise_error(ErrorAbort, 1, 2);
    expect_read(ErrorInfo, {7'b0, 9'd2, 3'b0, 9'd1, 4'd9});
    slice_done = 1'b1;
    estimate_error = 1'b1;
    @(posedge clk);
    #1;
    slice_done = 1'b0;
    estimate_error = 1'b0;
    expect_read(IrqStatus, 32'h7);
    write(IrqStatus, 32'h0000_0006, 4'b0001);
    expect_read(IrqStatus, 32'h1);

    // reset in mid-use, then an access in the first cycle after it
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    expect_read(Control, 32'h0000_0003);
    expect_read(IrqStatus, '0);

    if (errors == 0) begin
      $display("PASS cabac_regs_smoke");
    end else begin
      $error("FAIL cabac_regs_smoke with %0d errors", errors);
    end
    $finish;
  end

endmodule
