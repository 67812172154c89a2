module alt_me_cur_store_tb;
  import alt_me_pkg::*;

  parameter int unsigned N = 16;
  parameter int unsigned Cycles = 20000;

  localparam int unsigned Latency = CurReadLatency;
  localparam int unsigned Ports = 2;

  typedef logic [N-1:0][SampleWidth-1:0] segment_t;

  logic clk = 1'b0;
  logic rst_n;
  logic fetch_cur_wr_valid;
  me_cur_wr_t fetch_cur_wr;
  me_cur_rd_t [Ports-1:0] read_request;
  logic [Ports-1:0][N*SampleWidth-1:0] read_data;

  alt_me_cur_store #(
      .N(N)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_cur_wr_valid(fetch_cur_wr_valid),
      .fetch_cur_wr      (fetch_cur_wr),
      .eng_cur_rd        (read_request[0]),
      .cur_eng_data      (read_data[0]),
      .fme_cur_rd        (read_request[1]),
      .cur_fme_data      (read_data[1])
  );

  always #5 clk = ~clk;

  // behavioural buffer, a word is known once written
  logic [SampleWidth-1:0] buffer[2][CtuSize][CtuSize];
  bit known[2][CtuSize][CtuWords];

  typedef struct {
    bit pending;
    segment_t data;
    segment_t mask;
  } expect_t;

  expect_t expected[Latency+1][Ports];
  segment_t last_data[Ports];

  int cycle;
  int errors;
  int checks;

  function automatic logic [WordWidth-1:0] random_word();
    logic [WordWidth-1:0] word;
    for (int i = 0; i < WordSamples; i++) word[i*SampleWidth+:SampleWidth] = SampleWidth'($urandom);
    return word;
  endfunction

  function automatic void idle_inputs();
    fetch_cur_wr_valid = 1'b0;
    fetch_cur_wr = 'x;
    for (int p = 0; p < Ports; p++) begin
      read_request[p] = 'x;
      read_request[p].valid = 1'b0;
    end
  endfunction

  function automatic void apply_write();
    for (int lane = 0; lane < 2; lane++) begin
      if (fetch_cur_wr_valid && fetch_cur_wr.lane_valid[lane]) begin
        int row = int'(fetch_cur_wr.row) + lane;
        for (int i = 0; i < WordSamples; i++) begin
          buffer[fetch_cur_wr.half][row][fetch_cur_wr.column*WordSamples+i] =
              fetch_cur_wr.data[lane][i*SampleWidth+:SampleWidth];
        end
        known[fetch_cur_wr.half][row][fetch_cur_wr.column] = 1'b1;
      end
    end
  endfunction

  function automatic bit written_now(int half, int row, int column);
    if (!fetch_cur_wr_valid || fetch_cur_wr.half != half || fetch_cur_wr.column != column) return 0;
    if (fetch_cur_wr.lane_valid[0] && fetch_cur_wr.row == row) return 1;
    if (fetch_cur_wr.lane_valid[1] && int'(fetch_cur_wr.row) + 1 == row) return 1;
    return 0;
  endfunction

  function automatic void record_read(int port);
    int half = int'(read_request[port].half);
    int row = int'(read_request[port].row);
    int x = 8 * int'(read_request[port].column8);
    expect_t entry;
    entry.pending = 1;
    for (int j = 0; j < N; j++) begin
      int column = (x + j) / WordSamples;
      entry.data[j] = buffer[half][row][x+j];
      entry.mask[j] = known[half][row][column] && !written_now(half, row, column) ? '1 : '0;
    end
    expected[cycle%(Latency+1)][port] = entry;
  endfunction

  task automatic random_write(int percent);
    if ($urandom_range(99) < percent) begin
      int row = $urandom_range(CtuSize - 1);
      fetch_cur_wr_valid = 1'b1;
      fetch_cur_wr.half = 1'($urandom);
      fetch_cur_wr.column = 2'($urandom);
      fetch_cur_wr.row = 6'(row);
      fetch_cur_wr.lane_valid = 2'($urandom_range(1, 3));
      if (row == CtuSize - 1) fetch_cur_wr.lane_valid = 2'b01;
      fetch_cur_wr.data[0] = random_word();
      fetch_cur_wr.data[1] = random_word();
    end
  endtask

  task automatic random_read(int port, int percent);
    if ($urandom_range(99) < percent) begin
      read_request[port].valid = 1'b1;
      read_request[port].half = 1'($urandom);
      read_request[port].row = 6'($urandom);
      read_request[port].column8 = 3'($urandom_range(CtuSize / N - 1) * (N / 8));
    end
  endtask

  // a read of the row just written, in the cycle after the write
  task automatic follow_write(bit was_write, me_cur_wr_t write);
    int port = $urandom_range(Ports - 1);
    if (!was_write || !write.lane_valid[0]) return;
    read_request[port].valid = 1'b1;
    read_request[port].half = write.half;
    read_request[port].row = write.row;
    read_request[port].column8 = 3'((int'(write.column) * WordSamples / N) * (N / 8));
  endtask

  function automatic void check_outputs();
    int slot_index = (cycle + 1) % (Latency + 1);
    for (int p = 0; p < Ports; p++) begin
      segment_t seen = read_data[p];
      if (expected[slot_index][p].pending) begin
        checks++;
        if (((seen ^ expected[slot_index][p].data) & expected[slot_index][p].mask) != '0) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL cycle %0d port %0d: expected %h mask %h seen %h", cycle, p,
                     expected[slot_index][p].data, expected[slot_index][p].mask, seen);
          end
        end
        expected[slot_index][p].pending = 0;
      end else if (cycle > Latency && seen !== last_data[p]) begin
        errors++;
        if (errors <= 10)
          $display("FAIL cycle %0d port %0d: output changed with no read", cycle, p);
      end
      last_data[p] = seen;
    end
  endfunction

  task automatic fill_buffer();
    for (int half = 0; half < 2; half++) begin
      for (int row = 0; row < CtuSize; row += 2) begin
        for (int column = 0; column < CtuWords; column++) begin
          @(posedge clk);
          #1;
          idle_inputs();
          fetch_cur_wr_valid = 1'b1;
          fetch_cur_wr.half = 1'(half);
          fetch_cur_wr.column = 2'(column);
          fetch_cur_wr.row = 6'(row);
          fetch_cur_wr.lane_valid = 2'b11;
          fetch_cur_wr.data[0] = random_word();
          fetch_cur_wr.data[1] = random_word();
          apply_write();
        end
      end
    end
  endtask

  task automatic run_traffic(int count, int write_percent, int read_percent);
    bit was_write = 0;
    me_cur_wr_t last_write;
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      cycle++;
      #1;
      idle_inputs();
      random_write(write_percent);
      for (int p = 0; p < Ports; p++) random_read(p, read_percent);
      follow_write(was_write, last_write);
      for (int p = 0; p < Ports; p++) if (read_request[p].valid) record_read(p);
      apply_write();
      was_write  = fetch_cur_wr_valid;
      last_write = fetch_cur_wr;
      @(negedge clk);
      check_outputs();
    end
  endtask

  task automatic reset_in_traffic();
    @(posedge clk);
    #1;
    idle_inputs();
    rst_n = 1'b0;
    for (int i = 0; i <= Latency; i++) begin
      for (int p = 0; p < Ports; p++) expected[i][p].pending = 0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    fill_buffer();
    cycle = 0;
    run_traffic(Cycles / 2, 40, 80);
    reset_in_traffic();
    run_traffic(Cycles / 4, 90, 95);
    run_traffic(Cycles / 4, 10, 100);
    run_traffic(Latency + 1, 0, 0);
    $display("cur store N=%0d: %0d reads checked, %0d errors", N, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS cur_store_%0d", N);
    end else begin
      $error("FAIL cur_store_%0d", N);
    end
    $finish;
  end

endmodule
