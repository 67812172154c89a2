module alt_me_regs_sva
  import alt_me_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            apb_psel,
    input logic            apb_penable,
    input logic            apb_pwrite,
    input logic     [ 9:0] apb_word_address,
    input logic     [31:0] apb_pwdata,
    input logic     [ 3:0] apb_pstrb,
    input logic     [31:0] apb_prdata,
    input logic            apb_pready,
    input logic            apb_pslverr,
    input logic            regs_ctrl_desc_valid,
    input me_desc_t        regs_ctrl_desc,
    input logic            ctrl_regs_desc_ready,
    input logic            regs_ctrl_stop,
    input logic            ctrl_regs_idle,
    input logic            part_regs_done_valid,
    input logic     [ 3:0] irq_status_q,
    input logic     [ 3:0] irq_enable_q,
    input logic     [ 3:0] queue_count,
    input me_desc_t        push_desc,
    input logic            irq
);

  localparam logic [9:0] AddrIrqStatus = 10'h004;
  localparam logic [9:0] AddrPush = 10'h01D;
  localparam int unsigned PointerWidth = $clog2(DescQueueDepth);
  localparam logic [3:0] FullCount = 4'(DescQueueDepth);

  logic access;
  logic pop;
  logic push_write;
  logic push_taken;
  logic overflow_clear;

  assign access = apb_psel && apb_penable && apb_pready;
  assign pop = regs_ctrl_desc_valid && ctrl_regs_desc_ready;
  assign push_write = access && apb_pwrite && apb_word_address == AddrPush;
  assign push_taken = push_write && !apb_pslverr;
  assign overflow_clear = access && apb_pwrite && apb_word_address == AddrIrqStatus &&
      apb_pstrb[0] && apb_pwdata[3];

  // descriptors in push order, each expected out once and in turn
  me_desc_t expected[DescQueueDepth];
  logic [PointerWidth-1:0] expected_write;
  logic [PointerWidth-1:0] expected_read;
  logic [3:0] expected_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_write <= '0;
      expected_read  <= '0;
      expected_count <= '0;
    end else begin
      if (push_taken) expected_write <= expected_write + 1'b1;
      if (pop) expected_read <= expected_read + 1'b1;
      expected_count <= expected_count + 4'(push_taken) - 4'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_taken) expected[expected_write] <= push_desc;
  end

  default clocking @(posedge clk);
  endclocking

  logic reset_armed;

  alt_reset_armed u_reset_armed (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(reset_armed)
  );

  // reset
  a_pready_low_in_reset :
  assert property (reset_armed && !rst_n |-> !apb_pready);

  a_irq_low_in_reset :
  assert property (reset_armed && !rst_n |-> !irq);

  a_queue_empty_in_reset :
  assert property (reset_armed && !rst_n |-> !regs_ctrl_desc_valid);

  default disable iff (!rst_n);

  // apb
  a_pslverr_only_with_pready :
  assert property (apb_pslverr |-> apb_pready && apb_psel && apb_penable);

  a_pready_after_reset :
  assert property ($rose(rst_n) |=> apb_pready);

  a_prdata_known :
  assert property (access && !apb_pwrite |-> !$isunknown(apb_prdata));

  a_read_push_zero :
  assert property (access && !apb_pwrite && apb_word_address == AddrPush |-> apb_prdata == '0 &&
                   !apb_pslverr);

  // a push with the queue full is refused and leaves the queue as it was
  a_full_push_refused :
  assert property (push_write && expected_count == FullCount |-> apb_pslverr);

  a_push_taken_with_room :
  assert property (push_write && expected_count != FullCount |-> !apb_pslverr);

  // interrupt and queue
  a_irq_follows_status :
  assert property (irq == |(irq_status_q & irq_enable_q));

  a_overflow_set :
  assert property (push_write && apb_pslverr |=> irq_status_q[3]);

  a_overflow_sticky :
  assert property (irq_status_q[3] && !overflow_clear |=> irq_status_q[3]);

  // nothing lost, nothing duplicated, order kept
  a_count_is_occupancy :
  assert property (queue_count == expected_count);

  a_valid_when_held :
  assert property (regs_ctrl_desc_valid == (expected_count != '0));

  a_desc_in_order :
  assert property (regs_ctrl_desc_valid |-> regs_ctrl_desc == expected[expected_read]);

  a_no_pop_when_stopped :
  assert property (regs_ctrl_stop |-> !pop);

  a_idle_known :
  assert property (!$isunknown(ctrl_regs_idle));

  a_done_needs_busy :
  assert property (part_regs_done_valid |-> !ctrl_regs_idle);

  c_push_full :
  cover property (push_write && apb_pslverr);

  c_push_and_pop :
  cover property (push_write && pop);

endmodule

bind alt_me_regs alt_me_regs_sva u_alt_me_regs_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_word_address    (apb_paddr[11:2]),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_prdata          (apb_prdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .regs_ctrl_desc_valid(regs_ctrl_desc_valid),
    .regs_ctrl_desc      (regs_ctrl_desc),
    .ctrl_regs_desc_ready(ctrl_regs_desc_ready),
    .regs_ctrl_stop      (regs_ctrl_stop),
    .ctrl_regs_idle      (ctrl_regs_idle),
    .part_regs_done_valid(part_regs_done_valid),
    .irq_status_q        (irq_status_q),
    .irq_enable_q        (irq_enable_q),
    .queue_count         (queue_count),
    .push_desc           (push_desc),
    .irq                 (irq)
);
