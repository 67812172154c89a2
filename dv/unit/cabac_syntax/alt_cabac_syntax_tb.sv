module alt_cabac_syntax_tb;
  import alt_cabac_pkg::*;

  parameter int unsigned ReadyPercent = 70;

  logic clk = 1'b0;
  logic rst_n;
  logic rec_valid;
  logic rec_ready;
  logic [RecordWidth-1:0] rec_data;
  logic coder_enable;
  logic abort;
  logic syntax_packet_valid;
  logic syntax_packet_ready;
  bin_packet_t syntax_packet;
  logic syntax_residual_valid;
  logic syntax_residual_ready;
  residual_command_t syntax_residual;
  logic error_valid;
  error_kind_e error_kind;
  logic [CtbAddrWidth-1:0] error_ctb_x;
  logic [CtbAddrWidth-1:0] error_ctb_y;
  logic ctu_done;
  logic dropping;
  logic syntax_idle;

  alt_cabac_syntax dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rec_valid            (rec_valid),
      .rec_ready            (rec_ready),
      .rec_data             (rec_data),
      .coder_enable         (coder_enable),
      .abort                (abort),
      .syntax_packet_valid  (syntax_packet_valid),
      .syntax_packet_ready  (syntax_packet_ready),
      .syntax_packet        (syntax_packet),
      .syntax_residual_valid(syntax_residual_valid),
      .syntax_residual_ready(syntax_residual_ready),
      .syntax_residual      (syntax_residual),
      .error_valid          (error_valid),
      .error_kind           (error_kind),
      .error_ctb_x          (error_ctb_x),
      .error_ctb_y          (error_ctb_y),
      .ctu_done             (ctu_done),
      .dropping             (dropping),
      .syntax_idle          (syntax_idle)
  );

  always #5 clk = ~clk;

  // subblock positions of the 4x4 diagonal scan
  localparam int Diagonal4Xs[16] = '{0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
  localparam int Diagonal4Ys[16] = '{0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};

  // bins and commands seen, as text
  string seen_bins[$];
  string expected_bins[$];
  string seen_commands[$];
  string expected_commands[$];
  string seen_errors[$];
  string expected_errors[$];
  int unsigned ctus_done;
  int unsigned failures;
  bit reset_checked;
  int unsigned context_packets;
  int unsigned context_bins;
  int unsigned bypass_packets;
  int unsigned bypass_bins;

  function automatic string kind_name(input packet_kind_e kind);
    case (kind)
      PacketPcmFlush: return "PcmFlush";
      PacketPcmEnd: return "PcmEnd";
      PacketEnd: return "End";
      PacketInit: return "Init";
      PacketSync: return "Sync";
      PacketRestore: return "Restore";
      PacketStoreWpp: return "StoreWpp";
      PacketStoreDependent: return "StoreDependent";
      PacketSnapshot: return "Snapshot";
      PacketResidual: return "Residual";
      default: return "Unexpected";
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && syntax_packet_valid && syntax_packet_ready) begin
      case (syntax_packet.kind)
        PacketContext: begin
          context_packets++;
          context_bins += syntax_packet.count;
          if (syntax_packet.count < 1 || syntax_packet.count > 2) begin
            $display("FAIL context packet with count %0d", syntax_packet.count);
            failures++;
          end
          seen_bins.push_back($sformatf("C%0d:%0d", syntax_packet.ctx0, syntax_packet.value[0]));
          if (syntax_packet.count == 2) begin
            seen_bins.push_back($sformatf("C%0d:%0d", syntax_packet.ctx1, syntax_packet.value[1]));
          end
        end
        PacketBypass: begin
          bypass_packets++;
          bypass_bins += syntax_packet.count;
          if (syntax_packet.count < 1 || syntax_packet.count > MaxBypassBins) begin
            $display("FAIL bypass packet with count %0d", syntax_packet.count);
            failures++;
          end
          for (int bin = int'(syntax_packet.count) - 1; bin >= 0; bin--) begin
            seen_bins.push_back($sformatf("B%0d", syntax_packet.value[bin]));
          end
        end
        PacketTerminate: seen_bins.push_back($sformatf("T%0d", syntax_packet.value[0]));
        PacketRaw: begin
          if (syntax_packet.count < 1 || syntax_packet.count > MaxRawBits) begin
            $display("FAIL raw packet with count %0d", syntax_packet.count);
            failures++;
          end
          for (int bin = int'(syntax_packet.count) - 1; bin >= 0; bin--) begin
            seen_bins.push_back($sformatf("R%0d", syntax_packet.value[bin]));
          end
        end
        PacketInit, PacketEnd: begin
          seen_bins.push_back($sformatf(
                              "%s:%0d", kind_name(syntax_packet.kind), syntax_packet.value[8:0]));
        end
        default: seen_bins.push_back(kind_name(syntax_packet.kind));
      endcase
    end
    if (rst_n && syntax_residual_valid && syntax_residual_ready) begin
      if (syntax_residual.abort) begin
        seen_commands.push_back("Abort");
      end else if (syntax_residual.first) begin
        seen_commands.push_back($sformatf(
                                "First %0d,%0d size %0d c %0d scan %0d ts %0d sdh %0d tqb %0d tse %0d",
                                syntax_residual.xs,
                                syntax_residual.ys,
                                syntax_residual.header.log2_trafo_size,
                                syntax_residual.header.c_idx,
                                syntax_residual.header.scan_idx,
                                syntax_residual.header.transform_skip_flag,
                                syntax_residual.header.sign_data_hiding,
                                syntax_residual.header.transquant_bypass,
                                syntax_residual.header.transform_skip_enabled
                                ));
      end else begin
        seen_commands.push_back($sformatf("Next %0d,%0d", syntax_residual.xs, syntax_residual.ys));
      end
    end
    if (rst_n && error_valid) begin
      seen_errors.push_back($sformatf("%0d at %0d,%0d", error_kind, error_ctb_x, error_ctb_y));
    end
    if (rst_n && ctu_done) ctus_done++;
  end

  // nothing is offered or taken while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && reset_checked && (rec_ready || syntax_packet_valid || syntax_residual_valid ||
                                    error_valid || ctu_done)) begin
      $display("FAIL a port is active in reset");
      failures++;
    end
  end

  // Watchdog. The directed cases wait for transfers and for idle without a limit, so a unit
  // that hangs is stopped here.
  localparam int unsigned CycleLimit = 20_000;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles >= CycleLimit) begin
      $fatal(1, "FAIL alt_cabac_syntax_tb: stopped at cycle %0d with %0d failures", cycles,
             failures);
    end
  end

  // random backpressure on both outputs, or an output held
  bit hold_packets = 1'b0;
  bit hold_residual = 1'b0;

  always @(posedge clk) begin
    syntax_packet_ready   <= (($urandom % 100) < ReadyPercent) && !hold_packets;
    syntax_residual_ready <= (($urandom % 100) < ReadyPercent) && !hold_residual;
  end

  // edges of the last record accepted, abort and error, and the last CTU record accepted
  localparam time Period = 10;
  time accepted_at;
  time abort_at;
  time error_at;
  int last_ctu_x;
  int last_ctu_y;
  ctu_record_t offered_ctu;

  assign offered_ctu = ctu_record_t'(rec_data[$bits(ctu_record_t)-1:0]);

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      accepted_at = $time;
      if (rec_data[3:0] == KindCtu) begin
        last_ctu_x = int'(offered_ctu.ctb_x);
        last_ctu_y = int'(offered_ctu.ctb_y);
      end
    end
    if (rst_n && abort) begin
      abort_at = $time;
      if (rec_ready) begin
        $display("FAIL a record can be accepted in the cycle of an abort");
        failures++;
      end
    end
    if (rst_n && error_valid) error_at = $time;
  end

  task automatic expect_capture(input string name, input time from, input int edges);
    if (error_at <= from) begin
      $display("FAIL %s not captured, expected %0d edges after it", name, edges);
      failures++;
    end else if (error_at != from + edges * Period) begin
      $display("FAIL %s captured %0d edges after it, expected %0d", name,
               (error_at - from) / Period, edges);
      failures++;
    end
  endtask

  task automatic expect_tokens(ref string queue[$], input string text);
    string token;
    token = "";
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text[index] == " ") begin
        if (token.len() != 0) queue.push_back(token);
        token = "";
      end else begin
        token = {token, string'(text[index])};
      end
    end
  endtask

  task automatic expect_bins(input string text);
    expect_tokens(expected_bins, text);
  endtask

  task automatic expect_command(input string text);
    expected_commands.push_back(text);
  endtask

  task automatic expect_error(input string text);
    expected_errors.push_back(text);
  endtask

  bit back_to_back;
  int unsigned stall_cycles;

  always @(posedge clk) begin
    if (rst_n && back_to_back && rec_valid && !rec_ready) stall_cycles++;
  end

  // Inputs are driven with blocking assignments on the falling edge. Verilator 5.052 with
  // --timing can keep the earlier of two nonblocking assignments to one variable in one time
  // step, which would drop a record offered in the cycle after the previous one.
  task automatic send(input logic [RecordWidth-1:0] record);
    if (!back_to_back) repeat ($urandom % 3) @(negedge clk);
    rec_valid = 1'b1;
    rec_data  = record;
    do @(posedge clk); while (!rec_ready);
    @(negedge clk);
    rec_valid = 1'b0;
    rec_data  = 'x;
  endtask

  function automatic slice_record_t base_slice(input slice_type_e slice_type);
    slice_record_t slice;
    slice = '0;
    slice.kind = KindSlice;
    slice.slice_type = slice_type;
    slice.slice_qp = 7'sd30;
    slice.bit_depth_luma = 4'd8;
    slice.bit_depth_chroma = 4'd8;
    slice.log2_ctb_size = 3'd4;
    slice.log2_min_cb_size = 3'd3;
    slice.log2_min_tb_size = 3'd2;
    slice.log2_max_tb_size = 3'd4;
    slice.max_transform_depth_inter = 3'd1;
    slice.max_transform_depth_intra = 3'd1;
    slice.log2_min_cu_qp_delta_size = 3'd4;
    slice.max_num_merge_cand = 3'd5;
    slice.num_ref_idx_l0_active = 4'd1;
    slice.num_ref_idx_l1_active = 4'd1;
    slice.pic_width = PicDimWidth'(16);
    slice.pic_height = PicDimWidth'(16);
    return slice;
  endfunction

  function automatic ctu_record_t base_ctu(input int x, input int y, input ctu_end_e end_kind);
    ctu_record_t ctu;
    ctu = '0;
    ctu.kind = KindCtu;
    ctu.ctb_x = CtbAddrWidth'(x);
    ctu.ctb_y = CtbAddrWidth'(y);
    ctu.action = ActionInit;
    ctu.end_kind = end_kind;
    return ctu;
  endfunction

  function automatic cu_record_t base_cu(input int x, input int y, input int log2_size);
    cu_record_t cu;
    cu = '0;
    cu.kind = KindCu;
    cu.x = MinCbPosWidth'(x);
    cu.y = MinCbPosWidth'(y);
    cu.log2_cb_size = 3'(log2_size);
    cu.pred_mode_intra = 1'b1;
    cu.prev_intra_luma_pred_flag = 4'b1111;
    cu.intra_chroma_pred_mode = 3'd4;
    cu.intra_luma_mode = {4{6'd26}};
    cu.intra_chroma_mode = 6'd26;
    cu.rqt_root_cbf = 1'b1;
    return cu;
  endfunction

  function automatic tu_record_t base_tu(input int x, input int y, input int log2_size,
                                         input int depth);
    tu_record_t tu;
    tu = '0;
    tu.kind = KindTu;
    tu.x = 4'(x);
    tu.y = 4'(y);
    tu.log2_trafo_size = 3'(log2_size);
    tu.trafo_depth = 3'(depth);
    return tu;
  endfunction

  function automatic group_record_t base_group(input int xs, input int ys);
    group_record_t group;
    group = '0;
    group.kind = KindGroup;
    group.xs = 3'(xs);
    group.ys = 3'(ys);
    return group;
  endfunction

  // an intra CU with one luma and one chroma block
  task automatic intra_slice;
    slice_record_t slice;
    cu_record_t cu;
    tu_record_t tu;
    group_record_t group;
    slice = base_slice(SliceI);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 4);
    send(RecordWidth'(cu));
    tu = base_tu(0, 0, 4, 0);
    tu.cbf_luma = 1'b1;
    tu.cbf_cb = 1'b1;
    send(RecordWidth'(tu));
    group = base_group(1, 0);
    group.level[3] = 16'hfffe;
    send(RecordWidth'(group));
    group = base_group(0, 0);
    send(RecordWidth'(group));
    group = base_group(0, 0);
    group.level[5] = 16'd1;
    send(RecordWidth'(group));
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C30:0 C34:1 C34:0 C33:1 Residual Residual T1 End:1");
    expect_command("First 1,0 size 4 c 0 scan 0 ts 0 sdh 0 tqb 0 tse 0");
    expect_command("Next 0,0");
    expect_command("First 0,0 size 3 c 1 scan 0 ts 0 sdh 0 tqb 0 tse 0");
  endtask

  // an inter CU with band offsets and a motion vector difference
  task automatic inter_slice;
    slice_record_t slice;
    ctu_record_t ctu;
    cu_record_t cu;
    slice = base_slice(SliceP);
    slice.sao_luma = 1'b1;
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndSliceSegment);
    ctu.sao[0].type_idx = 2'd1;
    ctu.sao[0].offset_abs = {5'd1, 5'd7, 5'd0, 5'd3};
    ctu.sao[0].offset_sign = 4'b1001;
    ctu.sao[0].band_position = 5'd10;
    send(RecordWidth'(ctu));
    cu = base_cu(0, 0, 4);
    cu.pred_mode_intra = 1'b0;
    cu.pu[0].mvd_l0_x = 16'sd5;
    cu.pu[0].mvd_l0_y = -16'sd1;
    cu.pu[0].mvp_l0_flag = 1'b1;
    cu.rqt_root_cbf = 1'b0;
    send(RecordWidth'(cu));
    expect_bins({
                "Init:158 C1:1 B0 B1 B1 B1 B0 B0 B1 B1 B1 B1 B1 B1 B1 B1 B0 B1 B0 B1 ",
                "B0 B1 B0 B1 B0 C2:0 C6:0 C11:0 C12:1 C9:0 C27:1 C27:1 C28:1 C28:0 ",
                "B1 B0 B0 B1 B0 B1 C26:1 C18:0 T1 End:1"
                });
  endtask

  // a CU off the z-order walk, then a record dropped before the next slice
  task automatic walk_error;
    slice_record_t slice;
    slice = base_slice(SliceI);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(1, 0, 3)));
    send(RecordWidth'(base_tu(0, 0, 3, 0)));
    expect_bins("Init:30 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorCu));
  endtask

  // a hidden sign against the parity of its group
  task automatic parity_error;
    slice_record_t slice;
    tu_record_t tu;
    group_record_t group;
    slice = base_slice(SliceI);
    slice.sign_data_hiding = 1'b1;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));
    tu = base_tu(0, 0, 4, 0);
    tu.cbf_luma = 1'b1;
    send(RecordWidth'(tu));
    group = base_group(0, 0);
    group.level[0] = 16'hffff;
    group.level[15] = 16'd1;
    send(RecordWidth'(group));
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C30:0 C34:0 C34:0 C33:1 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorParity));
  endtask

  // an 8x8 intra CU with one all-zero transform unit
  task automatic plain_cu(input int x, input int y, input int ctb_x, input string prefix);
    cu_record_t cu;
    tu_record_t tu;
    cu = base_cu(x, y, 3);
    cu.prev_intra_luma_pred_flag = 4'b0001;
    send(RecordWidth'(cu));
    tu = base_tu((x - 2 * ctb_x) * 2, y * 2 % 8, 3, 0);
    send(RecordWidth'(tu));
    expect_bins({prefix, " C16:1 B0 C17:0 C31:0 C34:0 C34:0 C33:0"});
  endtask

  // intra NxN with 4x4 leaves and a qp delta, then CTUs to the right and past the picture edge
  task automatic tree_slice;
    slice_record_t slice;
    ctu_record_t ctu;
    cu_record_t cu;
    tu_record_t tu;
    group_record_t group;
    slice = base_slice(SliceI);
    slice.pic_width = PicDimWidth'(40);
    slice.cu_qp_delta_enabled = 1'b1;
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndNone);
    ctu.store_wpp = 1'b1;
    ctu.snapshot = 1'b1;
    send(RecordWidth'(ctu));
    cu = base_cu(0, 0, 3);
    cu.part_mode = PartNxN;
    cu.prev_intra_luma_pred_flag = 4'b1101;
    cu.mpm_idx = {2'd0, 2'd2, 2'd0, 2'd1};
    cu.rem_intra_luma_pred_mode[1] = 5'd5;
    cu.intra_chroma_pred_mode = 3'd0;
    cu.intra_luma_mode = {6'd26, 6'd26, 6'd26, 6'd10};
    cu.intra_chroma_mode = 6'd10;
    send(RecordWidth'(cu));
    expect_bins(
        "Init:30 C2:1 C12:0 C16:1 C16:0 C16:1 C16:1 B1 B0 B0 B0 B1 B0 B1 B1 B1 B0 C17:1 B0 B0");
    tu = base_tu(0, 0, 2, 1);
    tu.node_cbf_cb = 4'b0001;
    tu.cbf_luma = 1'b1;
    tu.cu_qp_delta = -7'sd7;
    send(RecordWidth'(tu));
    group = base_group(0, 0);
    group.level[0] = 16'd1;
    send(RecordWidth'(group));
    expect_bins("C34:1 C34:0 C32:1 C38:1 C39:1 C39:1 C39:1 C39:1 B1 B0 B1 B1 Residual");
    expect_command("First 0,0 size 2 c 0 scan 2 ts 0 sdh 0 tqb 0 tse 0");
    send(RecordWidth'(base_tu(1, 0, 2, 1)));
    send(RecordWidth'(base_tu(0, 1, 2, 1)));
    tu = base_tu(1, 1, 2, 1);
    tu.cbf_luma = 1'b1;
    send(RecordWidth'(tu));
    send(RecordWidth'(group));
    send(RecordWidth'(group));
    expect_bins("C32:0 C32:0 C32:1 Residual Residual");
    expect_command("First 0,0 size 2 c 0 scan 1 ts 0 sdh 0 tqb 0 tse 0");
    expect_command("First 0,0 size 2 c 1 scan 2 ts 0 sdh 0 tqb 0 tse 0");
    plain_cu(1, 0, 0, "C12:1");
    plain_cu(0, 1, 0, "C12:1");
    plain_cu(1, 1, 0, "C12:1");
    expect_bins("StoreWpp Snapshot T0");

    ctu = base_ctu(1, 0, EndNone);
    ctu.action = ActionContinue;
    ctu.left_available = 1'b1;
    send(RecordWidth'(ctu));
    plain_cu(2, 0, 1, "C3:1 C12:1");
    plain_cu(3, 0, 1, "C12:1");
    plain_cu(2, 1, 1, "C12:1");
    plain_cu(3, 1, 1, "C12:1");
    expect_bins("T0");

    ctu = base_ctu(2, 0, EndSliceSegment);
    ctu.action = ActionContinue;
    ctu.left_available = 1'b1;
    send(RecordWidth'(ctu));
    plain_cu(4, 0, 2, "C12:1");
    plain_cu(4, 1, 2, "C12:1");
    expect_bins("T1 End:1");
  endtask

  // one PCM CU of 8x8 at five and four bits
  task automatic pcm_slice;
    slice_record_t slice;
    cu_record_t cu;
    pcm_record_t pcm;
    string text;
    slice = base_slice(SliceI);
    slice.pcm_enabled = 1'b1;
    slice.log2_min_pcm_cb_size = 3'd3;
    slice.log2_max_pcm_cb_size = 3'd3;
    slice.pcm_bit_depth_luma = 4'd5;
    slice.pcm_bit_depth_chroma = 4'd4;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 3);
    cu.pcm_flag = 1'b1;
    send(RecordWidth'(cu));
    expect_bins("Init:30 C2:1 C12:1 T1 PcmFlush");
    for (int record = 0; record < 6; record++) begin
      pcm = '0;
      pcm.kind = KindPcm;
      for (int sample = 0; sample < PcmSamples; sample ++) begin
        pcm.sample[sample] = 16'((sample + record) % (record < 4 ? 32 : 16));
        for (int bit_index = (record < 4 ? 4 : 3); bit_index >= 0; bit_index--) begin
          expect_bins($sformatf("R%0d", pcm.sample[sample][bit_index]));
        end
      end
      send(RecordWidth'(pcm));
    end
    expect_bins("PcmEnd");
    plain_cu(1, 0, 0, "C12:1 T0");
    plain_cu(0, 1, 0, "C12:1 T0");
    plain_cu(1, 1, 0, "C12:1 T0");
    expect_bins("T1 End:1");
  endtask

  // an abort while a residual block is open
  task automatic abort_block;
    tu_record_t tu;
    group_record_t group;
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));
    tu = base_tu(0, 0, 4, 0);
    tu.cbf_luma = 1'b1;
    send(RecordWidth'(tu));
    group = base_group(1, 0);
    group.level[3] = 16'd2;
    send(RecordWidth'(group));
    repeat (3) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    send(RecordWidth'(base_group(0, 0)));
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C30:0 C34:0 C34:0 C33:1 Residual T1 End:3");
    expect_command("First 1,0 size 4 c 0 scan 0 ts 0 sdh 0 tqb 0 tse 0");
    expect_command("Abort");
    expect_error($sformatf("%0d at 0,0", ErrorAbort));
  endtask

  // B slice with a small bi-predictable CU and skipped neighbours
  task automatic b_slice;
    slice_record_t slice;
    cu_record_t cu;
    slice = base_slice(SliceB);
    slice.amp_enabled = 1'b1;
    slice.transquant_bypass_enabled = 1'b1;
    slice.num_ref_idx_l0_active = 4'd3;
    slice.num_ref_idx_l1_active = 4'd2;
    slice.max_num_merge_cand = 3'd3;
    slice.mvd_l1_zero = 1'b1;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 3);
    cu.transquant_bypass = 1'b1;
    cu.pred_mode_intra = 1'b0;
    cu.part_mode = Part2NxN;
    cu.pu[0].inter_pred_idc = PredL1;
    cu.pu[0].ref_idx_l1 = 4'd1;
    cu.pu[0].mvd_l1_x = 16'sd3;
    cu.pu[1].merge_flag = 1'b1;
    cu.rqt_root_cbf = 1'b0;
    send(RecordWidth'(cu));
    expect_bins({
                "Init:286 C2:1 C5:1 C6:0 C11:0 C12:0 C13:1 C9:0 C23:1 C24:1 C27:1 C27:0 ",
                "C28:1 B0 B1 B0 C26:0 C9:1 C10:0 C18:0"
                });
    cu = base_cu(1, 0, 3);
    cu.cu_skip = 1'b1;
    cu.pu[0].merge_idx = 3'd1;
    send(RecordWidth'(cu));
    cu = base_cu(0, 1, 3);
    cu.cu_skip = 1'b1;
    send(RecordWidth'(cu));
    cu = base_cu(1, 1, 3);
    cu.cu_skip = 1'b1;
    cu.pu[0].merge_idx = 3'd2;
    send(RecordWidth'(cu));
    expect_bins("C5:0 C6:1 C10:1 B0 C5:0 C6:1 C10:0 C5:0 C8:1 C10:1 B1 T1 End:1");
  endtask

  // a 16x16 AMP CU with bi-prediction and mvd_l1_zero_flag
  task automatic amp_slice;
    slice_record_t slice;
    cu_record_t cu;
    slice = base_slice(SliceB);
    slice.amp_enabled = 1'b1;
    slice.num_ref_idx_l0_active = 4'd3;
    slice.num_ref_idx_l1_active = 4'd2;
    slice.max_num_merge_cand = 3'd3;
    slice.mvd_l1_zero = 1'b1;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 4);
    cu.pred_mode_intra = 1'b0;
    cu.part_mode = Part2NxnU;
    cu.pu[0].merge_flag = 1'b1;
    cu.pu[0].merge_idx = 3'd2;
    cu.pu[1].inter_pred_idc = PredBi;
    cu.pu[1].ref_idx_l0 = 4'd2;
    cu.pu[1].ref_idx_l1 = 4'd1;
    cu.pu[1].mvd_l1_x = 16'sd100;
    cu.pu[1].mvp_l1_flag = 1'b1;
    cu.rqt_root_cbf = 1'b0;
    send(RecordWidth'(cu));
    expect_bins({
                "Init:286 C2:0 C6:0 C11:0 C12:0 C13:1 C15:0 B0 C9:1 C10:1 B1 C9:0 C19:1 ",
                "C24:1 C25:1 C27:0 C27:0 C26:0 C24:1 C26:1 C18:0 T1 End:1"
                });
  endtask

  // sixteen groups of one block sent back to back
  task automatic group_burst;
    tu_record_t tu;
    group_record_t group;
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));
    tu = base_tu(0, 0, 4, 0);
    tu.cbf_luma = 1'b1;
    send(RecordWidth'(tu));
    repeat (30) @(negedge clk);
    back_to_back = 1'b1;
    stall_cycles = 0;
    for (int position = 15; position >= 0; position--) begin
      group = base_group(Diagonal4Xs[position], Diagonal4Ys[position]);
      group.level[position] = 16'd1;
      send(RecordWidth'(group));
      if (position == 15)
        expect_command($sformatf(
                       "First %0d,%0d size 4 c 0 scan 0 ts 0 sdh 0 tqb 0 tse 0", group.xs, group.ys
                       ));
      else expect_command($sformatf("Next %0d,%0d", group.xs, group.ys));
    end
    back_to_back = 1'b0;
    if (ReadyPercent == 100 && stall_cycles != 0) begin
      $display("FAIL %0d stall cycles in a group burst", stall_cycles);
      failures++;
    end
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C30:0 C34:0 C34:0 C33:1 Residual T1 End:1");
  endtask

  // bins of a 16x16 intra CU that fills a CTB of 16 and has one empty transform unit
  function automatic string flat_cu16_bins();
    return "C2:0 C16:1 B0 C17:0 C30:0 C34:0 C34:0 C33:0";
  endfunction

  task automatic flat_cu16(input int x, input int y, input int ctb_x, input int ctb_y);
    send(RecordWidth'(base_cu(x, y, 4)));
    send(RecordWidth'(base_tu((x - 2 * ctb_x) * 2, (y - 2 * ctb_y) * 2, 4, 0)));
  endtask

  function automatic string ones(input int count);
    string text;
    text = "";
    for (int bin = 0; bin < count; bin++) text = {text, " B1"};
    return text;
  endfunction

  // an inter NxN CU whose PU record carries PUs 2 and 3, then its transform tree
  task automatic inter_nxn;
    slice_record_t slice;
    cu_record_t cu;
    pu_record_t pu;
    tu_record_t tu;
    group_record_t group;
    slice = base_slice(SliceP);
    slice.log2_min_cb_size = 3'd4;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 4);
    cu.pred_mode_intra = 1'b0;
    cu.part_mode = PartNxN;
    cu.pu[0].merge_flag = 1'b1;
    send(RecordWidth'(cu));
    expect_bins("Init:158 C6:0 C11:0 C12:0 C13:0 C14:0 C9:1 C10:0 C9:0 C27:0 C27:0 C26:0");
    pu = '0;
    pu.kind = KindPu;
    pu.pu[0].merge_flag = 1'b1;
    pu.pu[0].merge_idx = 3'd3;
    pu.pu[1].mvd_l0_x = 16'sd2;
    pu.pu[1].mvd_l0_y = -16'sd1;
    pu.pu[1].mvp_l0_flag = 1'b1;
    send(RecordWidth'(pu));
    expect_bins("C9:1 C10:1 B1 B1 B0 C9:0 C27:1 C27:1 C28:1 C28:0 B0 B0 B0 B1 C26:1 C18:1");
    tu = base_tu(0, 0, 4, 0);
    tu.cbf_luma = 1'b1;
    send(RecordWidth'(tu));
    group = base_group(0, 0);
    group.level[4] = 16'd3;
    send(RecordWidth'(group));
    expect_bins("C30:0 C34:0 C34:0 Residual T1 End:1");
    expect_command("First 0,0 size 4 c 0 scan 0 ts 0 sdh 0 tqb 0 tse 0");

    // without a transform tree the CU ends with its PU record
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu.rqt_root_cbf = 1'b0;
    cu.pu[1].merge_flag = 1'b1;
    send(RecordWidth'(cu));
    pu.pu[1].merge_flag = 1'b1;
    pu.pu[0].merge_idx  = 3'd0;
    send(RecordWidth'(pu));
    expect_bins({
                "Init:158 C6:0 C11:0 C12:0 C13:0 C14:0 C9:1 C10:0 C9:1 C10:0 ",
                "C9:1 C10:0 C9:1 C10:0 C18:0 T1 End:1"
                });

    // a TU record where the PU record belongs
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(cu));
    send(RecordWidth'(tu));
    expect_bins("Init:158 C6:0 C11:0 C12:0 C13:0 C14:0 C9:1 C10:0 C9:1 C10:0 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorRecord));

    // a merge index at MaxNumMergeCand in PU 3
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(cu));
    pu.pu[1].merge_idx = 3'd5;
    send(RecordWidth'(pu));
    expect_bins("Init:158 C6:0 C11:0 C12:0 C13:0 C14:0 C9:1 C10:0 C9:1 C10:0 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorCu));

    // a B slice with a CTB of 32, so inter_pred_idc takes CtDepth 1, and skipped neighbours
    slice = base_slice(SliceB);
    slice.log2_ctb_size = 3'd5;
    slice.log2_min_cb_size = 3'd4;
    slice.num_ref_idx_l0_active = 4'd2;
    slice.num_ref_idx_l1_active = 4'd2;
    slice.pic_width = PicDimWidth'(32);
    slice.pic_height = PicDimWidth'(32);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 4);
    cu.pred_mode_intra = 1'b0;
    cu.part_mode = PartNxN;
    cu.rqt_root_cbf = 1'b0;
    cu.pu[0].inter_pred_idc = PredBi;
    cu.pu[0].ref_idx_l0 = 4'd1;
    cu.pu[0].mvd_l1_x = 16'sd1;
    cu.pu[0].mvp_l1_flag = 1'b1;
    cu.pu[1].merge_flag = 1'b1;
    cu.pu[1].merge_idx = 3'd4;
    send(RecordWidth'(cu));
    expect_bins({
                "Init:286 C2:1 C6:0 C11:0 C12:0 C13:0 C14:0 ",
                "C9:0 C20:1 C24:1 C27:0 C27:0 C26:0 C24:0 C27:1 C27:0 C28:0 B0 C26:1 ",
                "C9:1 C10:1 B1 B1 B1"
                });
    pu = '0;
    pu.kind = KindPu;
    pu.pu[0].inter_pred_idc = PredL1;
    pu.pu[0].ref_idx_l1 = 4'd1;
    pu.pu[0].mvd_l1_y = -16'sd3;
    pu.pu[1].merge_flag = 1'b1;
    send(RecordWidth'(pu));
    expect_bins("C9:0 C20:0 C23:1 C24:1 C27:0 C27:1 C28:1 B0 B1 B1 C26:0 C9:1 C10:0 C18:0");
    for (int index = 1; index < 4; index++) begin
      cu = base_cu((index % 2) * 2, (index / 2) * 2, 4);
      cu.cu_skip = 1'b1;
      send(RecordWidth'(cu));
    end
    expect_bins("C6:1 C10:0 C6:1 C10:0 C8:1 C10:0 T1 End:1");

    // inter 2Nx2N at the minimum size of 16 has a part_mode of one bin
    slice = base_slice(SliceP);
    slice.log2_min_cb_size = 3'd4;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 4);
    cu.pred_mode_intra = 1'b0;
    cu.rqt_root_cbf = 1'b0;
    send(RecordWidth'(cu));
    expect_bins("Init:158 C6:0 C11:0 C12:1 C9:0 C27:0 C27:0 C26:0 C18:0 T1 End:1");

    // inter NxN at 8x8 cannot be coded
    slice = base_slice(SliceP);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 3);
    cu.pred_mode_intra = 1'b0;
    cu.part_mode = PartNxN;
    send(RecordWidth'(cu));
    expect_bins("Init:158 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorCu));
  endtask

  // synchronize and restore, first from stores never written since reset
  task automatic store_slices;
    slice_record_t slice;
    ctu_record_t   ctu;
    slice = base_slice(SliceI);
    slice.slice_qp = -7'sd12;
    slice.pic_width = PicDimWidth'(32);
    slice.pic_height = PicDimWidth'(32);
    slice.entropy_coding_sync = 1'b1;
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndSubstream);
    ctu.action = ActionRestore;
    send(RecordWidth'(ctu));
    flat_cu16(0, 0, 0, 0);
    expect_bins({"Init:116 ", flat_cu16_bins(), " T0 T1 End:0"});
    ctu = base_ctu(1, 0, EndSliceSegment);
    ctu.action = ActionSync;
    send(RecordWidth'(ctu));
    flat_cu16(2, 0, 1, 0);
    expect_bins({"Init:116 ", flat_cu16_bins(), " T1 End:1"});

    // two rows in wavefronts, the second synchronized from the first
    slice.slice_qp = 7'sd22;
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndNone);
    send(RecordWidth'(ctu));
    flat_cu16(0, 0, 0, 0);
    ctu = base_ctu(1, 0, EndSubstream);
    ctu.action = ActionContinue;
    ctu.left_available = 1'b1;
    ctu.store_wpp = 1'b1;
    send(RecordWidth'(ctu));
    flat_cu16(2, 0, 1, 0);
    expect_bins({"Init:22 ", flat_cu16_bins(), " T0 ", flat_cu16_bins(), " StoreWpp T0 T1 End:0"});
    ctu = base_ctu(0, 1, EndNone);
    ctu.action = ActionSync;
    ctu.above_available = 1'b1;
    send(RecordWidth'(ctu));
    flat_cu16(0, 2, 0, 1);
    ctu = base_ctu(1, 1, EndSliceSegment);
    ctu.action = ActionContinue;
    ctu.left_available = 1'b1;
    ctu.above_available = 1'b1;
    ctu.store_dependent = 1'b1;
    send(RecordWidth'(ctu));
    flat_cu16(2, 2, 1, 1);
    expect_bins({"Sync ", flat_cu16_bins(), " T0 ", flat_cu16_bins(), " StoreDependent T1 End:1"});

    // a dependent slice segment that starts a row under WPP synchronizes
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 1, EndSliceSegment);
    ctu.action = ActionSync;
    ctu.above_available = 1'b1;
    send(RecordWidth'(ctu));
    flat_cu16(0, 2, 0, 1);
    expect_bins({"Sync ", flat_cu16_bins(), " T1 End:1"});

    // a dependent slice segment restores the store of the previous one
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndSliceSegment);
    ctu.action = ActionRestore;
    send(RecordWidth'(ctu));
    flat_cu16(0, 0, 0, 0);
    expect_bins({"Restore ", flat_cu16_bins(), " T1 End:1"});
  endtask

  // transform skip on 4x4 blocks, and a transquant bypass CU whose hidden sign is not checked
  task automatic skip_bypass_slice;
    slice_record_t slice;
    cu_record_t cu;
    tu_record_t tu;
    group_record_t group;
    slice = base_slice(SliceI);
    slice.transform_skip_enabled = 1'b1;
    slice.transquant_bypass_enabled = 1'b1;
    slice.sign_data_hiding = 1'b1;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 3);
    cu.prev_intra_luma_pred_flag = 4'b0001;
    send(RecordWidth'(cu));
    expect_bins("Init:30 C2:1 C5:0 C12:1 C16:1 B0 C17:0");
    group = base_group(0, 0);
    group.level[2] = -16'sd2;
    tu = base_tu(0, 0, 2, 1);
    tu.node_cbf_cb = 4'b0001;
    tu.cbf_luma = 1'b1;
    tu.transform_skip = 3'b001;
    send(RecordWidth'(tu));
    send(RecordWidth'(group));
    send(RecordWidth'(base_tu(1, 0, 2, 1)));
    send(RecordWidth'(base_tu(0, 1, 2, 1)));
    tu = base_tu(1, 1, 2, 1);
    tu.cbf_luma = 1'b1;
    tu.transform_skip = 3'b010;
    send(RecordWidth'(tu));
    send(RecordWidth'(group));
    send(RecordWidth'(group));
    expect_bins("C31:1 C34:1 C34:0 C32:1 Residual C32:0 C32:0 C32:1 Residual Residual");
    expect_command("First 0,0 size 2 c 0 scan 1 ts 1 sdh 1 tqb 0 tse 1");
    expect_command("First 0,0 size 2 c 0 scan 1 ts 0 sdh 1 tqb 0 tse 1");
    expect_command("First 0,0 size 2 c 1 scan 1 ts 1 sdh 1 tqb 0 tse 1");

    cu = base_cu(1, 0, 3);
    cu.prev_intra_luma_pred_flag = 4'b0001;
    cu.transquant_bypass = 1'b1;
    send(RecordWidth'(cu));
    tu = base_tu(2, 0, 3, 0);
    tu.cbf_luma = 1'b1;
    tu.transform_skip = 3'b111;
    send(RecordWidth'(tu));
    group = base_group(0, 0);
    group.level[0] = -16'sd1;
    group.level[15] = 16'sd1;
    send(RecordWidth'(group));
    expect_bins("C5:1 C12:1 C16:1 B0 C17:0 C31:0 C34:0 C34:0 C33:1 Residual");
    expect_command("First 0,0 size 3 c 0 scan 1 ts 0 sdh 1 tqb 1 tse 1");
    for (int index = 0; index < 2; index++) begin
      cu = base_cu(index, 1, 3);
      cu.prev_intra_luma_pred_flag = 4'b0001;
      send(RecordWidth'(cu));
      send(RecordWidth'(base_tu(index * 2, 2, 3, 0)));
      expect_bins("C5:0 C12:1 C16:1 B0 C17:0 C31:0 C34:0 C34:0 C33:0");
    end
    expect_bins("T1 End:1");
  endtask

  // SAO at 10 bits, with offsets at the largest value that the bit depth allows
  task automatic sao_10bit_slice;
    slice_record_t slice;
    ctu_record_t   ctu;
    slice = base_slice(SliceI);
    slice.bit_depth_luma = 4'd10;
    slice.bit_depth_chroma = 4'd10;
    slice.sao_luma = 1'b1;
    slice.sao_chroma = 1'b1;
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndSliceSegment);
    ctu.sao[0].type_idx = 2'd1;
    ctu.sao[0].offset_abs = {5'd1, 5'd20, 5'd0, 5'd31};
    ctu.sao[0].offset_sign = 4'b0101;
    ctu.sao[0].band_position = 5'd3;
    ctu.sao[1].type_idx = 2'd2;
    ctu.sao[1].offset_abs = {5'd4, 5'd3, 5'd2, 5'd1};
    ctu.sao[1].eo_class = 2'd2;
    ctu.sao[2].type_idx = 2'd2;
    ctu.sao[2].offset_abs = {5'd31, 5'd0, 5'd0, 5'd0};
    ctu.sao[2].eo_class = 2'd2;
    send(RecordWidth'(ctu));
    flat_cu16(0, 0, 0, 0);
    expect_bins({"Init:30 C1:1 B0", ones(31), " B0", ones(20), " B0 B1 B0 B1 B1 B0 B0 B0 B0 B1 B1"
                });
    expect_bins("C1:1 B1 B1 B0 B1 B1 B0 B1 B1 B1 B0 B1 B1 B1 B1 B0 B1 B0");
    expect_bins({"B0 B0 B0", ones(31)});
    expect_bins({flat_cu16_bins(), " T1 End:1"});
  endtask

  // CTBs of 32 and 64, inside the picture and across its right and bottom edges
  task automatic ctb_size_slices;
    slice_record_t slice;
    tu_record_t tu;
    slice = base_slice(SliceI);
    slice.log2_ctb_size = 3'd5;
    slice.log2_max_tb_size = 3'd5;
    slice.pic_width = PicDimWidth'(32);
    slice.pic_height = PicDimWidth'(32);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 5)));
    send(RecordWidth'(base_tu(0, 0, 5, 0)));
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C29:0 C34:0 C34:0 C33:0 T1 End:1");

    slice.log2_ctb_size = 3'd6;
    slice.pic_width = PicDimWidth'(64);
    slice.pic_height = PicDimWidth'(64);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 6)));
    for (int leaf = 0; leaf < 4; leaf++) begin
      tu = base_tu((leaf % 2) * 8, (leaf / 2) * 8, 5, 1);
      send(RecordWidth'(tu));
    end
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C34:0 C34:0 C32:0 C32:0 C32:0 C32:0 T1 End:1");

    // a picture of 24x16 in one CTB of 64, so the CUs skip the units outside it
    slice.log2_max_tb_size = 3'd4;
    slice.pic_width = PicDimWidth'(24);
    slice.pic_height = PicDimWidth'(16);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    flat_cu16(0, 0, 0, 0);
    expect_bins({"Init:30 ", flat_cu16_bins()});
    plain_cu(2, 0, 0, "C12:1");
    plain_cu(2, 1, 0, "C12:1");
    expect_bins("T1 End:1");

    // the same picture with its last CU before the one above it
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    flat_cu16(0, 0, 0, 0);
    send(RecordWidth'(base_cu(2, 1, 3)));
    expect_bins({"Init:30 ", flat_cu16_bins(), " T1 End:3"});
    expect_error($sformatf("%0d at 0,0", ErrorCu));
  endtask

  // one slice of a 16x16 CU, which leaves CTB (0, 0) as the last one accepted
  task automatic flat_slice;
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    flat_cu16(0, 0, 0, 0);
    expect_bins({"Init:30 ", flat_cu16_bins(), " T1 End:1"});
  endtask

  function automatic pcm_record_t pcm_samples(input int first, input int limit);
    pcm_record_t pcm;
    pcm = '0;
    pcm.kind = KindPcm;
    for (int sample = 0; sample < PcmSamples; sample ++)
    pcm.sample[sample] = 16'((first + sample) % limit);
    return pcm;
  endfunction

  // skipped CUs of one size filling a CTB at unit position (x, y)
  task automatic skipped_cus(input int x, input int y, input int log2_size, input int count);
    cu_record_t cu;
    for (int index = 0; index < count; index++) begin
      cu = base_cu(x + index % 2, y + index / 2, log2_size);
      cu.cu_skip = 1'b1;
      send(RecordWidth'(cu));
    end
  endtask

  // the last CTB column of a picture 8,192 wide at every CTB size, and CTUs whose origin is
  // past 2,048 units
  task automatic wide_picture;
    slice_record_t slice;
    slice = base_slice(SliceP);
    slice.slice_qp = 7'sd26;
    slice.max_num_merge_cand = 3'd2;
    slice.pic_width = PicDimWidth'(8192);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(511, 0, EndSliceSegment)));
    skipped_cus(1022, 0, 3, 4);
    expect_bins("Init:154 C2:1 C6:1 C10:0 C7:1 C10:0 C7:1 C10:0 C8:1 C10:0 T1 End:1");

    slice.log2_ctb_size = 3'd5;
    slice.pic_height = PicDimWidth'(32);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(255, 0, EndSliceSegment)));
    skipped_cus(1020, 0, 5, 1);
    expect_bins("Init:154 C2:0 C6:1 C10:0 T1 End:1");

    slice.log2_ctb_size = 3'd6;
    slice.pic_height = PicDimWidth'(64);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(127, 0, EndSliceSegment)));
    skipped_cus(1016, 0, 6, 1);
    expect_bins("Init:154 C2:0 C6:1 C10:0 T1 End:1");

    slice.pic_width  = PicDimWidth'(64);
    slice.pic_height = PicDimWidth'(64);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(256, 0, EndSliceSegment)));
    skipped_cus(0, 0, 6, 1);
    expect_error($sformatf("%0d at 256,0", ErrorCtu));
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 256, EndSliceSegment)));
    skipped_cus(0, 0, 6, 1);
    expect_error($sformatf("%0d at 0,256", ErrorCtu));
  endtask

  // CTU records that the record order does not expect carry their own address, and an error
  // while dropping carries that of the last CTU record accepted
  task automatic unexpected_ctu;
    slice_record_t slice;
    ctu_record_t   ctu;
    slice = base_slice(SliceP);
    slice.max_num_merge_cand = 3'd2;
    slice.pic_width = PicDimWidth'(32);
    slice.pic_height = PicDimWidth'(32);
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndNone)));
    skipped_cus(0, 0, 3, 4);
    ctu = base_ctu(1, 0, EndNone);
    ctu.action = ActionContinue;
    ctu.left_available = 1'b1;
    send(RecordWidth'(ctu));
    skipped_cus(2, 0, 3, 1);
    ctu = base_ctu(1, 1, EndSliceSegment);
    ctu.action = ActionContinue;
    send(RecordWidth'(ctu));
    expect_bins("Init:158 C2:1 C6:1 C10:0 C7:1 C10:0 C7:1 C10:0 C8:1 C10:0 T0");
    expect_bins("C3:1 C7:1 C10:0 T1 End:3");
    expect_error($sformatf("%0d at 1,1", ErrorRecord));

    // a CTU record after the CTU that ended the slice segment
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    skipped_cus(0, 0, 3, 4);
    send(RecordWidth'(base_ctu(1, 0, EndSliceSegment)));
    expect_bins("Init:158 C2:1 C6:1 C10:0 C7:1 C10:0 C7:1 C10:0 C8:1 C10:0 T1 End:1");
    expect_error($sformatf("%0d at 1,0", ErrorRecord));

    // a dropped CTU record, then a slice record out of range
    send(RecordWidth'(base_ctu(0, 1, EndSliceSegment)));
    slice.bit_depth_luma = 4'd11;
    send(RecordWidth'(slice));
    expect_error($sformatf("%0d at 0,1", ErrorSlice));
  endtask

  // an abort while the bin stream is held is captured two edges after it is sampled
  task automatic abort_stalled;
    slice_record_t slice;
    ctu_record_t   ctu;
    int unsigned   seen;
    slice = base_slice(SliceP);
    slice.max_num_merge_cand = 3'd2;
    slice.pic_width = PicDimWidth'(64);
    hold_packets = 1'b1;
    back_to_back = 1'b1;
    fork
      begin
        send(RecordWidth'(slice));
        for (int x = 0; x < 4; x++) begin
          ctu = base_ctu(x, 0, x == 3 ? EndSliceSegment : EndNone);
          ctu.action = x == 0 ? ActionInit : ActionContinue;
          ctu.left_available = x != 0;
          send(RecordWidth'(ctu));
          skipped_cus(2 * x, 0, 3, 4);
        end
      end
      repeat (40) @(negedge clk);
    join_any
    disable fork;
    rec_valid = 1'b0;
    back_to_back = 1'b0;
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (10) @(negedge clk);
    expect_capture("abort with the bins held", abort_at, 2);
    hold_packets = 1'b0;
    wait_idle();
    expect_error($sformatf("%0d at %0d,%0d", ErrorAbort, last_ctu_x, last_ctu_y));

    // the bins before an abort depend on when it came, but the cut ends them
    seen = seen_bins.size();
    if (seen < 2 || seen_bins[seen-2] != "T1" || seen_bins[seen-1] != "End:3") begin
      $display("FAIL the substream did not end with the cut of the abort");
      failures++;
    end
    seen_bins.delete();
  endtask

  // a group error is captured two edges after its record is accepted, also while the record
  // waits for room in the residual queue
  task automatic error_stalled;
    tu_record_t tu;
    group_record_t group;
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));
    tu = base_tu(0, 0, 4, 0);
    tu.cbf_luma = 1'b1;
    send(RecordWidth'(tu));
    hold_residual = 1'b1;
    group = base_group(3, 3);
    group.level[0] = 16'd1;
    send(RecordWidth'(group));
    group = base_group(2, 3);
    group.level[0] = 16'd1;
    send(RecordWidth'(group));
    send(RecordWidth'(group));
    repeat (10) @(negedge clk);
    expect_capture("group error with the residual queue full", accepted_at, 2);
    hold_residual = 1'b0;
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C30:0 C34:0 C34:0 C33:1 Residual T1 End:3");
    expect_command("First 3,3 size 4 c 0 scan 0 ts 0 sdh 0 tqb 0 tse 0");
    expect_command("Next 2,3");
    expect_command("Abort");
    expect_error($sformatf("%0d at 0,0", ErrorGroup));
  endtask

  // Records accepted up to the edge before an abort is sampled are checked first. The error of
  // a CU record accepted at that edge falls in the cycle of the abort and is the one reported.
  task automatic abort_after_errors;
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_tu(0, 0, 4, 0)));
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (5) @(negedge clk);
    expect_capture("abort after a record error", abort_at, 2);
    expect_bins("Init:30 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorRecord));
    expect_error($sformatf("%0d at 0,0", ErrorAbort));

    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(1, 0, 3)));
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (5) @(negedge clk);
    expect_capture("abort with a CU error", abort_at, 2);
    expect_bins("Init:30 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorCu));
  endtask

  // every record error kind, each in a slice of its own
  task automatic error_slices;
    slice_record_t slice;
    ctu_record_t ctu;
    tu_record_t tu;
    group_record_t group;
    cu_record_t cu;
    pcm_record_t pcm;
    logic [RecordWidth-1:0] record;
    string text;

    // slice fields, also while dropping
    flat_slice();
    slice = base_slice(SliceI);
    slice.bit_depth_luma = 4'd11;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    slice = base_slice(SliceI);
    slice.log2_min_tb_size = 3'd3;
    send(RecordWidth'(slice));
    expect_error($sformatf("%0d at 0,0", ErrorSlice));
    expect_error($sformatf("%0d at 0,0", ErrorSlice));

    // a CTU outside the picture, before any substream is open
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(5, 0, EndSliceSegment)));
    expect_error($sformatf("%0d at 5,0", ErrorCtu));

    // an SAO offset above the limit of 8 bits
    slice = base_slice(SliceI);
    slice.sao_luma = 1'b1;
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndSliceSegment);
    ctu.sao[0].type_idx = 2'd2;
    ctu.sao[0].offset_abs[1] = 5'd8;
    send(RecordWidth'(ctu));
    expect_error($sformatf("%0d at 0,0", ErrorCtu));

    // CTU actions and addresses inside a substream
    slice = base_slice(SliceI);
    slice.pic_width = PicDimWidth'(32);
    for (int variant = 0; variant < 2; variant++) begin
      send(RecordWidth'(slice));
      send(RecordWidth'(base_ctu(1, 0, EndNone)));
      flat_cu16(2, 0, 1, 0);
      ctu = base_ctu(variant, 0, EndSliceSegment);
      ctu.action = variant == 0 ? ActionContinue : ActionInit;
      send(RecordWidth'(ctu));
      expect_bins({"Init:30 ", flat_cu16_bins(), " T0 T1 End:3"});
      expect_error($sformatf("%0d at %0d,0", ErrorCtu, variant));
    end

    // a slice segment cannot start by continuing
    send(RecordWidth'(base_slice(SliceI)));
    ctu = base_ctu(0, 0, EndSliceSegment);
    ctu.action = ActionContinue;
    send(RecordWidth'(ctu));
    expect_error($sformatf("%0d at 0,0", ErrorCtu));

    // records of kind 0 and 8 inside a CTU
    for (int kind = 0; kind <= 8; kind += 8) begin
      send(RecordWidth'(base_slice(SliceI)));
      send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
      record = '0;
      record[3:0] = 4'(kind);
      send(record);
      expect_bins("Init:30 T1 End:3");
      expect_error($sformatf("%0d at 0,0", ErrorRecord));
    end

    // a leaf whose depth disagrees with its size
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));
    send(RecordWidth'(base_tu(0, 0, 4, 1)));
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorTu));

    // a group out of coding order closes the open block
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));
    tu = base_tu(0, 0, 4, 0);
    tu.cbf_luma = 1'b1;
    send(RecordWidth'(tu));
    group = base_group(1, 0);
    group.level[0] = 16'd1;
    send(RecordWidth'(group));
    send(RecordWidth'(group));
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C30:0 C34:0 C34:0 C33:1 Residual T1 End:3");
    expect_command("First 1,0 size 4 c 0 scan 0 ts 0 sdh 0 tqb 0 tse 0");
    expect_command("Abort");
    expect_error($sformatf("%0d at 0,0", ErrorGroup));

    // an all-zero first group
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));
    send(RecordWidth'(tu));
    send(RecordWidth'(base_group(0, 0)));
    expect_bins("Init:30 C2:0 C16:1 B0 C17:0 C30:0 C34:0 C34:0 C33:1 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorGroup));

    // a PCM record that no PCM CU expects
    send(RecordWidth'(base_slice(SliceI)));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(pcm_samples(0, 2)));
    expect_bins("Init:30 T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorPcm));

    // a sample at the limit of its bit depth inside the PCM samples, which first ends them
    slice = base_slice(SliceI);
    slice.pcm_enabled = 1'b1;
    slice.log2_min_pcm_cb_size = 3'd3;
    slice.log2_max_pcm_cb_size = 3'd4;
    slice.pcm_bit_depth_luma = 4'd5;
    slice.pcm_bit_depth_chroma = 4'd4;
    send(RecordWidth'(slice));
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    cu = base_cu(0, 0, 4);
    cu.pcm_flag = 1'b1;
    send(RecordWidth'(cu));
    expect_bins("Init:30 C2:0 T1 PcmFlush");
    pcm = pcm_samples(7, 32);
    send(RecordWidth'(pcm));
    text = "";
    for (int sample = 0; sample < PcmSamples; sample ++) begin
      for (int bit_index = 4; bit_index >= 0; bit_index--) begin
        text = {text, $sformatf(" R%0d", pcm.sample[sample][bit_index])};
      end
    end
    expect_bins(text);
    pcm = pcm_samples(20, 33);
    send(RecordWidth'(pcm));
    expect_bins("PcmEnd T1 End:3");
    expect_error($sformatf("%0d at 0,0", ErrorPcm));
  endtask

  // no record is taken while the coder is disabled, and the stream goes on after it
  task automatic disabled_coder;
    int unsigned taken;
    coder_enable = 1'b0;
    rec_valid = 1'b1;
    rec_data = RecordWidth'(base_slice(SliceI));
    taken = 0;
    repeat (20) begin
      @(posedge clk);
      if (rec_ready) taken++;
    end
    if (taken != 0) begin
      $display("FAIL %0d records taken while the coder is disabled", taken);
      failures++;
    end
    @(negedge clk);
    coder_enable = 1'b1;
    do @(posedge clk); while (!rec_ready);
    @(negedge clk);
    rec_valid = 1'b0;
    send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
    send(RecordWidth'(base_cu(0, 0, 4)));

    // disabled between the records of a CTU, the accepted ones are still coded
    coder_enable = 1'b0;
    repeat (4) @(negedge clk);
    for (int cycle = 0; cycle < 400 && !syntax_idle; cycle++) @(negedge clk);
    if (seen_bins.size() != 5) begin
      $display("FAIL %0d bins seen while disabled, expected 5", seen_bins.size());
      failures++;
    end
    coder_enable = 1'b1;
    send(RecordWidth'(base_tu(0, 0, 4, 0)));
    expect_bins({"Init:30 ", flat_cu16_bins(), " T1 End:1"});
  endtask

  // a reset in the middle of a residual block, and a slice offered in the first cycle after it
  task automatic reset_traffic;
    slice_record_t slice;
    ctu_record_t ctu;
    tu_record_t tu;
    group_record_t group;
    int unsigned taken;
    slice = base_slice(SliceI);
    send(RecordWidth'(slice));
    ctu = base_ctu(0, 0, EndSliceSegment);
    ctu.store_dependent = 1'b1;
    send(RecordWidth'(ctu));
    flat_cu16(0, 0, 0, 0);
    expect_bins({"Init:30 ", flat_cu16_bins(), " StoreDependent T1 End:1"});
    wait_idle();
    check_and_clear("before reset");

    fork
      begin
        send(RecordWidth'(slice));
        send(RecordWidth'(base_ctu(0, 0, EndSliceSegment)));
        send(RecordWidth'(base_cu(0, 0, 4)));
        tu = base_tu(0, 0, 4, 0);
        tu.cbf_luma = 1'b1;
        send(RecordWidth'(tu));
        back_to_back = 1'b1;
        for (int position = 15; position >= 0; position--) begin
          group = base_group(Diagonal4Xs[position], Diagonal4Ys[position]);
          group.level[position] = 16'd1;
          send(RecordWidth'(group));
        end
      end
      begin
        repeat (14) @(negedge clk);
      end
    join_any
    disable fork;
    back_to_back = 1'b0;
    rst_n = 1'b0;
    rec_valid = 1'b0;
    reset_checked = 1'b1;
    repeat (4) @(negedge clk);
    seen_bins.delete();
    seen_commands.delete();
    seen_errors.delete();
    if (!syntax_idle) begin
      $display("FAIL the unit is not idle in reset");
      failures++;
    end

    // the store written before the reset is lost
    rst_n = 1'b1;
    rec_valid = 1'b1;
    rec_data = RecordWidth'(slice);
    taken = 0;
    @(posedge clk);
    while (!rec_ready) begin
      @(posedge clk);
      taken++;
    end
    @(negedge clk);
    rec_valid = 1'b0;
    if (taken > 1) begin
      $display("FAIL the first record after reset waited %0d cycles", taken);
      failures++;
    end
    ctu.action = ActionRestore;
    ctu.store_dependent = 1'b0;
    send(RecordWidth'(ctu));
    flat_cu16(0, 0, 0, 0);
    expect_bins({"Init:30 ", flat_cu16_bins(), " T1 End:1"});
  endtask

  task automatic compare(input string name, ref string seen[$], ref string expected[$]);
    int unsigned length;
    length = seen.size() > expected.size() ? seen.size() : expected.size();
    for (int unsigned index = 0; index < length; index++) begin
      string seen_text;
      string expected_text;
      seen_text = index < seen.size() ? seen[index] : "(none)";
      expected_text = index < expected.size() ? expected[index] : "(none)";
      if (seen_text != expected_text) begin
        $display("FAIL %s %0d: expected %s, seen %s", name, index, expected_text, seen_text);
        failures++;
      end
    end
  endtask

  task automatic wait_idle;
    repeat (20) @(negedge clk);
    while (!syntax_idle) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  task automatic check_and_clear(input string name);
    compare({name, " bin"}, seen_bins, expected_bins);
    compare({name, " command"}, seen_commands, expected_commands);
    compare({name, " error"}, seen_errors, expected_errors);
    seen_bins.delete();
    expected_bins.delete();
    seen_commands.delete();
    expected_commands.delete();
    seen_errors.delete();
    expected_errors.delete();
  endtask

  initial begin
    rst_n = 1'b0;
    rec_valid = 1'b0;
    rec_data = '0;
    coder_enable = 1'b1;
    abort = 1'b0;
    failures = 0;
    back_to_back = 1'b0;
    ctus_done = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    store_slices();
    intra_slice();
    inter_slice();
    walk_error();
    parity_error();
    tree_slice();
    pcm_slice();
    abort_block();
    b_slice();
    amp_slice();
    group_burst();
    wait_idle();
    check_and_clear("first");
    if (ctus_done != 17) begin
      $display("FAIL %0d CTUs done, expected 17", ctus_done);
      failures++;
    end

    inter_nxn();
    skip_bypass_slice();
    sao_10bit_slice();
    ctb_size_slices();
    error_slices();
    wait_idle();
    check_and_clear("second");

    wide_picture();
    wait_idle();
    check_and_clear("picture edge");

    unexpected_ctu();
    wait_idle();
    check_and_clear("error address");

    abort_stalled();
    error_stalled();
    abort_after_errors();
    wait_idle();
    check_and_clear("abort");

    disabled_coder();
    wait_idle();
    check_and_clear("disabled");

    reset_traffic();
    wait_idle();
    check_and_clear("after reset");

    $display("%0d context bins in %0d packets, %0d bypass bins in %0d packets, %0d cycles",
             context_bins, context_packets, bypass_bins, bypass_packets, cycles);
    if (dut.u_syntax_sva.failures != 0) begin
      $display("FAIL %0d assertions failed", dut.u_syntax_sva.failures);
      failures++;
    end
    if (failures != 0) $fatal(1, "FAIL alt_cabac_syntax_tb: %0d failures", failures);
    $display("PASS alt_cabac_syntax_tb");
    $finish;
  end

endmodule
