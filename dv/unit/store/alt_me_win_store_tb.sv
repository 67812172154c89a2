module alt_me_win_store_tb;
  import alt_me_pkg::*;

  parameter int unsigned N = 16;
  parameter int unsigned RowFirst = 0;
  parameter int unsigned RowCount = WinRows;
  parameter int unsigned Cycles = 20000;

  localparam int unsigned BankPeriod = N == 8 ? 8 : 16;
  localparam int unsigned OutSamples = N + 8;
  localparam int unsigned Latency = WinReadLatency;

  typedef logic [OutSamples-1:0][SampleWidth-1:0] segment_t;

  logic clk = 1'b0;
  logic rst_n;
  logic fetch_win_wr_valid;
  me_win_wr_t fetch_win_wr;
  me_win_rd_t [WinBanks-1:0] eng_win_rd;
  logic [WinBanks-1:0][OutSamples*SampleWidth-1:0] win_eng_data;

  alt_me_win_store #(
      .N       (N),
      .RowFirst(RowFirst),
      .RowCount(RowCount)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_win_wr_valid(fetch_win_wr_valid),
      .fetch_win_wr      (fetch_win_wr),
      .eng_win_rd        (eng_win_rd),
      .win_eng_data      (win_eng_data)
  );

  always #5 clk = ~clk;

  // behavioural window, a sample is known once written
  logic [SampleWidth-1:0] window[WinRows][WinSlotColumns];
  bit known[WinRows][WinSlots];

  // expected segments by issue cycle
  typedef struct {
    bit pending;
    segment_t data;
    segment_t mask;
  } expect_t;

  expect_t expected[Latency+1][WinBanks];
  segment_t last_data[WinBanks];

  int cycle;
  int errors;
  int checks;
  int wraps;
  int collisions;
  int fills;

  function automatic logic [WordWidth-1:0] random_word();
    logic [WordWidth-1:0] word;
    for (int i = 0; i < WordSamples; i++) word[i*SampleWidth+:SampleWidth] = SampleWidth'($urandom);
    return word;
  endfunction

  function automatic void idle_inputs();
    fetch_win_wr_valid = 1'b0;
    fetch_win_wr = 'x;
    for (int b = 0; b < WinBanks; b++) begin
      eng_win_rd[b] = 'x;
      eng_win_rd[b].valid = 1'b0;
    end
  endfunction

  function automatic bit row_held(int row);
    return row >= RowFirst && row < RowFirst + RowCount;
  endfunction

  // rows written by the write on the inputs, a fill writes eight
  function automatic bit write_covers(me_win_wr_t write, int row);
    if (write.fill) return row >= int'(write.row) && row < int'(write.row) + FillRows;
    if (write.lane_valid[0] && int'(write.row) == row) return 1;
    return write.lane_valid[1] && int'(write.row) + 1 == row;
  endfunction

  // rows outside the replica are written too, and must not alias onto the rows it holds
  function automatic void apply_write();
    if (fetch_win_wr_valid && fetch_win_wr.fill) begin
      for (int row = int'(fetch_win_wr.row); row < int'(fetch_win_wr.row) + FillRows; row++) begin
        for (int i = 0; i < WordSamples; i++) begin
          window[row][fetch_win_wr.slot*WordSamples+i] =
              fetch_win_wr.data[0][(row%FillRows)*SampleWidth+:SampleWidth];
        end
        known[row][fetch_win_wr.slot] = 1'b1;
      end
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (fetch_win_wr_valid && fetch_win_wr.lane_valid[lane]) begin
        int row = int'(fetch_win_wr.row) + lane;
        for (int i = 0; i < WordSamples; i++) begin
          window[row][fetch_win_wr.slot*WordSamples+i] =
              fetch_win_wr.data[lane][i*SampleWidth+:SampleWidth];
        end
        known[row][fetch_win_wr.slot] = 1'b1;
      end
    end
  endfunction

  function automatic bit written_now(int row, int slot);
    if (!fetch_win_wr_valid || fetch_win_wr.slot != slot) return 0;
    return write_covers(fetch_win_wr, row);
  endfunction

  // a sample written in the request cycle is left unchecked
  function automatic void record_read(int bank);
    int row = int'(eng_win_rd[bank].row);
    int column = int'(eng_win_rd[bank].column);
    expect_t entry;
    entry.pending = 1;
    for (int j = 0; j < OutSamples; j++) begin
      int c = (column + j) % WinSlotColumns;
      int slot = c / WordSamples;
      entry.data[j] = window[row][c];
      entry.mask[j] = known[row][slot] && !written_now(row, slot) ? '1 : '0;
    end
    if (column + OutSamples > WinSlotColumns) wraps++;
    expected[cycle%(Latency+1)][bank] = entry;
  endfunction

  // a quarter of the writes are fills of eight rows, as a padded stripe is written
  task automatic random_write(int percent);
    if ($urandom_range(99) < percent && $urandom_range(3) == 0) begin
      fetch_win_wr_valid = 1'b1;
      fetch_win_wr.slot = WinSlotWidth'($urandom_range(WinSlots - 1));
      fetch_win_wr.row = WinRowWidth'(FillRows * $urandom_range(WinRows / FillRows - 1));
      fetch_win_wr.fill = 1'b1;
      fetch_win_wr.lane_valid = 2'b01;
      fetch_win_wr.data[0] = random_word();
      fetch_win_wr.data[1] = random_word();
      fills++;
    end else if ($urandom_range(99) < percent) begin
      int row = $urandom_range(WinRows - 1);
      fetch_win_wr_valid = 1'b1;
      fetch_win_wr.slot = WinSlotWidth'($urandom_range(WinSlots - 1));
      fetch_win_wr.row = WinRowWidth'(row);
      fetch_win_wr.fill = 1'b0;
      fetch_win_wr.lane_valid = 2'($urandom_range(1, 3));
      if (row == WinRows - 1) fetch_win_wr.lane_valid[1] = 1'b0;
      if (fetch_win_wr.lane_valid == 2'b00) fetch_win_wr.lane_valid = 2'b01;
      fetch_win_wr.data[0] = random_word();
      fetch_win_wr.data[1] = random_word();
    end
  endtask

  task automatic random_reads(int percent);
    for (int b = 0; b < WinBanks; b++) begin
      if ($urandom_range(99) < percent) begin
        int rows = (RowCount - (b % BankPeriod) + BankPeriod - 1) / BankPeriod;
        int row = RowFirst + b % BankPeriod + BankPeriod * $urandom_range(rows - 1);
        int column;
        // favour the wrap at the end of the slot columns
        if ($urandom_range(3) == 0) begin
          column = $urandom_range(WinSlotColumns - 1, WinSlotColumns - OutSamples);
        end else begin
          column = $urandom_range(WinSlotColumns - 1);
        end
        eng_win_rd[b].valid = 1'b1;
        eng_win_rd[b].row = WinRowWidth'(row);
        eng_win_rd[b].column = WinColumnWidth'(column);
      end
    end
  endtask

  // reads of the rows and slot just written, in the cycle after the write
  task automatic follow_write(bit was_write, me_win_wr_t write);
    if (!was_write) return;
    for (int row = int'(write.row); row < int'(write.row) + FillRows && row < WinRows; row++) begin
      if (write_covers(write, row)) begin
        for (int b = 0; b < WinBanks; b++) begin
          if (b % BankPeriod == row % BankPeriod && row_held(row) && $urandom_range(1)) begin
            int start = int'(write.slot) * WordSamples - $urandom_range(OutSamples - 1);
            eng_win_rd[b].valid = 1'b1;
            eng_win_rd[b].row = WinRowWidth'(row);
            eng_win_rd[b].column = WinColumnWidth'((start + WinSlotColumns) % WinSlotColumns);
          end
        end
      end
    end
  endtask

  function automatic void check_outputs();
    int slot_index = (cycle + 1) % (Latency + 1);
    for (int b = 0; b < WinBanks; b++) begin
      segment_t seen = win_eng_data[b];
      if (expected[slot_index][b].pending) begin
        checks++;
        if (((seen ^ expected[slot_index][b].data) & expected[slot_index][b].mask) != '0) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL cycle %0d bank %0d: expected %h mask %h seen %h", cycle, b,
                     expected[slot_index][b].data, expected[slot_index][b].mask, seen);
          end
        end
        expected[slot_index][b].pending = 0;
      end else if (cycle > Latency && seen !== last_data[b]) begin
        errors++;
        if (errors <= 10)
          $display("FAIL cycle %0d bank %0d: output changed with no read", cycle, b);
      end
      last_data[b] = seen;
    end
  endfunction

  task automatic fill_window();
    for (int row = 0; row < WinRows; row += 2) begin
      for (int slot = 0; slot < WinSlots; slot++) begin
        @(posedge clk);
        #1;
        idle_inputs();
        fetch_win_wr_valid = 1'b1;
        fetch_win_wr.slot = WinSlotWidth'(slot);
        fetch_win_wr.row = WinRowWidth'(row);
        fetch_win_wr.fill = 1'b0;
        fetch_win_wr.lane_valid = 2'b11;
        fetch_win_wr.data[0] = random_word();
        fetch_win_wr.data[1] = random_word();
        apply_write();
      end
    end
  endtask

  task automatic run_traffic(int count, int write_percent, int read_percent);
    bit was_write = 0;
    me_win_wr_t last_write;
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      cycle++;
      #1;
      idle_inputs();
      random_write(write_percent);
      random_reads(read_percent);
      follow_write(was_write, last_write);
      for (int b = 0; b < WinBanks; b++) if (eng_win_rd[b].valid) record_read(b);
      for (int b = 0; b < WinBanks; b++) begin
        if (eng_win_rd[b].valid && written_now(
                int'(eng_win_rd[b].row), int'(eng_win_rd[b].column) / WordSamples
            )) begin
          collisions++;
        end
      end
      apply_write();
      was_write  = fetch_win_wr_valid;
      last_write = fetch_win_wr;
      @(negedge clk);
      check_outputs();
    end
  endtask

  // reads in flight at a reset are dropped, and writes near it may be lost
  task automatic reset_in_traffic();
    @(posedge clk);
    #1;
    idle_inputs();
    rst_n = 1'b0;
    for (int i = 0; i <= Latency; i++) begin
      for (int b = 0; b < WinBanks; b++) expected[i][b].pending = 0;
    end
    for (int row = 0; row < WinRows; row++) begin
      for (int slot = 0; slot < WinSlots; slot++) known[row][slot] = 0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;
    fill_window();
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    for (int row = 0; row < WinRows; row++) begin
      for (int slot = 0; slot < WinSlots; slot++) known[row][slot] = 0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    fill_window();
    cycle = 0;
    run_traffic(Cycles / 2, 40, 80);
    reset_in_traffic();
    run_traffic(Cycles / 4, 90, 95);
    run_traffic(Cycles / 4, 10, 100);
    run_traffic(Latency + 1, 0, 0);
    $display("win store N=%0d rows %0d to %0d: %0d reads checked, %0d wrapped, %0d errors", N,
             RowFirst, RowFirst + RowCount - 1, checks, wraps, errors);
    $display("%0d reads in the cycle of a write to their first word, %0d fills", collisions, fills);
    if (errors == 0 && checks > 0 && wraps > 0 && fills > 0) begin
      $display("PASS win_store_%0d", N);
    end else begin
      $error("FAIL win_store_%0d", N);
    end
    $finish;
  end

endmodule
