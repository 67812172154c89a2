module alt_cabac_context_tb;
  import alt_cabac_pkg::*;

  parameter int unsigned InitLanes = 16;
  parameter int unsigned Packets = 20000;
  parameter int unsigned ValidPercent = 100;
  parameter int unsigned ReadyPercent = 100;
  parameter int unsigned ResetPackets = 0;

  localparam int unsigned HotContexts = 3;
  localparam int unsigned Timeout = 200;

  logic clk = 1'b0;
  logic rst_n;
  logic merge_packet_valid;
  logic merge_packet_ready;
  bin_packet_t merge_packet;
  logic context_packet_valid;
  logic context_packet_ready;
  coded_packet_t context_packet;
  logic [1:0] bac_update_valid;
  ctx_index_t bac_update_index[2];
  context_state_t bac_update_state[2];
  logic snapshot_valid;
  context_table_t snapshot_table;
  logic context_idle;

  alt_cabac_context #(
      .InitLanes(InitLanes)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .merge_packet_valid  (merge_packet_valid),
      .merge_packet_ready  (merge_packet_ready),
      .merge_packet        (merge_packet),
      .context_packet_valid(context_packet_valid),
      .context_packet_ready(context_packet_ready),
      .context_packet      (context_packet),
      .bac_update_valid    (bac_update_valid),
      .bac_update_index    (bac_update_index),
      .bac_update_state    (bac_update_state),
      .snapshot_valid      (snapshot_valid),
      .snapshot_table      (snapshot_table),
      .context_idle        (context_idle)
  );

  always #5 clk = ~clk;

  // probability state update of one bin, clause 9.3.4.2.2
  function automatic context_state_t next_state(context_state_t state, bit bin);
    context_state_t result = state;
    if (bin == state.mps) begin
      if (state.index < 62) result.index = state.index + 1;
    end else begin
      if (state.index == 0) result.mps = !state.mps;
      result.index = TransIdxLps[state.index];
    end
    return result;
  endfunction

  // initialization, clause 9.3.2.2
  function automatic context_state_t initial_state(int init_value, int slice_qp);
    int slope = (init_value >> 4) * 5 - 45;
    int offset = ((init_value & 15) << 3) - 16;
    int qp = slice_qp < 0 ? 0 : (slice_qp > 51 ? 51 : slice_qp);
    int pre_state = ((slope * qp) >>> 4) + offset;
    context_state_t state;
    if (pre_state < 1) pre_state = 1;
    if (pre_state > 126) pre_state = 126;
    state.mps   = pre_state > 63;
    state.index = 6'(state.mps ? pre_state - 64 : 63 - pre_state);
    return state;
  endfunction

  // arithmetic coder stand-in, the updates of the packet taken in this cycle
  always_comb begin
    context_state_t first;
    context_state_t second;
    first = '0;
    second = '0;
    bac_update_valid = '0;
    bac_update_index[0] = '0;
    bac_update_index[1] = '0;
    bac_update_state[0] = '0;
    bac_update_state[1] = '0;
    if (context_packet_valid && context_packet_ready &&
        context_packet.packet.kind == PacketContext) begin
      first = next_state(context_packet.state0, context_packet.packet.value[0]);
      bac_update_valid[0] = 1'b1;
      bac_update_index[0] = context_packet.packet.ctx0;
      bac_update_state[0] = first;
      if (context_packet.packet.count == 2) begin
        second = context_packet.packet.ctx1 == context_packet.packet.ctx0 ? first :
            context_packet.state1;
        bac_update_valid[1] = 1'b1;
        bac_update_index[1] = context_packet.packet.ctx1;
        bac_update_state[1] = next_state(second, context_packet.packet.value[1]);
      end
    end
  end

  // sequential reference
  typedef context_state_t table_t[NumContexts];

  typedef struct {
    bin_packet_t packet;
    context_state_t state0;
    context_state_t state1;
    int init_cycle;
  } expected_t;

  table_t reference_live;
  table_t reference_wpp;
  table_t reference_dependent;
  bit reference_wpp_written;
  bit reference_dependent_written;
  bit reference_valid;

  expected_t expected_packets[$];
  table_t expected_snapshots[$];
  bin_packet_t to_send[$];

  int cycle;
  int errors;
  int packets_checked;
  int snapshots_checked;
  int context_bins;
  int same_packet_pairs;
  int back_to_back_same;
  int loads;
  int init_cycles_min;
  int init_cycles_max;
  int init_accepted_cycle;
  bit init_measuring;
  ctx_index_t last_contexts[2];
  bit last_was_context;
  int ready_percent;
  int valid_percent;

  function automatic void reference_reset();
    reference_wpp_written = 0;
    reference_dependent_written = 0;
    reference_valid = 0;
    expected_packets.delete();
    expected_snapshots.delete();
    last_was_context = 0;
    init_measuring   = 0;
  endfunction

  function automatic void reference_accept(bin_packet_t packet);
    expected_t expected;
    case (packet.kind)
      PacketInit: begin
        int qp = int'($signed(packet.value[QpWidth-1:0]));
        int init_type = int'(packet.value[QpWidth+:2]);
        for (int entry = 0; entry < NumContexts; entry++) begin
          reference_live[entry] = initial_state(int'(InitValue[init_type][entry]), qp);
          if (!reference_wpp_written) reference_wpp[entry] = reference_live[entry];
          if (!reference_dependent_written) reference_dependent[entry] = reference_live[entry];
        end
        reference_valid = 1;
        init_accepted_cycle = cycle;
        init_measuring = 1;
      end
      PacketSync: begin
        reference_live = reference_wpp;
        loads++;
      end
      PacketRestore: begin
        reference_live = reference_dependent;
        loads++;
      end
      PacketStoreWpp: begin
        reference_wpp = reference_live;
        reference_wpp_written = 1;
      end
      PacketStoreDependent: begin
        reference_dependent = reference_live;
        reference_dependent_written = 1;
      end
      PacketSnapshot: expected_snapshots.push_back(reference_live);
      default: begin
        expected.packet = packet;
        expected.init_cycle = init_measuring ? init_accepted_cycle : -1;
        init_measuring = 0;
        expected.state0 = '0;
        expected.state1 = '0;
        if (packet.kind == PacketContext) begin
          expected.state0 = reference_live[packet.ctx0];
          expected.state1 = reference_live[packet.ctx1];
          if (last_was_context && (packet.ctx0 == last_contexts[0] ||
                                   packet.ctx0 == last_contexts[1])) begin
            back_to_back_same++;
          end
          reference_live[packet.ctx0] = next_state(expected.state0, packet.value[0]);
          context_bins++;
          if (packet.count == 2) begin
            if (packet.ctx1 == packet.ctx0) same_packet_pairs++;
            reference_live[packet.ctx1] = next_state(reference_live[packet.ctx1], packet.value[1]);
            context_bins++;
          end
          last_contexts[0] = packet.ctx0;
          last_contexts[1] = packet.count == 2 ? packet.ctx1 : packet.ctx0;
        end
        last_was_context = packet.kind == PacketContext;
        expected_packets.push_back(expected);
      end
    endcase
  endfunction

  // packet makers
  function automatic bin_packet_t make_packet(packet_kind_e kind);
    bin_packet_t packet = '0;
    packet.kind = kind;
    return packet;
  endfunction

  function automatic bin_packet_t make_init(int init_type, int qp);
    bin_packet_t packet = make_packet(PacketInit);
    packet.value[QpWidth-1:0] = QpWidth'(qp);
    packet.value[QpWidth+:2]  = 2'(init_type);
    return packet;
  endfunction

  function automatic ctx_index_t draw_context();
    if ($urandom_range(99) < 50) return CtxIndexWidth'(CtxSig + $urandom_range(HotContexts - 1));
    return CtxIndexWidth'($urandom_range(NumContexts - 1));
  endfunction

  function automatic bin_packet_t make_context(ctx_index_t first, ctx_index_t second, int count);
    bin_packet_t packet = make_packet(PacketContext);
    packet.count = PacketCountWidth'(count);
    packet.ctx0 = first;
    packet.ctx1 = count == 2 ? second : '0;
    packet.value[1:0] = 2'($urandom);
    // mostly the most probable symbol, so states climb and also fall
    return packet;
  endfunction

  function automatic bin_packet_t random_packet();
    int pick = $urandom_range(99);
    bin_packet_t packet;
    if (pick < 55) begin
      ctx_index_t first = draw_context();
      ctx_index_t second = $urandom_range(3) == 0 ? first : draw_context();
      packet = make_context(first, second, $urandom_range(1, 2));
    end else if (pick < 65) begin
      packet = make_packet(PacketBypass);
      packet.count = PacketCountWidth'($urandom_range(1, MaxBypassBins));
      packet.value = PacketValueWidth'($urandom);
    end else if (pick < 69) begin
      packet = make_packet(PacketTerminate);
      packet.count = 1;
      packet.value[0] = 1'($urandom);
    end else if (pick < 73) begin
      packet = make_packet(PacketRaw);
      packet.count = PacketCountWidth'($urandom_range(1, MaxRawBits));
      packet.value = PacketValueWidth'($urandom);
    end else if (pick < 75) begin
      packet = make_packet(PacketPcmFlush);
    end else if (pick < 77) begin
      packet = make_packet(PacketPcmEnd);
    end else if (pick < 80) begin
      packet = make_packet(PacketEnd);
      packet.value[1:0] = 2'($urandom);
    end else if (pick < 83) begin
      packet = make_packet(PacketStoreWpp);
    end else if (pick < 86) begin
      packet = make_packet(PacketStoreDependent);
    end else if (pick < 89) begin
      packet = make_packet(PacketSync);
    end else if (pick < 92) begin
      packet = make_packet(PacketRestore);
    end else if (pick < 96) begin
      packet = make_packet(PacketSnapshot);
    end else begin
      packet = make_init($urandom_range(2), $urandom_range(63) - 12);
    end
    return packet;
  endfunction

  // drivers
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      merge_packet_valid   <= 1'b0;
      context_packet_ready <= 1'b0;
    end else begin
      if (!merge_packet_valid || merge_packet_ready) begin
        if (to_send.size() > 0 && $urandom_range(99) < valid_percent) begin
          merge_packet_valid <= 1'b1;
          merge_packet <= to_send.pop_front();
        end else begin
          merge_packet_valid <= 1'b0;
          merge_packet <= bin_packet_t'($urandom);
        end
      end
      context_packet_ready <= $urandom_range(99) < ready_percent;
    end
  end

  // monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1) begin
      if (merge_packet_valid && merge_packet_ready) reference_accept(merge_packet);
      if (context_packet_valid && context_packet_ready) check_packet();
      if (snapshot_valid) check_snapshot();
    end
  end

  task automatic check_packet();
    expected_t expected;
    if (expected_packets.size() == 0) begin
      errors++;
      $display("FAIL cycle %0d: packet %p with nothing expected", cycle, context_packet);
      return;
    end
    expected = expected_packets.pop_front();
    packets_checked++;
    // from the init's transfer in to the next packet's transfer out
    if (expected.init_cycle >= 0 && ready_percent == 100 && valid_percent == 100) begin
      int latency = cycle - expected.init_cycle;
      if (init_cycles_min == 0 || latency < init_cycles_min) init_cycles_min = latency;
      if (latency > init_cycles_max) init_cycles_max = latency;
    end
    if (context_packet.packet != expected.packet ||
        (expected.packet.kind == PacketContext && (context_packet.state0 != expected.state0 ||
         (expected.packet.count == 2 && context_packet.state1 != expected.state1)))) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL cycle %0d packet %0d: kind %s ctx %0d %0d count %0d", cycle,
                 packets_checked, expected.packet.kind.name(), expected.packet.ctx0,
                 expected.packet.ctx1, expected.packet.count);
        $display("  expected %p states %p %p", expected.packet, expected.state0, expected.state1);
        $display("  seen     %p states %p %p", context_packet.packet, context_packet.state0,
                 context_packet.state1);
      end
    end
  endtask

  task automatic check_snapshot();
    table_t expected;
    if (expected_snapshots.size() == 0) begin
      errors++;
      $display("FAIL cycle %0d: snapshot with nothing expected", cycle);
      return;
    end
    // The head is copied before it is deleted, because Verilator 5.052 copies only the first
    // element of an unpacked array that pop_front returns.
    expected = expected_snapshots[0];
    expected_snapshots.delete(0);
    snapshots_checked++;
    for (int entry = 0; entry < NumContexts; entry++) begin
      if (snapshot_table[entry] != expected[entry]) begin
        errors++;
        if (errors <= 10) begin
          $display("FAIL cycle %0d snapshot %0d: context %0d expected %p seen %p", cycle,
                   snapshots_checked, entry, expected[entry], snapshot_table[entry]);
        end
        break;
      end
    end
  endtask

  task automatic drain();
    int quiet = 0;
    while ((to_send.size() > 0 || merge_packet_valid || !context_idle) && quiet < Timeout) begin
      @(posedge clk);
      if (merge_packet_valid && merge_packet_ready || context_packet_valid && context_packet_ready)
        quiet = 0;
      else quiet++;
    end
    repeat (2) @(posedge clk);
    if (quiet >= Timeout) begin
      errors++;
      $display("FAIL cycle %0d: no progress for %0d cycles, %0d to send", cycle, Timeout,
               to_send.size());
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    reference_reset();
    to_send.delete();
    #1;
    rst_n = 1'b1;
  endtask

  // every initType at the extreme and middle QPs, the whole table by snapshot
  task automatic run_init_sweep();
    int qps[5] = '{-12, 0, 26, 51, 63};
    foreach (qps[q]) begin
      for (int init_type = 0; init_type < 3; init_type++) begin
        to_send.push_back(make_init(init_type, qps[q]));
        to_send.push_back(make_packet(PacketSnapshot));
        for (int entry = 0; entry < NumContexts; entry += 2) begin
          to_send.push_back(make_context(CtxIndexWidth'(entry), CtxIndexWidth'(entry + 1), 2));
        end
      end
    end
    drain();
  endtask

  // A store never written holds the last init, and a written one keeps its contents across
  // later inits.
  task automatic run_store_sequence();
    to_send.push_back(make_init(0, 30));
    to_send.push_back(make_packet(PacketSync));
    to_send.push_back(make_packet(PacketSnapshot));
    to_send.push_back(make_init(1, -12));
    to_send.push_back(make_packet(PacketRestore));
    to_send.push_back(make_packet(PacketSnapshot));
    for (int i = 0; i < 40; i++) to_send.push_back(make_context(CtxSig, CtxSig, 2));
    to_send.push_back(make_packet(PacketStoreWpp));
    to_send.push_back(make_init(2, 51));
    to_send.push_back(make_packet(PacketSync));
    to_send.push_back(make_packet(PacketSnapshot));
    to_send.push_back(make_packet(PacketRestore));
    to_send.push_back(make_packet(PacketSnapshot));
    to_send.push_back(make_context(CtxSig, CtxSig + 1, 2));
    to_send.push_back(make_packet(PacketStoreDependent));
    to_send.push_back(make_packet(PacketSnapshot));
    to_send.push_back(make_init(0, 26));
    to_send.push_back(make_packet(PacketRestore));
    to_send.push_back(make_context(CtxSig, CtxSig + 1, 2));
    to_send.push_back(make_packet(PacketSnapshot));
    drain();
  endtask

  // one context hammered, one and two bins a packet, at full rate
  task automatic run_same_context();
    to_send.push_back(make_init(1, 22));
    for (int i = 0; i < 300; i++) begin
      ctx_index_t first = CtxIndexWidth'(CtxGreater1 + $urandom_range(1));
      to_send.push_back(
          make_context(
          first, $urandom_range(1) != 0 ? first : CtxIndexWidth'(CtxGreater1), $urandom_range(1, 2)
          ));
      if (i % 50 == 49) to_send.push_back(make_packet(PacketSnapshot));
      if (i % 70 == 69) to_send.push_back(make_packet(PacketStoreWpp));
      if (i % 90 == 89) to_send.push_back(make_packet(PacketSync));
    end
    drain();
  endtask

  task automatic run_random(int count);
    to_send.push_back(make_init($urandom_range(2), $urandom_range(63) - 12));
    for (int i = 0; i < count; i++) to_send.push_back(random_packet());
    drain();
  endtask

  // reset in mid-stream, then a fresh start
  task automatic run_reset(int count);
    to_send.push_back(make_init($urandom_range(2), $urandom_range(63) - 12));
    for (int i = 0; i < count; i++) to_send.push_back(random_packet());
    repeat (count / 2) @(posedge clk);
    do_reset();
    run_random(count);
  endtask

  initial begin
    rst_n = 1'b0;
    merge_packet_valid = 1'b0;
    merge_packet = '0;
    context_packet_ready = 1'b0;
    cycle = 0;
    errors = 0;
    ready_percent = 100;
    valid_percent = 100;
    reference_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    run_init_sweep();
    run_store_sequence();
    run_same_context();

    ready_percent = ReadyPercent;
    valid_percent = ValidPercent;
    run_same_context();
    run_random(Packets);
    if (ResetPackets > 0) run_reset(ResetPackets);

    if (expected_packets.size() != 0 || expected_snapshots.size() != 0) begin
      errors++;
      $display("FAIL: %0d packets and %0d snapshots never seen", expected_packets.size(),
               expected_snapshots.size());
    end
    $display("context lanes %0d: %0d packets, %0d context bins, %0d snapshots, %0d loads",
             InitLanes, packets_checked, context_bins, snapshots_checked, loads);
    $display("%0d same-context pairs in a packet, %0d back to back, init %0d to %0d cycles",
             same_packet_pairs, back_to_back_same, init_cycles_min, init_cycles_max);
    if (errors == 0 && packets_checked > Packets / 2 && snapshots_checked > 0 &&
        back_to_back_same > 0 && same_packet_pairs > 0) begin
      $display("PASS cabac_context");
    end else begin
      $error("FAIL cabac_context with %0d errors", errors);
    end
    $finish;
  end

endmodule
