module alt_me_partition
  import alt_me_pkg::*;
#(
    parameter logic [Engines-1:0] EnginesPresent = '1
) (
    input logic clk,
    input logic rst_n,

    input  logic         ctrl_part_job_valid,
    input  me_part_job_t ctrl_part_job,
    output logic         part_ctrl_job_ready,

    input logic          [Engines-1:0] fme_part_result_valid,
    input me_pu_result_t [Engines-1:0] fme_part_result,

    input logic [Engines-1:0] eng_part_done_valid,
    input logic [Engines-1:0] eng_part_done_slot,

    output logic                   res_valid,
    input  logic                   res_ready,
    output logic [ResultWidth-1:0] res_data,
    output logic                   res_last,

    output logic part_ctrl_done_valid,
    output logic part_ctrl_done_bad,
    output logic part_ctrl_done_slot,

    output logic part_regs_done_valid,
    output logic part_regs_done_error
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Visits = 85;
  localparam int unsigned StepWidth = $clog2(Visits);
  localparam int unsigned VisitEntries = 1 << StepWidth;
  localparam int unsigned BlockIndexWidth = 6;
  localparam int unsigned PuCountWidth = 7;
  localparam int unsigned EvaluatedWidth = 16;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned JobCountWidth = $clog2(PartJobDepth + 1);

  typedef logic [BlockIndexWidth-1:0] block_index_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [PuCountWidth-1:0] pu_count_t;

  typedef struct packed {
    pu_size_e size;
    block_index_t index;
  } visit_t;

  typedef struct packed {
    logic [ResultWidth-1:0] beat;
    logic last;
    logic bad;
    logic error;
    logic slot;
  } out_entry_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateMerge,
    StateFlush,
    StateHeader,
    StateRecords
  } state_e;

  // children come before their parent and siblings keep z-order. the table is padded to a power
  // of two so that a step count past the end still reads a defined entry.
  function automatic visit_t [VisitEntries-1:0] visit_table();
    int unsigned step = 0;
    visit_table = '0;
    for (int unsigned q = 0; q < 4; q++) begin
      for (int unsigned j = 0; j < 4; j++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          visit_table[step] = {Size8, block_index_t'(16 * q + 4 * j + k)};
          step++;
        end
        visit_table[step] = {Size16, block_index_t'(4 * q + j)};
        step++;
      end
      visit_table[step] = {Size32, block_index_t'(q)};
      step++;
    end
    visit_table[step] = {Size64, block_index_t'(0)};
  endfunction

  localparam visit_t [VisitEntries-1:0] VisitTable = visit_table();

  function automatic logic map_bit(input me_block_map_t map, input pu_size_e size,
                                   input block_index_t index);
    case (size)
      Size8:   return map.map8[index];
      Size16:  return map.map16[index[3:0]];
      Size32:  return map.map32[index[1:0]];
      default: return map.map64;
    endcase
  endfunction

  function automatic logic smaller_size_enabled(input logic [2:0] sizes, input pu_size_e size);
    case (size)
      Size8:   return 1'b0;
      Size16:  return sizes[0];
      Size32:  return |sizes[1:0];
      default: return |sizes;
    endcase
  endfunction

  function automatic logic [2:0] first_of_eight(input logic [7:0] bits);
    logic [2:0] first = '0;
    for (int i = 7; i >= 0; i--) begin
      if (bits[i]) first = 3'(i);
    end
    return first;
  endfunction

  // job queue
  logic                             job_head_valid;
  logic                             job_head_pop;
  me_part_job_t                     job_head;
  logic         [JobCountWidth-1:0] job_queue_count_unused;

  alt_fifo #(
      .WIDTH($bits(me_part_job_t)),
      .DEPTH(PartJobDepth)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctrl_part_job_valid),
      .in_ready (part_ctrl_job_ready),
      .in_data  (ctrl_part_job),
      .out_valid(job_head_valid),
      .out_ready(job_head_pop),
      .out_data (job_head),
      .count    (job_queue_count_unused)
  );

  // control
  state_e                                    state;
  logic         [StepWidth-1:0]              merge_step;
  me_part_job_t                              job;
  logic                                      merge_start;
  logic                                      bad_header_push;
  logic                                      header_push;
  logic                                      record_issue;
  logic                                      record_last;
  logic                                      out_space;
  logic                                      merge_last_m2;
  pu_count_t                                 merge_pu_count;
  logic                                      record_valid_e1;

  // engine done flags per slot, cleared when the slot's merge starts
  logic         [    Slots-1:0][Engines-1:0] done_seen;
  logic         [    Slots-1:0]              slot_done;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_done
    logic [Engines-1:0] done_set;
    logic               done_clear;

    assign done_set = eng_part_done_valid & EnginesPresent &
        (slot == 0 ? ~eng_part_done_slot : eng_part_done_slot);
    assign done_clear = merge_start && job_head.slot == 1'(slot);
    assign slot_done[slot] = &(done_seen[slot] | ~EnginesPresent);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_seen[slot] <= '0;
      end else if (done_clear || |done_set) begin
        done_seen[slot] <= (done_clear ? '0 : done_seen[slot]) | done_set;
      end
    end
  end

  assign merge_start = state == StateIdle && job_head_valid && !job_head.bad &&
      slot_done[job_head.slot];
  assign bad_header_push = state == StateIdle && job_head_valid && job_head.bad && out_space &&
      !record_valid_e1;
  assign job_head_pop = merge_start || bad_header_push;

  // derived maps of the job, a block that is not inside crosses when some child is not absent
  me_block_map_t crossing;
  me_block_map_t head_crossing;

  always_comb begin
    head_crossing = '0;
    for (int j = 0; j < 16; j++) begin
      head_crossing.map16[j] = !job_head.in_picture.map16[j] && |job_head.in_picture.map8[4*j+:4];
    end
    for (int q = 0; q < 4; q++) begin
      head_crossing.map32[q] = !job_head.in_picture.map32[q] &&
          |(job_head.in_picture.map16[4*q+:4] | head_crossing.map16[4*q+:4]);
    end
    head_crossing.map64 = !job_head.in_picture.map64 &&
        |(job_head.in_picture.map32 | head_crossing.map32);
  end

  always_ff @(posedge clk) begin
    if (merge_start) begin
      job <= job_head;
      crossing <= head_crossing;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StateIdle;
    end else begin
      case (state)
        StateIdle: if (merge_start) state <= StateMerge;
        StateMerge: if (merge_step == StepWidth'(Visits - 1)) state <= StateFlush;
        StateFlush: if (merge_last_m2) state <= StateHeader;
        StateHeader: begin
          if (header_push) state <= merge_pu_count == '0 ? StateIdle : StateRecords;
        end
        StateRecords: if (record_issue && record_last) state <= StateIdle;
        default: state <= StateIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_step <= '0;
    end else if (merge_start || state == StateMerge) begin
      merge_step <= merge_start ? '0 : merge_step + 1'b1;
    end
  end

  // table read, shared by the merge and the records
  logic                        table_read_valid;
  pu_size_e                    table_read_size;
  block_index_t                table_read_index;
  logic signed  [ MvWidth-1:0] table_mv_x_s1;
  logic signed  [ MvWidth-1:0] table_mv_y_s1;
  cost_t                       table_cost_s1;
  logic         [CapWidth-1:0] table_evaluated_s1;
  logic         [CapWidth-1:0] table_charged_s1;
  visit_t                      merge_visit;
  logic         [         5:0] record_position;
  pu_size_e                    record_size;

  assign merge_visit = VisitTable[merge_step];
  assign table_read_valid = state == StateMerge || record_issue;
  assign table_read_size = state == StateMerge ? merge_visit.size : record_size;
  assign table_read_index = state == StateMerge ? merge_visit.index :
      block_index_t'(record_position >> (2 * int'(record_size)));

  alt_me_part_tables #(
      .EnginesPresent(EnginesPresent)
  ) u_tables (
      .clk                  (clk),
      .fme_part_result_valid(fme_part_result_valid),
      .fme_part_result      (fme_part_result),
      .table_read_valid     (table_read_valid),
      .table_read_slot      (job.slot),
      .table_read_size      (table_read_size),
      .table_read_index     (table_read_index),
      .table_mv_x_s1        (table_mv_x_s1),
      .table_mv_y_s1        (table_mv_y_s1),
      .table_cost_s1        (table_cost_s1),
      .table_evaluated_s1   (table_evaluated_s1),
      .table_charged_s1     (table_charged_s1)
  );

  // merge, stage m1 waits for the table and stage m2 decides one block
  logic         merge_valid_m1;
  logic         merge_last_m1;
  pu_size_e     merge_size_m1;
  block_index_t merge_index_m1;
  logic         merge_inside_m1;
  logic         merge_crossing_m1;
  logic         merge_searched_m1;
  logic         merge_split_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_m1 <= 1'b0;
      merge_last_m1  <= 1'b0;
    end else begin
      merge_valid_m1 <= state == StateMerge;
      merge_last_m1  <= state == StateMerge && merge_step == StepWidth'(Visits - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (state == StateMerge) begin
      merge_size_m1 <= merge_visit.size;
      merge_index_m1 <= merge_visit.index;
      merge_inside_m1 <= map_bit(job.in_picture, merge_visit.size, merge_visit.index);
      merge_crossing_m1 <= map_bit(crossing, merge_visit.size, merge_visit.index);
      merge_searched_m1 <= map_bit(job.search, merge_visit.size, merge_visit.index);
      merge_split_m1 <= smaller_size_enabled(job.sizes[2:0], merge_visit.size);
    end
  end

  logic                        merge_valid_m2;
  pu_size_e                    merge_size_m2;
  block_index_t                merge_index_m2;
  logic                        merge_inside_m2;
  logic                        merge_crossing_m2;
  logic                        merge_searched_m2;
  logic                        merge_split_m2;
  cost_t                       merge_cost_m2;
  logic         [CapWidth-1:0] merge_evaluated_m2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_m2 <= 1'b0;
      merge_last_m2  <= 1'b0;
    end else begin
      merge_valid_m2 <= merge_valid_m1;
      merge_last_m2  <= merge_last_m1;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid_m1) begin
      merge_size_m2 <= merge_size_m1;
      merge_index_m2 <= merge_index_m1;
      merge_inside_m2 <= merge_inside_m1;
      merge_crossing_m2 <= merge_crossing_m1;
      merge_searched_m2 <= merge_searched_m1;
      merge_split_m2 <= merge_split_m1;
      merge_cost_m2 <= table_cost_s1;
      merge_evaluated_m2 <= table_evaluated_s1;
    end
  end

  // per level sums of the blocks decided so far under the current parent, level 3 is the ctu
  cost_t         [               3:0] level_cost;
  pu_count_t     [               3:0] level_count;
  logic          [EvaluatedWidth-1:0] merge_evaluated_total;
  me_block_map_t                      own;

  cost_t                              split_cost_m2;
  pu_count_t                          split_count_m2;
  cost_t                              level_cost_m2;
  pu_count_t                          level_count_m2;
  cost_t                              level_cost_own_m2;
  cost_t                              level_cost_split_m2;
  logic                               own_option_m2;
  logic                               split_option_m2;
  logic                               own_wins_m2;
  logic                               choose_own_m2;
  logic                               choose_split_m2;
  cost_t                              level_cost_next_m2;
  pu_count_t                          level_count_next_m2;
  logic          [               1:0] child_level_m2;

  assign child_level_m2 = 2'(merge_size_m2) - 2'd1;
  assign split_cost_m2 = merge_size_m2 == Size8 ? '0 : level_cost[child_level_m2];
  assign split_count_m2 = merge_size_m2 == Size8 ? '0 : level_count[child_level_m2];
  assign level_cost_m2 = level_cost[merge_size_m2];
  assign level_count_m2 = level_count[merge_size_m2];

  // the compare and both sums run side by side
  assign own_option_m2 = merge_inside_m2 && merge_searched_m2;
  assign split_option_m2 = merge_inside_m2 && merge_split_m2;
  assign own_wins_m2 = merge_cost_m2 <= split_cost_m2;
  assign level_cost_own_m2 = level_cost_m2 + merge_cost_m2;
  assign level_cost_split_m2 = level_cost_m2 + split_cost_m2;
  assign choose_own_m2 = own_option_m2 && (!split_option_m2 || own_wins_m2);
  assign choose_split_m2 = merge_crossing_m2 || (split_option_m2 && !choose_own_m2);

  always_comb begin
    level_cost_next_m2  = level_cost_m2;
    level_count_next_m2 = level_count_m2;
    if (choose_own_m2) begin
      level_cost_next_m2  = level_cost_own_m2;
      level_count_next_m2 = level_count_m2 + 1'b1;
    end else if (choose_split_m2) begin
      level_cost_next_m2  = level_cost_split_m2;
      level_count_next_m2 = level_count_m2 + split_count_m2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_cost  <= '0;
      level_count <= '0;
    end else if (merge_start) begin
      level_cost  <= '0;
      level_count <= '0;
    end else if (merge_valid_m2) begin
      level_cost[merge_size_m2]  <= level_cost_next_m2;
      level_count[merge_size_m2] <= level_count_next_m2;
      if (merge_size_m2 != Size8) begin
        level_cost[child_level_m2]  <= '0;
        level_count[child_level_m2] <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_evaluated_total <= '0;
    end else if (merge_start) begin
      merge_evaluated_total <= '0;
    end else if (merge_valid_m2 && merge_searched_m2) begin
      merge_evaluated_total <= merge_evaluated_total + EvaluatedWidth'(merge_evaluated_m2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own <= '0;
    end else if (merge_valid_m2) begin
      case (merge_size_m2)
        Size8:   own.map8[merge_index_m2] <= choose_own_m2;
        Size16:  own.map16[merge_index_m2[3:0]] <= choose_own_m2;
        Size32:  own.map32[merge_index_m2[1:0]] <= choose_own_m2;
        default: own.map64 <= choose_own_m2;
      endcase
    end
  end

  // chosen pus, a block is chosen when it keeps its own result and no ancestor does
  logic [63:0] chosen_start;
  logic [63:0][1:0] chosen_size;

  assign merge_pu_count = level_count[3];

  always_comb begin
    for (int position = 0; position < 64; position++) begin
      chosen_start[position] = 1'b0;
      chosen_size[position]  = Size8;
      if (own.map64) begin
        if (position == 0) begin
          chosen_start[position] = 1'b1;
          chosen_size[position]  = Size64;
        end
      end else if (own.map32[position/16]) begin
        if (position % 16 == 0) begin
          chosen_start[position] = 1'b1;
          chosen_size[position]  = Size32;
        end
      end else if (own.map16[position/4]) begin
        if (position % 4 == 0) begin
          chosen_start[position] = 1'b1;
          chosen_size[position]  = Size16;
        end
      end else begin
        chosen_start[position] = own.map8[position];
      end
    end
  end

  // records, one table read per pu in z-order
  logic [63:0] record_pending;
  logic [63:0][1:0] record_sizes;
  logic [7:0] record_group_any;
  logic [2:0] record_group;
  logic [63:0] record_remaining;

  assign header_push = state == StateHeader && out_space;

  always_comb begin
    for (int group = 0; group < 8; group++) begin
      record_group_any[group] = |record_pending[8*group+:8];
    end
  end

  assign record_group = first_of_eight(record_group_any);
  assign record_position = {record_group, first_of_eight(record_pending[8*record_group+:8])};
  assign record_size = pu_size_e'(record_sizes[record_position]);
  assign record_remaining = record_pending & ~(64'd1 << record_position);
  assign record_last = record_remaining == '0;
  assign record_issue = state == StateRecords && out_space;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending <= '0;
    end else if (header_push || record_issue) begin
      record_pending <= header_push ? chosen_start : record_remaining;
    end
  end

  always_ff @(posedge clk) begin
    if (header_push) record_sizes <= chosen_size;
  end

  logic           record_last_e1;
  pu_size_e       record_size_e1;
  logic     [5:0] record_position_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_e1 <= 1'b0;
    end else begin
      record_valid_e1 <= record_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (record_issue) begin
      record_last_e1 <= record_last;
      record_size_e1 <= record_size;
      record_position_e1 <= record_position;
    end
  end

  // result beats
  me_result_header_t header;
  me_result_header_t bad_header;
  me_result_pu_t     record;

  always_comb begin
    header = '0;
    header.is_header = 1'b1;
    header.tag = job.tag;
    header.ctu_x = (CtuIndexWidth + 1)'(job.ctu_x);
    header.ctu_y = (CtuIndexWidth + 1)'(job.ctu_y);
    header.bad_descriptor = job.bad;
    header.read_error = job.read_error;
    header.pu_count = 8'(merge_pu_count);
    header.total_evaluated = merge_evaluated_total;

    bad_header = '0;
    bad_header.is_header = 1'b1;
    bad_header.tag = job_head.tag;
    bad_header.ctu_x = (CtuIndexWidth + 1)'(job_head.ctu_x);
    bad_header.ctu_y = (CtuIndexWidth + 1)'(job_head.ctu_y);
    bad_header.bad_descriptor = 1'b1;
    bad_header.read_error = job_head.read_error;

    record = '0;
    record.size = record_size_e1;
    record.pu_x8 = {record_position_e1[4], record_position_e1[2], record_position_e1[0]};
    record.pu_y8 = {record_position_e1[5], record_position_e1[3], record_position_e1[1]};
    record.mv_x = table_mv_x_s1;
    record.mv_y = table_mv_y_s1;
    record.cost = table_cost_s1;
    record.evaluated = table_evaluated_s1;
    record.charged = table_charged_s1;
  end

  // output queue, the stream is taken from its head
  logic                           out_push;
  out_entry_t                     out_in;
  out_entry_t                     out_head;
  logic                           out_valid;
  logic                           out_pop;
  logic       [OutCountWidth-1:0] out_count;
  logic                           out_ready_unused;

  always_comb begin
    out_in = '0;
    if (bad_header_push) begin
      out_in = '{
          beat: bad_header,
          last: 1'b1,
          bad: 1'b1,
          error: job_head.read_error,
          slot: job_head.slot
      };
    end else if (header_push) begin
      out_in = '{
          beat: header,
          last: merge_pu_count == '0,
          bad: 1'b0,
          error: job.read_error,
          slot: job.slot
      };
    end else begin
      out_in = '{
          beat: record,
          last: record_last_e1,
          bad: 1'b0,
          error: job.read_error,
          slot: job.slot
      };
    end
  end

  assign out_push  = bad_header_push || header_push || record_valid_e1;
  assign out_space = out_count + OutCountWidth'(record_valid_e1) < OutCountWidth'(OutDepth);

  alt_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OutDepth)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready_unused),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .count    (out_count)
  );

  // the queue entries have no reset, so last is qualified to leave reset known
  assign res_valid = out_valid;
  assign res_data = out_head.beat;
  assign res_last = out_valid && out_head.last;
  assign out_pop = res_valid && res_ready;

  // completion, the slot is free once its last beat is taken
  assign part_ctrl_done_valid = out_pop && out_head.last;
  assign part_ctrl_done_bad = out_head.bad;
  assign part_ctrl_done_slot = out_head.slot;
  assign part_regs_done_valid = part_ctrl_done_valid;
  assign part_regs_done_error = out_head.bad || out_head.error;

endmodule
