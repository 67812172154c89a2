module alt_me_fetch_tb;

  import alt_me_pkg::*;

  localparam int Rows = WinRows;
  localparam int Slots = WinSlots;
  localparam int LeftWords = WinLeftWords;
  localparam int WindowWords = WinWords;
  localparam int CurrentWords = CtuWords;
  localparam int CurrentRows = CtuSize;
  localparam int Samples = WordSamples;
  localparam int TopMargin = WinTopMargin;
  localparam int WindowRowsLast = WinRows - 1;
  localparam int CurrentRowsLast = CtuSize - 1;
  localparam longint TimeoutCycles = 2_000_000;
  localparam int ReportLimit = 10;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // design under test
  logic ctrl_fetch_cmd_valid;
  me_fetch_cmd_t ctrl_fetch_cmd;
  logic fetch_ctrl_cmd_ready;
  logic fetch_ctrl_done_valid;
  logic fetch_ctrl_done_error;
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
  logic fetch_win_wr_valid;
  me_win_wr_t fetch_win_wr;
  logic fetch_cur_wr_valid;
  me_cur_wr_t fetch_cur_wr;

  alt_me_fetch u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_fetch_cmd_valid (ctrl_fetch_cmd_valid),
      .ctrl_fetch_cmd       (ctrl_fetch_cmd),
      .fetch_ctrl_cmd_ready (fetch_ctrl_cmd_ready),
      .fetch_ctrl_done_valid(fetch_ctrl_done_valid),
      .fetch_ctrl_done_error(fetch_ctrl_done_error),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arlock           (axi_arlock),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_arqos            (axi_arqos),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .fetch_win_wr_valid   (fetch_win_wr_valid),
      .fetch_win_wr         (fetch_win_wr),
      .fetch_cur_wr_valid   (fetch_cur_wr_valid),
      .fetch_cur_wr         (fetch_cur_wr)
  );

  // random numbers, the same sequence in every simulator
  longint unsigned rng;

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[31:0];
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic int clip(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  // failures
  string test_name;
  bit verbose;
  int errors;
  longint cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // pictures and memory
  int pic_width;
  int pic_height;
  bit pic_bitdepth10;
  longint pic_pitch;
  longint ref_base;
  longint cur_base;
  logic [SampleWidth-1:0] ref_pic[];
  logic [SampleWidth-1:0] cur_pic[];
  logic [AxiDataWidth-1:0] memory[longint];

  function automatic logic [AxiDataWidth-1:0] junk_beat(longint index);
    logic [AxiDataWidth-1:0] beat;
    for (int word = 0; word < AxiDataWidth / 32; word++) begin
      beat[word*32+:32] = 32'(index * 64'd2654435761 + longint'(word) * 64'd40503 + 64'd12345);
    end
    return beat;
  endfunction

  function automatic logic [AxiDataWidth-1:0] memory_beat(longint index);
    return memory.exists(index) ? memory[index] : junk_beat(index);
  endfunction

  function automatic int last_stripe();
    return (pic_width + Samples - 1) / Samples - 1;
  endfunction

  function automatic int row_bytes();
    return pic_bitdepth10 ? 20 : 16;
  endfunction

  // stripe format, samples past the picture width get random values
  function automatic void store_picture(bit current);
    longint base = current ? cur_base : ref_base;
    for (int stripe = 0; stripe <= last_stripe(); stripe++) begin
      for (int row = 0; row < pic_height; row++) begin
        logic [159:0] packed_row;
        longint addr;
        packed_row = '0;
        addr = base + longint'(stripe) * pic_pitch + longint'(row) * row_bytes();
        for (int sample = 0; sample < Samples; sample ++) begin
          int x;
          logic [SampleWidth-1:0] value;
          x = stripe * Samples + sample;
          value = SampleWidth'(rand32());
          if (x < pic_width) value = current ? cur_pic[row*pic_width+x] : ref_pic[row*pic_width+x];
          if (pic_bitdepth10) packed_row[sample*10+:10] = value;
          else packed_row[sample*8+:8] = value[7:0];
        end
        for (int byte_index = 0; byte_index < row_bytes(); byte_index++) begin
          longint index;
          int lane;
          logic [AxiDataWidth-1:0] beat;
          index = (addr + byte_index) >> 5;
          lane = int'((addr + byte_index) & 31);
          beat = memory_beat(index);
          beat[lane*8+:8] = packed_row[byte_index*8+:8];
          memory[index] = beat;
        end
      end
    end
  endfunction

  function automatic void setup_pictures(int width, int height, bit bitdepth10);
    int samples = width * height;
    pic_width = width;
    pic_height = height;
    pic_bitdepth10 = bitdepth10;
    pic_pitch = longint'((height * row_bytes() + 31) / 32 + rand_range(0, 3)) * 32;
    ref_base = (longint'(rand_range(0, 255)) << 32) + longint'(rand_range(0, 1 << 20)) * 32;
    cur_base = ref_base + pic_pitch * longint'(last_stripe() + 1) +
        longint'(rand_range(0, 300)) * 32;
    ref_pic = new[samples];
    cur_pic = new[samples];
    for (int index = 0; index < samples; index++) begin
      ref_pic[index] = SampleWidth'(rand32()) & (bitdepth10 ? 10'h3ff : 10'h0ff);
      cur_pic[index] = SampleWidth'(rand32()) & (bitdepth10 ? 10'h3ff : 10'h0ff);
    end
    memory.delete();
    store_picture(1'b0);
    store_picture(1'b1);
  endfunction

  // commands as the testbench tracks them
  typedef enum int {
    RoleReload,
    RoleSlide,
    RoleCurrent
  } role_e;

  typedef struct {
    me_fetch_cmd_t cmd;
    role_e role;
    int error_beat;
    longint first_beat;
    int beats;
    int ar_left;
    longint ar_next;
    int r_beats;
    bit expect_error;
  } tb_cmd_t;

  tb_cmd_t send_queue[$];
  tb_cmd_t commands[$];
  int head;
  int ar_command;
  int error_percent;
  int beat_error_percent;

  function automatic tb_cmd_t plan_beats(tb_cmd_t command);
    bit window = command.cmd.kind == FetchWindow;
    int stripe = int'(command.cmd.stripe);
    int row0 = int'(command.cmd.row0);
    command.beats = 0;
    command.first_beat = 0;
    if (!window || (stripe >= 0 && stripe <= last_stripe())) begin
      int row_first = row0 < 0 ? 0 : row0;
      int row_last = row0 + (window ? WindowRowsLast : CurrentRowsLast);
      longint start;
      longint finish;
      if (row_last > pic_height - 1) row_last = pic_height - 1;
      start = longint'(command.cmd.base) + longint'(stripe) * pic_pitch +
          longint'(row_first) * row_bytes();
      finish = longint'(command.cmd.base) + longint'(stripe) * pic_pitch +
          longint'(row_last + 1) * row_bytes() - 1;
      command.first_beat = start >> 5;
      command.beats = int'((finish >> 5) - (start >> 5) + 1);
    end
    command.ar_left = command.beats;
    command.ar_next = command.first_beat;
    command.r_beats = 0;
    command.expect_error = 1'b0;
    command.error_beat = -1;
    if (command.beats > 0 && chance(error_percent)) begin
      command.error_beat = rand_range(0, command.beats - 1);
    end
    return command;
  endfunction

  // window slots as the job unit assigns them, the recorded window starts in slot base
  int window_base;

  function automatic int slot_mod(int value);
    return ((value % Slots) + Slots) % Slots;
  endfunction

  function automatic void push_window(int stripe, int y, role_e role, int dest);
    tb_cmd_t command;
    command.role = role;
    command.cmd = '0;
    command.cmd.kind = FetchWindow;
    command.cmd.stripe = StripeWidth'(stripe);
    command.cmd.dest = WinSlotWidth'(dest);
    command.cmd.row0 = PicRowWidth'(y - TopMargin);
    command.cmd.base = AddrWidth'(ref_base);
    command.cmd.pitch = PitchWidth'(pic_pitch);
    command.cmd.width = PicDimWidth'(pic_width);
    command.cmd.height = PicDimWidth'(pic_height);
    command.cmd.bitdepth10 = pic_bitdepth10;
    send_queue.push_back(plan_beats(command));
  endfunction

  function automatic void push_current(int x, int y, int half);
    for (int column = 0; column < CurrentRows / Samples; column++) begin
      tb_cmd_t command;
      int stripe;
      stripe = x / Samples + column;
      if (stripe > last_stripe()) continue;
      command.role = RoleCurrent;
      command.cmd = '0;
      command.cmd.kind = FetchCurrent;
      command.cmd.stripe = StripeWidth'(stripe);
      command.cmd.dest = WinSlotWidth'(half * 4 + column);
      command.cmd.row0 = PicRowWidth'(y);
      command.cmd.base = AddrWidth'(cur_base);
      command.cmd.pitch = PitchWidth'(pic_pitch);
      command.cmd.width = PicDimWidth'(pic_width);
      command.cmd.height = PicDimWidth'(pic_height);
      command.cmd.bitdepth10 = pic_bitdepth10;
      send_queue.push_back(plan_beats(command));
    end
  endfunction

  // A reload writes the edge stripes before the padded ones that copy them. Its first four
  // stripes and its current block go ahead of the rest, as the job unit issues them, so the
  // current block lies between an edge stripe and the padded stripes that copy it.
  function automatic void push_reload(int x, int y, int half);
    int first = x / Samples - LeftWords;
    int lead = first < 0 ? -first : 0;
    int base = slot_mod(window_base + WindowWords - lead);
    int order[$];
    for (int stripe = first; stripe < first + WindowWords; stripe++) begin
      if (stripe >= 0 && stripe <= last_stripe()) order.push_back(stripe);
    end
    for (int stripe = first; stripe < first + WindowWords; stripe++) begin
      if (stripe < 0 || stripe > last_stripe()) order.push_back(stripe);
    end
    foreach (order[index]) begin
      if (index == CurrentWords && half >= 0) push_current(x, y, half);
      push_window(order[index], y, RoleReload, slot_mod(base + order[index] - first));
    end
    window_base = base;
  endfunction

  function automatic void push_slide(int x, int y);
    int first = x / Samples + WindowWords - LeftWords - CurrentWords;
    window_base = slot_mod(window_base + CurrentWords);
    for (int stripe = first; stripe < first + CurrentWords; stripe++) begin
      push_window(stripe, y, RoleSlide, slot_mod(window_base + stripe - (x / Samples - LeftWords)));
    end
  endfunction

  int ctu_count;

  function automatic void push_ctu(int x, int y, bit reload);
    if (reload) begin
      push_reload(x, y, ctu_count % 2);
    end else begin
      push_slide(x, y);
      push_current(x, y, ctu_count % 2);
    end
    ctu_count++;
  endfunction

  function automatic void push_ctu_row(int y, int x_first, int x_last);
    for (int x = x_first; x <= x_last; x += CurrentRows) push_ctu(x, y, x == x_first);
  endfunction

  // expected store words from the picture
  function automatic logic [WordWidth-1:0] expected_word(tb_cmd_t command, int row);
    logic [WordWidth-1:0] word = '0;
    int stripe = int'(command.cmd.stripe);
    for (int sample = 0; sample < Samples; sample ++) begin
      int x;
      int y;
      x = clip(stripe * Samples + sample, 0, pic_width - 1);
      if (command.cmd.kind == FetchWindow) begin
        y = clip(int'(command.cmd.row0) + row, 0, pic_height - 1);
        word[sample*SampleWidth+:SampleWidth] = ref_pic[y*pic_width+x];
      end else begin
        y = int'(command.cmd.row0) + row;
        word[sample*SampleWidth+:SampleWidth] = cur_pic[y*pic_width+x];
      end
    end
    return word;
  endfunction

  // store models
  logic [WordWidth-1:0] window_store[Slots][Rows];
  logic [WordWidth-1:0] current_store[2][CurrentWords][CurrentRows];
  bit written[Rows];

  function automatic void clear_written();
    for (int row = 0; row < Rows; row++) written[row] = 1'b0;
  endfunction

  function automatic string describe(tb_cmd_t command);
    return $sformatf(
        "%s stripe %0d dest %0d row0 %0d %0dx%0d %0d-bit beats %0d error beat %0d",
        command.cmd.kind == FetchWindow ? "window" : "current",
        int'(command.cmd.stripe),
        command.cmd.dest,
        int'(command.cmd.row0),
        pic_width,
        pic_height,
        pic_bitdepth10 ? 10 : 8,
        command.beats,
        command.error_beat
    );
  endfunction

  function automatic void check_done(bit error);
    tb_cmd_t command;
    int rows;
    if (head >= commands.size()) begin
      fail("done pulse with no command in flight");
      return;
    end
    command = commands[head];
    if (error !== command.expect_error) begin
      fail($sformatf(
           "%s: done error %0b, expected %0b", describe(command), error, command.expect_error));
    end
    if (command.ar_left != 0 || command.r_beats != command.beats) begin
      fail($sformatf(
           "%s: %0d beats received, %0d not requested",
           describe(
               command
           ),
           command.r_beats,
           command.ar_left
           ));
    end
    if (command.cmd.kind == FetchWindow) begin
      rows = Rows;
    end else begin
      rows = pic_height - int'(command.cmd.row0);
      if (rows > CurrentRows) rows = CurrentRows;
    end
    for (int row = 0; row < Rows; row++) begin
      logic [WordWidth-1:0] seen;
      logic [WordWidth-1:0] expected;
      if (row >= rows) begin
        if (written[row]) fail($sformatf("%s: row %0d written", describe(command), row));
        continue;
      end
      if (!written[row]) begin
        fail($sformatf("%s: row %0d not written", describe(command), row));
        continue;
      end
      expected = expected_word(command, row);
      if (command.cmd.kind == FetchWindow) begin
        seen = window_store[command.cmd.dest][row];
      end else begin
        seen = current_store[command.cmd.dest[2]][command.cmd.dest[1:0]][row];
      end
      if (seen !== expected) begin
        fail($sformatf("%s: row %0d is %h, expected %h", describe(command), row, seen, expected));
      end
    end
    head++;
    clear_written();
  endfunction

  function automatic void take_window_write();
    tb_cmd_t command;
    if (head >= commands.size()) begin
      fail("window write with no command in flight");
      return;
    end
    command = commands[head];
    if (command.cmd.kind != FetchWindow || fetch_win_wr.slot != command.cmd.dest) begin
      fail($sformatf("%s: window write to slot %0d", describe(command), fetch_win_wr.slot));
      return;
    end
    // a fill gives each of eight rows its own sample in every column
    if (fetch_win_wr.fill) begin
      if (int'(fetch_win_wr.row) % FillRows != 0 || fetch_win_wr.lane_valid != 2'b01 ||
          int'(fetch_win_wr.row) + FillRows > Rows) begin
        fail($sformatf(
             "%s: fill at row %0d lanes %b",
             describe(
                 command
             ),
             fetch_win_wr.row,
             fetch_win_wr.lane_valid
             ));
        return;
      end
      fill_writes++;
      for (int row = 0; row < FillRows; row++) begin
        logic [SampleWidth-1:0] sample;
        sample = fetch_win_wr.data[0][row*SampleWidth+:SampleWidth];
        window_store[fetch_win_wr.slot][int'(fetch_win_wr.row)+row] = {Samples{sample}};
        written[int'(fetch_win_wr.row)+row] = 1'b1;
      end
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      int row;
      row = int'(fetch_win_wr.row) + lane;
      if (!fetch_win_wr.lane_valid[lane]) continue;
      if (row >= Rows) begin
        fail($sformatf("window write to row %0d", row));
        continue;
      end
      window_store[fetch_win_wr.slot][row] = fetch_win_wr.data[lane];
      written[row] = 1'b1;
    end
  endfunction

  function automatic void take_current_write();
    tb_cmd_t command;
    if (head >= commands.size()) begin
      fail("current write with no command in flight");
      return;
    end
    command = commands[head];
    if (command.cmd.kind != FetchCurrent ||
        {fetch_cur_wr.half, fetch_cur_wr.column} != command.cmd.dest[2:0]) begin
      fail($sformatf(
           "%s: current write to half %0d column %0d",
           describe(
               command
           ),
           fetch_cur_wr.half,
           fetch_cur_wr.column
           ));
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      int row;
      row = int'(fetch_cur_wr.row) + lane;
      if (!fetch_cur_wr.lane_valid[lane]) continue;
      if (row >= CurrentRows) begin
        fail($sformatf("current write to row %0d", row));
        continue;
      end
      current_store[fetch_cur_wr.half][fetch_cur_wr.column][row] = fetch_cur_wr.data[lane];
      written[row] = 1'b1;
    end
  endfunction

  // memory model
  typedef struct {
    longint beat;
    int length;
    longint ready_cycle;
    logic [15:0] error;
    int command;
  } burst_t;

  burst_t bursts[$];
  int read_index;
  int ar_ready_percent;
  int r_valid_percent;
  int latency_min;
  int latency_max;
  int command_percent;
  longint ar_beats_total;

  function automatic void take_address();
    burst_t burst;
    longint beat = longint'(axi_araddr) >> 5;
    int length = int'(axi_arlen) + 1;
    if (axi_araddr[4:0] != '0) fail($sformatf("address %h not aligned", axi_araddr));
    if (length > AxiMaxBurst) fail($sformatf("burst of %0d beats", length));
    if (((beat & 127) + length) > 128) fail($sformatf("burst at %h crosses 4 KB", axi_araddr));
    while (ar_command < commands.size() && commands[ar_command].ar_left == 0) ar_command++;
    if (ar_command >= commands.size()) begin
      fail($sformatf("burst at %h with no command waiting for data", axi_araddr));
      return;
    end
    if (beat != commands[ar_command].ar_next || length > commands[ar_command].ar_left) begin
      fail($sformatf(
           "%s: burst at %h of %0d beats, expected beat %h with %0d left",
           describe(
               commands[ar_command]
           ),
           axi_araddr,
           length,
           commands[ar_command].ar_next << 5,
           commands[ar_command].ar_left
           ));
    end
    burst.beat = beat;
    burst.length = length;
    burst.command = ar_command;
    burst.ready_cycle = cycle + longint'(rand_range(latency_min, latency_max));
    burst.error = '0;
    for (int index = 0; index < length; index++) begin
      int command_beat;
      command_beat = commands[ar_command].beats - commands[ar_command].ar_left + index;
      if (command_beat == commands[ar_command].error_beat || chance(beat_error_percent)) begin
        burst.error[index] = 1'b1;
        commands[ar_command].expect_error = 1'b1;
      end
    end
    commands[ar_command].ar_left -= length;
    commands[ar_command].ar_next += length;
    ar_beats_total += length;
    bursts.push_back(burst);
  endfunction

  function automatic void drive_read();
    if (bursts.size() != 0 && cycle >= bursts[0].ready_cycle && chance(r_valid_percent)) begin
      axi_rvalid <= 1'b1;
      axi_rdata  <= memory_beat(bursts[0].beat + read_index);
      axi_rlast  <= read_index == bursts[0].length - 1;
      if (bursts[0].error[read_index]) axi_rresp <= chance(50) ? 2'b10 : 2'b11;
      else axi_rresp <= chance(10) ? 2'b01 : 2'b00;
    end else begin
      axi_rvalid <= 1'b0;
    end
  endfunction

  function automatic void take_read();
    if (bursts.size() == 0) begin
      fail("read beat with no burst");
      return;
    end
    commands[bursts[0].command].r_beats++;
    if (axi_rlast !== (read_index == bursts[0].length - 1)) fail("rlast out of place");
    read_index++;
    if (read_index == bursts[0].length) begin
      void'(bursts.pop_front());
      read_index = 0;
    end
  endfunction

  // bus cycle
  longint first_accept_cycle;
  longint last_done_cycle;
  int done_errors;
  int role_errors[3];
  int padded_commands;
  int fill_writes;
  int dropped_commands;
  int stalled_beats;
  int outstanding;
  int outstanding_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi_arvalid || axi_rready || fetch_ctrl_cmd_ready) fail("transfer offered in reset");
    end else begin
      cycle++;
      if (cycle > TimeoutCycles) begin
        fail("time out");
        $fatal(1, "FAIL %s", test_name);
      end

      if (fetch_ctrl_done_valid) begin
        if (fetch_ctrl_done_error) done_errors++;
        if (fetch_ctrl_done_error && head < commands.size()) role_errors[commands[head].role]++;
        check_done(fetch_ctrl_done_error);
        last_done_cycle = cycle;
      end else if (fetch_ctrl_done_error) begin
        fail("done error without done");
      end
      if (fetch_win_wr_valid) take_window_write();
      if (fetch_cur_wr_valid) take_current_write();

      if (axi_arvalid && axi_arready) begin
        take_address();
        outstanding++;
        if (outstanding > outstanding_max) outstanding_max = outstanding;
      end
      axi_arready <= chance(ar_ready_percent);

      if (axi_rvalid && !axi_rready) stalled_beats++;
      if (axi_rvalid && axi_rready && axi_rlast) outstanding--;
      if (axi_rvalid && axi_rready) take_read();
      if (!axi_rvalid || axi_rready) drive_read();

      if (verbose) begin
        if (ctrl_fetch_cmd_valid && fetch_ctrl_cmd_ready) begin
          $display("%0d: command %s", cycle, describe(send_queue[0]));
        end
        if (axi_arvalid && axi_arready) $display("%0d: burst %h %0d", cycle, axi_araddr, axi_arlen);
        if (fetch_ctrl_done_valid) $display("%0d: done %0b", cycle, fetch_ctrl_done_error);
      end

      if (ctrl_fetch_cmd_valid && fetch_ctrl_cmd_ready) begin
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
        if (send_queue[0].beats == 0) padded_commands++;
        commands.push_back(send_queue.pop_front());
      end
      if (!ctrl_fetch_cmd_valid || fetch_ctrl_cmd_ready) begin
        if (send_queue.size() != 0 && chance(command_percent)) begin
          ctrl_fetch_cmd_valid <= 1'b1;
          ctrl_fetch_cmd <= send_queue[0].cmd;
        end else begin
          ctrl_fetch_cmd_valid <= 1'b0;
        end
      end
    end
  end

  // sequencing
  function automatic void set_bus(int ar_ready, int r_valid, int latency_low, int latency_high,
                                  int command_rate);
    ar_ready_percent = ar_ready;
    r_valid_percent = r_valid;
    latency_min = latency_low;
    latency_max = latency_high;
    command_percent = command_rate;
  endfunction

  function automatic void clear_traffic();
    dropped_commands += send_queue.size() + commands.size() - head;
    outstanding = 0;
    send_queue.delete();
    commands.delete();
    bursts.delete();
    head = 0;
    ar_command = 0;
    read_index = 0;
    clear_written();
  endfunction

  // reset lands between clock edges, and traffic queued before it is dropped
  task automatic reset_begin();
    @(posedge clk);
    #2 rst_n = 1'b0;
    ctrl_fetch_cmd_valid = 1'b0;
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    clear_traffic();
    window_base = 0;
    ctu_count   = 0;
  endtask

  task automatic reset_end(int cycles, bit command_at_release);
    repeat (cycles) @(posedge clk);
    #3 rst_n = 1'b1;
    if (command_at_release && send_queue.size() != 0) begin
      ctrl_fetch_cmd_valid = 1'b1;
      ctrl_fetch_cmd = send_queue[0].cmd;
    end
  endtask

  task automatic wait_idle();
    while (send_queue.size() != 0 || head < commands.size() || bursts.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (fetch_win_wr_valid || fetch_cur_wr_valid || axi_arvalid) fail("activity when idle");
  endtask

  // A stripe read from memory takes its beats or two rows a cycle, whichever is more, and a
  // padded stripe one cycle for each eight rows.
  task automatic measure(string name, bit bitdepth10, bit reload, int x = 320);
    longint beats_before;
    int stripes;
    int padded;
    int expected_beats = 0;
    int bound;
    wait_idle();
    setup_pictures(640, 400, bitdepth10);
    push_reload(256, 128, -1);
    wait_idle();
    beats_before = ar_beats_total;
    if (reload) push_reload(x, 128, -1);
    else push_slide(x, 128);
    stripes = send_queue.size();
    padded  = 0;
    foreach (send_queue[index]) begin
      expected_beats += send_queue[index].beats;
      if (send_queue[index].beats == 0) padded++;
    end
    first_accept_cycle = -1;
    wait_idle();
    bound = (stripes - padded) * Rows / 2;
    bound = (expected_beats > bound ? expected_beats : bound) + padded * Rows / FillRows;
    bound = bound * 105 / 100 + 40;
    $display("THROUGHPUT %s %0d-bit: %0d stripes, %0d beats, %0d cycles (limit %0d)", name,
             bitdepth10 ? 10 : 8, stripes, ar_beats_total - beats_before,
             last_done_cycle - first_accept_cycle + 1, bound);
    if (last_done_cycle - first_accept_cycle + 1 > bound) fail("throughput below one beat a cycle");
  endtask

  task automatic random_pictures(int count);
    for (int picture = 0; picture < count; picture++) begin
      int width;
      int height;
      width  = rand_range(1, 60) * 8;
      height = rand_range(1, 40) * 8;
      wait_idle();
      setup_pictures(width, height, chance(50));
      for (int run = 0; run < 3; run++) begin
        int y;
        int x;
        int slides;
        y = rand_range(0, (height - 1) / CurrentRows) * CurrentRows;
        x = rand_range(0, (width - 1) / CurrentRows) * CurrentRows;
        slides = rand_range(0, 3);
        push_ctu(x, y, 1'b1);
        for (int slide = 0; slide < slides && x + CurrentRows < width; slide++) begin
          x += CurrentRows;
          push_ctu(x, y, 1'b0);
        end
      end
    end
  endtask

  initial begin
    int seed;
    rst_n = 1'b1;
    ctrl_fetch_cmd_valid = 1'b0;
    ctrl_fetch_cmd = '0;
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    axi_rid = '0;
    errors = 0;
    cycle = 0;
    ctu_count = 0;
    ar_beats_total = 0;
    first_accept_cycle = -1;
    last_done_cycle = 0;
    error_percent = 0;
    beat_error_percent = 0;
    done_errors = 0;
    role_errors = '{0, 0, 0};
    padded_commands = 0;
    fill_writes = 0;
    window_base = 0;
    dropped_commands = 0;
    stalled_beats = 0;
    outstanding = 0;
    outstanding_max = 0;
    clear_traffic();
    dropped_commands = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      for (int row = 0; row < Rows; row++) window_store[slot][row] = '0;
    end
    for (int half = 0; half < 2; half++) begin
      for (int column = 0; column < CurrentWords; column++) begin
        for (int row = 0; row < CurrentRows; row++) current_store[half][column][row] = '0;
      end
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "fetch_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = 64'h9E3779B97F4A7C15 ^ longint'(seed) * 64'hBF58476D1CE4E5B9;
    if (rng == 0) rng = 1;
    set_bus(70, 80, 10, 200, 60);

    // a real falling edge, so the flops reset before the first clock edge
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    @(posedge clk);

    case (test_name)
      "fetch_slide": begin
        setup_pictures(400, 200, 1'b1);
        push_ctu_row(64, 0, 384);
        push_ctu_row(128, 0, 384);
        wait_idle();
        setup_pictures(328, 136, 1'b0);
        push_ctu_row(128, 0, 320);
        push_ctu_row(0, 0, 320);
      end
      "fetch_corners": begin
        for (int bitdepth = 0; bitdepth < 2; bitdepth++) begin
          wait_idle();
          setup_pictures(200, 136, bitdepth[0]);
          push_ctu(0, 0, 1'b1);
          push_ctu(192, 0, 1'b1);
          push_ctu(0, 128, 1'b1);
          push_ctu(192, 128, 1'b1);
          push_ctu(128, 64, 1'b1);
          push_ctu(192, 64, 1'b0);
          wait_idle();
          setup_pictures(8, 8, bitdepth[0]);
          push_ctu(0, 0, 1'b1);
          wait_idle();
          setup_pictures(24, 40, bitdepth[0]);
          push_ctu(0, 0, 1'b1);
          wait_idle();
          setup_pictures(72, 200, bitdepth[0]);
          push_ctu_row(192, 0, 64);
          push_ctu(64, 128, 1'b1);
        end
      end
      "fetch_errors": begin
        error_percent = 30;
        setup_pictures(296, 200, 1'b1);
        push_ctu_row(64, 0, 256);
        push_ctu_row(192, 128, 256);
        wait_idle();
        setup_pictures(136, 72, 1'b0);
        beat_error_percent = 2;
        push_ctu_row(64, 0, 128);
        push_ctu_row(0, 0, 128);
      end
      "fetch_reset": begin
        setup_pictures(264, 136, 1'b1);
        push_ctu_row(64, 0, 256);
        repeat (rand_range(300, 1500)) @(posedge clk);
        reset_begin();
        reset_end(3, 1'b0);
        wait_idle();
        push_ctu_row(64, 0, 256);
        repeat (rand_range(100, 600)) @(posedge clk);
        reset_begin();
        push_ctu_row(0, 0, 64);
        reset_end(4, 1'b1);
        wait_idle();
        push_ctu_row(128, 0, 128);
        repeat (rand_range(20, 200)) @(posedge clk);
        reset_begin();
        push_ctu_row(128, 128, 256);
        reset_end(2, 1'b1);
        push_ctu_row(0, 0, 64);

        // reset after the first part of a reload and its current block, before the rest
        wait_idle();
        begin
          int accepted;
          accepted = commands.size();
          push_ctu(0, 128, 1'b1);
          while (commands.size() < accepted + 2 * CurrentWords) @(posedge clk);
          repeat (rand_range(0, 40)) @(posedge clk);
        end
        reset_begin();
        reset_end(3, 1'b0);
        push_ctu_row(128, 0, 192);
      end
      "fetch_throughput": begin
        set_bus(100, 100, 0, 0, 100);
        measure("slide", 0, 1'b0);
        measure("reload", 0, 1'b1);
        measure("slide", 1, 1'b0);
        measure("reload", 1, 1'b1);
        measure("row start", 1, 1'b1, 0);
        measure("row end", 0, 1'b1, 576);
      end
      "fetch_random": begin
        error_percent = 5;
        set_bus(rand_range(20, 100), rand_range(20, 100), 10, 200, rand_range(20, 100));
        random_pictures(8);
        wait_idle();
        set_bus(100, 100, 0, 3, 100);
        random_pictures(4);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_idle();
    $display(
        "%0d beats, %0d padded stripes in %0d fills, %0d done errors, %0d commands dropped by reset",
        ar_beats_total, padded_commands, fill_writes, done_errors, dropped_commands);
    $display("%0d bursts outstanding at most, %0d cycles with read data held back",
             outstanding_max, stalled_beats);
    if (outstanding_max != AxiMaxOutstanding) fail("never eight bursts outstanding");
    if (test_name == "fetch_errors" && (role_errors[RoleReload] == 0 ||
        role_errors[RoleSlide] == 0 || role_errors[RoleCurrent] == 0)) begin
      fail($sformatf(
           "errors reported in %0d reload, %0d slide and %0d current commands",
           role_errors[RoleReload],
           role_errors[RoleSlide],
           role_errors[RoleCurrent]
           ));
    end
    if (test_name == "fetch_reset" && dropped_commands == 0) fail("no reset under traffic");
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
  end

endmodule
