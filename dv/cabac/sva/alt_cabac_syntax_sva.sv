module alt_cabac_syntax_sva
  import alt_cabac_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rec_valid,
    input logic                     rec_ready,
    input logic              [ 3:0] rec_data,
    input logic                     coder_enable,
    input logic                     abort,
    input logic                     syntax_packet_valid,
    input logic                     syntax_packet_ready,
    input bin_packet_t              syntax_packet,
    input logic                     syntax_residual_valid,
    input logic                     syntax_residual_ready,
    input residual_command_t        syntax_residual,
    input logic                     error_valid,
    input error_kind_e              error_kind,
    input logic                     dropping,
    input logic                     syntax_idle,
    // internal state
    input logic                     front_item_valid,
    input logic                     front_item_ready,
    input logic                     front_residual_valid,
    input logic                     front_residual_ready,
    input logic                     emit_valid,
    input logic                     emit_ready,
    input bin_packet_t              emit_packet,
    input logic                     emit_shrink,
    input bin_packet_t              emit_rest,
    input logic                     held_valid,
    input logic                     held_consume,
    input logic              [31:0] held_low,
    input logic                     cu_prepared
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // failed assertions, which the testbench reads at its end
  int unsigned failures = 0;

  // residual blocks as the residual unit sees them
  logic block_open;
  logic residual_take;

  assign residual_take = syntax_residual_valid && syntax_residual_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open <= 1'b0;
    end else if (residual_take) begin
      block_open <= !syntax_residual.abort &&
          !(syntax_residual.xs == '0 && syntax_residual.ys == '0);
    end
  end

  // stores that left since reset
  logic packet_take;
  logic wpp_stored;
  logic dependent_stored;

  assign packet_take = syntax_packet_valid && syntax_packet_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpp_stored <= 1'b0;
      dependent_stored <= 1'b0;
    end else if (packet_take) begin
      if (syntax_packet.kind == PacketStoreWpp) wpp_stored <= 1'b1;
      if (syntax_packet.kind == PacketStoreDependent) dependent_stored <= 1'b1;
    end
  end

  // handshakes
  a_packet_stable :
  assert property (syntax_packet_valid && !syntax_packet_ready |=> syntax_packet_valid && $stable(
      syntax_packet
  ))
  else begin
    failures++;
    $error("%m failed");
  end

  a_residual_stable :
  assert property (syntax_residual_valid && !syntax_residual_ready |=>
                   syntax_residual_valid && $stable(
      syntax_residual
  ))
  else begin
    failures++;
    $error("%m failed");
  end

  // the join may take the front of a packet that waits, and leaves the rest
  a_emit_stable :
  assert property (emit_valid && !emit_ready |=> emit_valid && emit_packet == $past(
      emit_shrink ? emit_rest : emit_packet
  ))
  else begin
    failures++;
    $error("%m failed");
  end

  a_shrink_waits :
  assert property (emit_shrink |-> emit_valid && !emit_ready && emit_rest.count != '0 &&
                   emit_rest.count < emit_packet.count)
  else begin
    failures++;
    $error("%m failed");
  end

  a_item_push_room :
  assert property (front_item_valid |-> front_item_ready)
  else begin
    failures++;
    $error("%m failed");
  end

  a_residual_push_room :
  assert property (front_residual_valid |-> front_residual_ready)
  else begin
    failures++;
    $error("%m failed");
  end

  a_disabled_holds :
  assert property (!coder_enable |-> !rec_ready)
  else begin
    failures++;
    $error("%m failed");
  end

  // packet forms
  a_context_count :
  assert property (syntax_packet_valid && syntax_packet.kind == PacketContext |->
                   syntax_packet.count inside {5'd1, 5'd2} &&
                   syntax_packet.ctx0 < ctx_index_t'(NumContexts) &&
                   (syntax_packet.count == 5'd1 || syntax_packet.ctx1 < ctx_index_t'(NumContexts)))
  else begin
    failures++;
    $error("%m failed");
  end

  a_bypass_count :
  assert property (syntax_packet_valid && syntax_packet.kind == PacketBypass |->
                   syntax_packet.count >= 5'd1 && syntax_packet.count <= 5'(MaxBypassBins))
  else begin
    failures++;
    $error("%m failed");
  end

  a_raw_count :
  assert property (syntax_packet_valid && syntax_packet.kind == PacketRaw |->
                   syntax_packet.count >= 5'd1 && syntax_packet.count <= 5'(MaxRawBits))
  else begin
    failures++;
    $error("%m failed");
  end

  a_no_block_end :
  assert property (syntax_packet_valid |-> syntax_packet.kind != PacketBlockEnd &&
                   syntax_packet.kind <= PacketResidual)
  else begin
    failures++;
    $error("%m failed");
  end

  // residual commands open and close blocks in turn
  a_first_opens :
  assert property (syntax_residual_valid && !syntax_residual.abort |->
                   syntax_residual.first == !block_open)
  else begin
    failures++;
    $error("%m failed");
  end

  a_abort_closes_open_block :
  assert property (syntax_residual_valid && syntax_residual.abort |-> block_open)
  else begin
    failures++;
    $error("%m failed");
  end

  // a store never written since reset is never loaded
  a_sync_after_store :
  assert property (syntax_packet_valid && syntax_packet.kind == PacketSync |-> wpp_stored)
  else begin
    failures++;
    $error("%m failed");
  end

  a_restore_after_store :
  assert property (syntax_packet_valid && syntax_packet.kind == PacketRestore |-> dependent_stored)
  else begin
    failures++;
    $error("%m failed");
  end

  // an accepted record waits for its checks unchanged
  a_held_kept :
  assert property (held_valid && !held_consume |=> held_valid && $stable(held_low))
  else begin
    failures++;
    $error("%m failed");
  end

  a_held_before_ready :
  assert property (held_valid && !held_consume |-> !rec_ready)
  else begin
    failures++;
    $error("%m failed");
  end

  // a CU is prepared only while it is held
  a_prepared_held :
  assert property (cu_prepared |-> held_valid)
  else begin
    failures++;
    $error("%m failed");
  end

  // errors and status
  a_error_drops :
  assert property (error_valid |-> dropping)
  else begin
    failures++;
    $error("%m failed");
  end

  // an abort is captured two cycles after it arrives, whatever the backpressure, and no record
  // is taken from then until its cut
  a_abort_captured :
  assert property (abort |-> ##2 error_valid)
  else begin
    failures++;
    $error("%m failed");
  end

  a_abort_holds_records :
  assert property (abort |-> !rec_ready)
  else begin
    failures++;
    $error("%m failed");
  end

  a_error_kind :
  assert property (error_valid |-> error_kind != ErrorNone)
  else begin
    failures++;
    $error("%m failed");
  end

  a_idle_quiet :
  assert property (syntax_idle |-> !syntax_packet_valid && !syntax_residual_valid)
  else begin
    failures++;
    $error("%m failed");
  end

  c_packet_backpressure :
  cover property (syntax_packet_valid && !syntax_packet_ready);

  c_context_pair :
  cover property (syntax_packet_valid && syntax_packet.kind == PacketContext &&
                  syntax_packet.count == 5'd2);

  c_shrink :
  cover property (emit_shrink);

  c_full_bypass :
  cover property (syntax_packet_valid && syntax_packet.kind == PacketBypass &&
                  syntax_packet.count == 5'(MaxBypassBins));

  c_residual_abort :
  cover property (residual_take && syntax_residual.abort);

  c_record_stall :
  cover property (rec_valid && !rec_ready && coder_enable);

  c_pu_record :
  cover property (rec_valid && rec_ready && rec_data[3:0] == KindPu);

  c_pcm_error :
  cover property (error_valid && error_kind == ErrorPcm);

  c_sync :
  cover property (packet_take && syntax_packet.kind == PacketSync);

endmodule

bind alt_cabac_syntax alt_cabac_syntax_sva u_syntax_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rec_valid            (rec_valid),
    .rec_ready            (rec_ready),
    .rec_data             (rec_data[3:0]),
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
    .dropping             (dropping),
    .syntax_idle          (syntax_idle),
    .front_item_valid     (front_item_valid),
    .front_item_ready     (front_item_ready),
    .front_residual_valid (front_residual_valid),
    .front_residual_ready (front_residual_ready),
    .emit_valid           (emit_valid),
    .emit_ready           (emit_ready),
    .emit_packet          (emit_packet),
    .emit_shrink          (emit_shrink),
    .emit_rest            (emit_rest),
    .held_valid           (u_front.held_valid),
    .held_consume         (u_front.consume),
    .held_low             (u_front.held[31:0]),
    .cu_prepared          (u_front.cu_prepared)
);
