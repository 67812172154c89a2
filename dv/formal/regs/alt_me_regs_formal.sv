module alt_me_regs_formal
  import alt_me_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic        ctrl_regs_desc_ready,
    input logic        ctrl_regs_idle,
    input logic        part_regs_done_valid,
    input logic        part_regs_done_error,
    input logic        mark
);

  localparam int unsigned CountWidth = $clog2(DescQueueDepth + 1);
  localparam int unsigned PointerWidth = $clog2(DescQueueDepth);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DescQueueDepth);
  localparam logic [9:0] AddrIrqStatus = 10'h004;
  localparam logic [9:0] AddrPush = 10'h01D;
  localparam int unsigned IrqOverflow = 3;

  logic     [31:0] apb_prdata;
  logic            apb_pready;
  logic            apb_pslverr;
  logic            regs_ctrl_desc_valid;
  me_desc_t        regs_ctrl_desc;
  logic            regs_ctrl_stop;
  logic            irq;

  alt_me_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .regs_ctrl_desc_valid(regs_ctrl_desc_valid),
      .regs_ctrl_desc      (regs_ctrl_desc),
      .ctrl_regs_desc_ready(ctrl_regs_desc_ready),
      .regs_ctrl_stop      (regs_ctrl_stop),
      .ctrl_regs_idle      (ctrl_regs_idle),
      .part_regs_done_valid(part_regs_done_valid),
      .part_regs_done_error(part_regs_done_error),
      .irq                 (irq)
  );

  // start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // pushes and pops as seen at the ports
  logic access;
  logic push_write;
  logic push_taken;
  logic push_refused;
  logic pop;
  logic overflow_clear;
  logic [CountWidth-1:0] held;

  assign access = apb_psel && apb_penable && apb_pready;
  assign push_write = access && apb_pwrite && apb_paddr[11:2] == AddrPush;
  assign push_taken = push_write && !apb_pslverr;
  assign push_refused = push_write && apb_pslverr;
  assign pop = regs_ctrl_desc_valid && ctrl_regs_desc_ready;
  assign overflow_clear = access && apb_pwrite && apb_paddr[11:2] == AddrIrqStatus &&
      apb_pstrb[0] && apb_pwdata[IrqOverflow];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (push_taken != pop) begin
      held <= push_taken ? held + 1'b1 : held - 1'b1;
    end
  end

  // One push chosen by the solver carries the token. It must leave after exactly the entries
  // that were held when it went in, which covers loss, duplication and reordering of any entry.
  logic                      tracking;
  logic                      tracked;
  logic                      take;
  logic     [CountWidth-1:0] ahead;
  me_desc_t                  token;

  assign take = push_taken && mark && !tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked  <= 1'b0;
      ahead    <= '0;
    end else if (take) begin
      tracking <= 1'b1;
      tracked  <= 1'b1;
      ahead    <= held - CountWidth'(pop);
    end else if (tracking && pop) begin
      tracking <= ahead != '0;
      ahead    <= ahead - CountWidth'(ahead != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (take) token <= u_regs.push_desc;
  end

  // overflow status one cycle back
  logic refused_q;
  logic overflow_q;
  logic overflow_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q        <= 1'b0;
      overflow_q       <= 1'b0;
      overflow_clear_q <= 1'b0;
    end else begin
      refused_q        <= push_refused;
      overflow_q       <= u_regs.irq_status_q[IrqOverflow];
      overflow_clear_q <= overflow_clear;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      a_count_is_occupancy : assert (u_regs.queue_count == held);
      a_valid_when_held : assert (regs_ctrl_desc_valid == (held != '0));
      a_full_push_refused : assert (!push_write || held != FullCount || apb_pslverr);
      a_push_taken_with_room : assert (!push_write || held == FullCount || !apb_pslverr);
      a_token_inside : assert (!tracking || ahead < held);
      a_token_in_order :
      assert (!tracking || ahead != '0 || (regs_ctrl_desc_valid && regs_ctrl_desc == token));
      a_overflow_set : assert (!refused_q || u_regs.irq_status_q[IrqOverflow]);
      a_overflow_sticky :
      assert (!overflow_q || overflow_clear_q || u_regs.irq_status_q[IrqOverflow]);
    end
  end

  // reachability of the token leaving a queue that refused a push meanwhile
  logic seen_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_refused <= 1'b0;
    end else if (tracking && push_refused) begin
      seen_refused <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_token_out : cover (tracked && !tracking && seen_refused);
    end
  end

  // internal state, for the induction
  logic [PointerWidth-1:0] read_pointer;
  logic [PointerWidth-1:0] write_pointer;

  assign read_pointer  = u_regs.u_desc_queue.read_pointer;
  assign write_pointer = u_regs.u_desc_queue.write_pointer;

  always_comb begin
    if (rst_n) begin
      a_count_range : assert (held <= FullCount);
      a_write_pointer : assert (write_pointer == read_pointer + PointerWidth'(held));
      a_token_stored :
      assert (!tracking || u_regs.u_desc_queue.storage[read_pointer+PointerWidth'(ahead)] == token);
    end
  end

endmodule
