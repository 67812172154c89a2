module alt_me_ctu_ctrl_tb #(
    parameter logic [7:0] EnginesPresent = 8'b0011_0000
);

  import alt_me_pkg::*;
  import alt_me_ctu_ctrl_tb_pkg::*;

  localparam int MaxErrorsPrinted = 20;

  typedef struct {
    int tag;
    bit continues;
    me_desc_t desc;
    int slot;
    int base;
    int commands_total;
    int commands_done;
    int first_offer_edge;
    int fetch_done_edge;
    int start_edge;
    int part_done_edge;
    bit read_error;
    int release_edge[Engines];
    int engine_done_edge[Engines];
    me_block_map_t in_picture;
    me_block_map_t search;
  } ctu_model_t;

  typedef struct {
    int k;
    bit rest;
    int column;
    me_fetch_cmd_t cmd;
  } expected_command_t;

  typedef struct {
    int k;
    fetch_kind_e kind;
    int stripe;
    int dest;
    int column;
    bit error;
    int due;
  } accepted_command_t;

  typedef struct {
    int k;
    bit slot;
    int release_edge;
    int done_edge;
  } engine_job_t;

  typedef struct {
    bit bad;
    int k;
    me_desc_t desc;
  } part_entry_t;

  typedef struct {
    int tag;
    int ctu_x;
    int ctu_y;
    bit bad;
    bit read_error;
  } result_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // apb
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // between the units
  logic regs_ctrl_desc_valid;
  me_desc_t regs_ctrl_desc;
  logic ctrl_regs_desc_ready;
  logic regs_ctrl_stop;
  logic ctrl_regs_idle;
  logic part_regs_done_valid;
  logic part_regs_done_error;
  logic irq;

  // responders
  logic ctrl_fetch_cmd_valid;
  me_fetch_cmd_t ctrl_fetch_cmd;
  logic fetch_ctrl_cmd_ready;
  logic fetch_ctrl_done_valid;
  logic fetch_ctrl_done_error;
  logic ctrl_eng_start_valid;
  me_ctu_job_t ctrl_eng_job;
  logic [Engines-1:0] eng_ctrl_win_release_valid;
  logic [Engines-1:0] eng_ctrl_win_release_slot;
  logic [Engines-1:0] eng_ctrl_done_valid;
  logic [Engines-1:0] eng_ctrl_done_slot;
  logic ctrl_part_job_valid;
  me_part_job_t ctrl_part_job;
  logic part_ctrl_job_ready;
  logic part_ctrl_done_valid;
  logic part_ctrl_done_bad;
  logic part_ctrl_done_slot;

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

  alt_me_ctu_ctrl #(
      .EnginesPresent(EnginesPresent)
  ) u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_ctrl_desc_valid      (regs_ctrl_desc_valid),
      .regs_ctrl_desc            (regs_ctrl_desc),
      .ctrl_regs_desc_ready      (ctrl_regs_desc_ready),
      .regs_ctrl_stop            (regs_ctrl_stop),
      .ctrl_regs_idle            (ctrl_regs_idle),
      .ctrl_fetch_cmd_valid      (ctrl_fetch_cmd_valid),
      .ctrl_fetch_cmd            (ctrl_fetch_cmd),
      .fetch_ctrl_cmd_ready      (fetch_ctrl_cmd_ready),
      .fetch_ctrl_done_valid     (fetch_ctrl_done_valid),
      .fetch_ctrl_done_error     (fetch_ctrl_done_error),
      .ctrl_eng_start_valid      (ctrl_eng_start_valid),
      .ctrl_eng_job              (ctrl_eng_job),
      .eng_ctrl_win_release_valid(eng_ctrl_win_release_valid),
      .eng_ctrl_win_release_slot (eng_ctrl_win_release_slot),
      .eng_ctrl_done_valid       (eng_ctrl_done_valid),
      .eng_ctrl_done_slot        (eng_ctrl_done_slot),
      .ctrl_part_job_valid       (ctrl_part_job_valid),
      .ctrl_part_job             (ctrl_part_job),
      .part_ctrl_job_ready       (part_ctrl_job_ready),
      .part_ctrl_done_valid      (part_ctrl_done_valid),
      .part_ctrl_done_bad        (part_ctrl_done_bad),
      .part_ctrl_done_slot       (part_ctrl_done_slot)
  );

  // responder knobs
  int fetch_ready_percent = 70;
  int fetch_delay_max = 6;
  int release_delay_max = 40;
  int done_delay_max = 20;
  int part_ready_percent = 70;
  int part_delay_max = 10;
  int error_percent = 0;
  int held_ctu = -1;
  bit error_plan[string];

  // checking
  int errors = 0;
  int edge_count = 0;
  int reset_edges = 0;
  string test_name = "reset";

  // register model
  logic [31:0] mirror[32];
  me_desc_t queue_model[$];
  int inflight_model;
  int perf_ctus_model;
  int perf_busy_model;

  // ctu model
  ctu_model_t ctus[$];
  part_entry_t part_expect_q[$];
  expected_command_t command_expect_q[$];
  accepted_command_t accepted_q[$];
  bit record_valid;
  me_desc_t record_desc;
  int record_base;
  int start_count;
  bit offer_checked;
  bit poison_window[WinSlots];
  bit poison_current[2][4];

  // responder state
  engine_job_t engine_jobs[Engines][$];
  int engine_last_release[Engines];
  int engine_last_done[Engines];
  part_entry_t part_q[$];
  int part_head_due;

  // results and coverage
  result_t results_q[$];
  bit continue_by_tag[int];
  int overlap_count;
  int reload_wait_count;
  int reload_overlap_count;
  int hold_count;
  int irq_clear_with_event_count;
  int push_with_pop_count;
  int push_count;
  int overflow_count;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxErrorsPrinted) $error("[%0s] edge %0d: %0s", test_name, edge_count, message);
  endfunction

  function automatic int engines_present_count();
    return popcount4(EnginesPresent[3:0]) + popcount4(EnginesPresent[7:4]);
  endfunction

  // register model
  function automatic void model_reset();
    for (int word = 0; word < 32; word++) mirror[word] = register_reset(word);
    queue_model.delete();
    inflight_model  = 0;
    perf_ctus_model = 0;
    perf_busy_model = 0;
    ctus.delete();
    part_expect_q.delete();
    command_expect_q.delete();
    accepted_q.delete();
    record_valid  = 1'b0;
    record_base   = 0;
    start_count   = 0;
    offer_checked = 1'b0;
    for (int engine = 0; engine < Engines; engine++) begin
      engine_jobs[engine].delete();
      engine_last_release[engine] = 0;
      engine_last_done[engine] = 0;
    end
    part_q.delete();
    part_head_due = -1;
  endfunction

  function automatic logic [31:0] model_read(input int word, input int queue_size,
                                             input int inflight);
    logic [31:0] status;
    case (word * 4)
      RegStatus: begin
        status = '0;
        status[0] = inflight == 0;
        status[1] = queue_size == 0;
        status[2] = queue_size == DescQueueDepth;
        status[11:8] = 4'(DescQueueDepth - queue_size);
        return status;
      end
      RegPerfCtus: return 32'(perf_ctus_model);
      RegPerfBusy: return 32'(perf_busy_model);
      RegPush: return '0;
      default: return mirror[word];
    endcase
  endfunction

  function automatic me_desc_t model_push_desc();
    me_desc_t desc;
    logic [31:0] mode;
    logic [3:0] sizes;
    int width;
    int height;
    int stripe_bytes;
    logic [39:0] ref_base;
    logic [39:0] cur_base;
    logic [31:0] pitch;
    bit bad_mode;
    bit bad_size;
    bit bad_memory;
    bit bad_position;
    desc = '0;
    mode = mirror[RegMode/4];
    case (mode[5:4])
      2'd1: sizes = mirror[RegOpC0/4][3:0];
      2'd2: sizes = mirror[RegOpC6/4][3:0];
      2'd3: sizes = mirror[RegOpC10/4][3:0];
      default: sizes = mode[3:0];
    endcase
    width = int'(mirror[RegPicSize/4][13:0]);
    height = int'(mirror[RegPicSize/4][29:16]);
    ref_base = {mirror[RegRefBaseHi/4][7:0], mirror[RegRefBaseLo/4]};
    cur_base = {mirror[RegCurBaseHi/4][7:0], mirror[RegCurBaseLo/4]};
    pitch = mirror[RegPitch/4];
    stripe_bytes = height * (mode[16] ? 20 : 16);
    bad_mode = popcount4(sizes) < 2 || mode[15:8] == 0 || mode[15:8] > 240;
    bad_size = width == 0 || width > 8192 || width % 8 != 0;
    bad_size |= height == 0 || height > 8192 || height % 8 != 0;
    bad_memory = ref_base % 32 != 0 || cur_base % 32 != 0 || pitch % 32 != 0;
    bad_memory |= longint'(pitch) < longint'(stripe_bytes);
    bad_position = 64 * int'(mirror[RegCtuPos/4][6:0]) >= width;
    bad_position |= 64 * int'(mirror[RegCtuPos/4][22:16]) >= height;
    desc.bad = bad_mode || bad_size || bad_memory || bad_position;
    desc.tag = mirror[RegCtuTag/4][15:0];
    desc.ctu_x = mirror[RegCtuPos/4][6:0];
    desc.ctu_y = mirror[RegCtuPos/4][22:16];
    desc.lambda = mirror[RegLambda/4][23:0];
    desc.mvp_x = mirror[RegMvp/4][15:0];
    desc.mvp_y = mirror[RegMvp/4][31:16];
    desc.mode.nostop = mirror[RegDebug/4][0];
    desc.mode.fme_half_quarter = mode[18];
    desc.mode.fme_satd = mode[17];
    desc.mode.bitdepth10 = mode[16];
    desc.mode.cap = mode[15:8];
    desc.mode.sizes = sizes;
    desc.picture.ref_base = ref_base;
    desc.picture.cur_base = cur_base;
    desc.picture.pitch = pitch;
    desc.picture.width = 14'(width);
    desc.picture.height = 14'(height);
    return desc;
  endfunction

  // window plan of a descriptor that left the queue
  function automatic me_fetch_cmd_t plan_command(input me_desc_t desc, input fetch_kind_e kind,
                                                 input int stripe, input int dest);
    me_fetch_cmd_t cmd;
    cmd = '0;
    cmd.kind = kind;
    cmd.stripe = StripeWidth'(stripe);
    cmd.dest = WinSlotWidth'(dest);
    cmd.row0 = PicRowWidth'(64 * int'(desc.ctu_y) - (kind == FetchWindow ? 68 : 0));
    cmd.base = kind == FetchWindow ? desc.picture.ref_base : desc.picture.cur_base;
    cmd.pitch = desc.picture.pitch;
    cmd.width = desc.picture.width;
    cmd.height = desc.picture.height;
    cmd.bitdepth10 = desc.mode.bitdepth10;
    return cmd;
  endfunction

  function automatic void plan_descriptor(input me_desc_t desc);
    part_entry_t entry;
    entry.bad = desc.bad;
    entry.desc = desc;
    entry.k = -1;
    if (!desc.bad) begin
      ctu_model_t ctu;
      expected_command_t expected;
      int k;
      int x16;
      int last_stripe;
      k = ctus.size();
      x16 = 4 * int'(desc.ctu_x);
      last_stripe = (int'(desc.picture.width) + 15) / 16 - 1;
      ctu.tag = int'(desc.tag);
      ctu.desc = desc;
      ctu.slot = k % 2;
      ctu.continues = record_valid &&
          record_desc.picture.ref_base == desc.picture.ref_base &&
          record_desc.picture.pitch == desc.picture.pitch &&
          record_desc.picture.width == desc.picture.width &&
          record_desc.picture.height == desc.picture.height &&
          record_desc.mode.bitdepth10 == desc.mode.bitdepth10 &&
          record_desc.ctu_y == desc.ctu_y &&
          int'(record_desc.ctu_x) + 1 == int'(desc.ctu_x);
      if (!ctu.continues && k >= 1) begin
        for (int engine = 0; engine < Engines; engine++) begin
          if (EnginesPresent[engine] && ctus[k-1].release_edge[engine] < 0) begin
            reload_wait_count++;
            break;
          end
        end
      end
      // Window stripe 4 * ctu_x - 5 + i goes to slot base + i. Both kinds of ctu first write
      // the four slots after the recorded window, a reload by rotating its window so that its
      // first stripe read from memory lands there.
      begin
        int lead;
        int order[$];
        order.delete();
        lead = x16 - 5 < 0 ? 5 - x16 : 0;
        if (ctu.continues) ctu.base = floor_mod(record_base + 4, WinSlots);
        else ctu.base = floor_mod(record_base + WinWords - lead, WinSlots);
        // a reload goes round the window from its first stripe inside the picture
        if (ctu.continues) begin
          for (int stripe = x16 + 5; stripe <= x16 + 8; stripe++) order.push_back(stripe);
        end else begin
          for (int word = 0; word < WinWords; word++) begin
            order.push_back(x16 - 5 + (lead + word) % WinWords);
          end
        end
        record_valid = 1'b1;
        record_desc = desc;
        record_base = ctu.base;
        ctu.commands_total = 0;
        expected.k = k;
        expected.column = 0;
        foreach (order[index]) begin
          if (index == 4) begin
            for (int column = 0; column < 4; column++) begin
              if (x16 + column <= last_stripe) begin
                expected.rest = 1'b0;
                expected.column = column;
                expected.cmd =
                    plan_command(desc, FetchCurrent, x16 + column, 4 * ctu.slot + column);
                command_expect_q.push_back(expected);
                ctu.commands_total++;
              end
            end
          end
          expected.rest = index >= 4;
          expected.column = 0;
          expected.cmd = plan_command(
              desc,
              FetchWindow,
              order[index],
              floor_mod(
                  ctu.base + order[index] - (x16 - 5), WinSlots)
          );
          command_expect_q.push_back(expected);
          ctu.commands_total++;
        end
        if (order.size() == 4) begin
          for (int column = 0; column < 4; column++) begin
            if (x16 + column <= last_stripe) begin
              expected.rest = 1'b0;
              expected.column = column;
              expected.cmd = plan_command(desc, FetchCurrent, x16 + column, 4 * ctu.slot + column);
              command_expect_q.push_back(expected);
              ctu.commands_total++;
            end
          end
        end
      end
      ctu.commands_done = 0;
      ctu.first_offer_edge = -1;
      ctu.fetch_done_edge = -1;
      ctu.start_edge = -1;
      ctu.part_done_edge = -1;
      ctu.read_error = 1'b0;
      for (int engine = 0; engine < Engines; engine++) begin
        ctu.release_edge[engine] = -1;
        ctu.engine_done_edge[engine] = -1;
      end
      block_maps(int'(desc.picture.width), int'(desc.picture.height), int'(desc.ctu_x),
                 int'(desc.ctu_y), desc.mode.sizes, ctu.in_picture, ctu.search);
      ctus.push_back(ctu);
      continue_by_tag[int'(desc.tag)] = ctu.continues;
      entry.k = k;
    end
    part_expect_q.push_back(entry);
  endfunction

  // fetch commands
  function automatic bit match_command(input me_fetch_cmd_t seen, input me_fetch_cmd_t expected);
    return seen == expected;
  endfunction

  function automatic int find_expected_command(input me_fetch_cmd_t seen);
    if (command_expect_q.size() == 0) return -1;
    return match_command(seen, command_expect_q[0].cmd) ? 0 : -1;
  endfunction

  function automatic void check_command_offer(input me_fetch_cmd_t seen);
    int index;
    int k;
    index = find_expected_command(seen);
    if (index < 0) begin
      if (command_expect_q.size() == 0) begin
        fail($sformatf(
             "fetch command kind %0d stripe %0d offered, none expected",
             seen.kind,
             $signed(
                 seen.stripe
             )
             ));
      end else begin
        fail($sformatf(
             "fetch command %h offered, expected %h (kind %0d stripe %0d dest %0d)",
             seen,
             command_expect_q[0].cmd,
             command_expect_q[0].cmd.kind,
             $signed(
                 command_expect_q[0].cmd.stripe
             ),
             command_expect_q[0].cmd.dest
             ));
      end
      return;
    end
    k = command_expect_q[index].k;

    // no window slot is written while an earlier fetched ctu may still read it
    if (seen.kind == FetchWindow) begin
      for (int older = 0; older < k; older++) begin
        bit holding;
        holding = 1'b0;
        for (int engine = 0; engine < Engines; engine++) begin
          if (EnginesPresent[engine] && !(ctus[older].release_edge[engine] >= 0 &&
                                          ctus[older].release_edge[engine] < edge_count)) begin
            holding = 1'b1;
          end
        end
        if (holding && floor_mod(int'(seen.dest) - ctus[older].base, WinSlots) < WinWords) begin
          fail($sformatf(
               "window stripe %0d of ctu %0d (tag %0d) offered to slot %0d, still read by ctu %0d",
               $signed(
                   seen.stripe
               ),
               k,
               ctus[k].tag,
               seen.dest,
               older
               ));
        end
        if (holding && older == k - 1 && !ctus[k].continues) reload_overlap_count++;
      end
    end

    // the rest of a reload waits until every engine released the window of k - 1
    if (command_expect_q[index].rest && k >= 1) begin
      for (int engine = 0; engine < Engines; engine++) begin
        if (EnginesPresent[engine] && !(ctus[k-1].release_edge[engine] >= 0 &&
                                        ctus[k-1].release_edge[engine] < edge_count)) begin
          fail($sformatf(
               "stripe %0d of reload %0d (tag %0d) before engine %0d released ctu %0d",
               $signed(
                   seen.stripe
               ),
               k,
               ctus[k].tag,
               engine,
               k - 1
               ));
        end
      end
    end

    if (ctus[k].first_offer_edge >= 0) return;
    ctus[k].first_offer_edge = edge_count;

    // the fetch of k waits for the slot of k - 2, a reload also for the window of k - 1
    if (k >= 2 && !(ctus[k-2].part_done_edge >= 0 && ctus[k-2].part_done_edge < edge_count)) begin
      fail($sformatf(
           "fetch of ctu %0d (tag %0d) starts before ctu %0d streamed out", k, ctus[k].tag, k - 2));
    end
    if (k >= 1 && !ctus[k].continues) begin
      for (int engine = 0; engine < Engines; engine++) begin
        if (EnginesPresent[engine] && !(ctus[k-1].release_edge[engine] >= 0 &&
                                        ctus[k-1].release_edge[engine] < edge_count)) begin
          hold_count++;
          break;
        end
      end
    end
    if (k >= 1 && ctus[k].continues && ctus[k-1].start_edge < 0) overlap_count++;
    else if (k >= 1 && ctus[k].continues) begin
      for (int engine = 0; engine < Engines; engine++) begin
        if (EnginesPresent[engine] && ctus[k-1].release_edge[engine] < 0) begin
          overlap_count++;
          break;
        end
      end
    end
  endfunction

  function automatic void accept_command(input me_fetch_cmd_t seen);
    int index;
    accepted_command_t accepted;
    int due;
    index = find_expected_command(seen);
    if (index < 0) return;
    accepted.k = command_expect_q[index].k;
    accepted.kind = seen.kind;
    accepted.stripe = int'($signed(seen.stripe));
    accepted.dest = int'(seen.dest);
    accepted.column = command_expect_q[index].column;
    accepted.error = error_plan.exists(
        $sformatf("%0d:%0d:%0d", ctus[accepted.k].tag, seen.kind, accepted.stripe)) ||
        $urandom_range(0, 99) < error_percent;
    due = edge_count + 1 + $urandom_range(0, fetch_delay_max);
    if (accepted_q.size() > 0 && accepted_q[$].due >= due) due = accepted_q[$].due + 1;
    accepted.due = due;
    accepted_q.push_back(accepted);
    command_expect_q.delete(index);
  endfunction

  // window slots and current columns are poisoned by the last command that wrote them
  function automatic void fetch_done();
    accepted_command_t done;
    int k;
    if (accepted_q.size() == 0) begin
      fail("fetch done with no command outstanding");
      return;
    end
    done = accepted_q.pop_front();
    k = done.k;
    if (done.kind == FetchWindow) poison_window[done.dest] = done.error;
    else poison_current[ctus[k].slot][done.column] = done.error;
    ctus[k].commands_done++;
    if (ctus[k].commands_done == ctus[k].commands_total) begin
      int x16;
      int last_stripe;
      bit flag;
      x16 = 4 * int'(ctus[k].desc.ctu_x);
      last_stripe = (int'(ctus[k].desc.picture.width) + 15) / 16 - 1;
      flag = 1'b0;
      for (int word = 0; word < WinWords; word++) begin
        flag |= poison_window[floor_mod(ctus[k].base+word, WinSlots)];
      end
      for (int column = 0; column < 4; column++) begin
        if (x16 + column <= last_stripe) flag |= poison_current[ctus[k].slot][column];
      end
      ctus[k].read_error = flag;
      ctus[k].fetch_done_edge = edge_count;
    end
  endfunction

  // engine start
  function automatic void check_start(input me_ctu_job_t job);
    int k;
    me_ctu_job_t expected;
    k = start_count;
    start_count++;
    if (k >= ctus.size()) begin
      fail("engine start with no fetched ctu");
      return;
    end
    if (!(ctus[k].fetch_done_edge >= 0 && ctus[k].fetch_done_edge < edge_count)) begin
      fail($sformatf("ctu %0d (tag %0d) started before its fetch completed", k, ctus[k].tag));
    end
    expected = '0;
    expected.slot = 1'(ctus[k].slot);
    expected.ctu_x = ctus[k].desc.ctu_x;
    expected.ctu_y = ctus[k].desc.ctu_y;
    expected.win_base_slot = WinSlotWidth'(ctus[k].base);
    expected.lambda = ctus[k].desc.lambda;
    expected.mvp_x = ctus[k].desc.mvp_x;
    expected.mvp_y = ctus[k].desc.mvp_y;
    expected.mode = ctus[k].desc.mode;
    expected.mode.sizes = ctus[k].desc.mode.sizes;
    expected.search = ctus[k].search;
    if (job != expected) begin
      fail($sformatf(
           "engine job of ctu %0d (tag %0d): seen %h, expected %h", k, ctus[k].tag, job, expected));
    end
    ctus[k].start_edge = edge_count;
    for (int engine = 0; engine < Engines; engine++) begin
      if (EnginesPresent[engine]) begin
        engine_job_t engine_job;
        int release_edge;
        int done_edge;
        release_edge = edge_count + 1 + $urandom_range(0, release_delay_max);
        if (release_edge <= engine_last_release[engine]) begin
          release_edge = engine_last_release[engine] + 1;
        end
        done_edge = release_edge + $urandom_range(0, done_delay_max);
        if (done_edge <= engine_last_done[engine]) done_edge = engine_last_done[engine] + 1;
        engine_last_release[engine] = release_edge;
        engine_last_done[engine] = done_edge;
        engine_job.k = k;
        engine_job.slot = 1'(ctus[k].slot);
        engine_job.release_edge = release_edge;
        engine_job.done_edge = done_edge;
        engine_jobs[engine].push_back(engine_job);
      end
    end
  endfunction

  function automatic void engine_events(input logic [Engines-1:0] release_valid,
                                        input logic [Engines-1:0] done_valid);
    for (int engine = 0; engine < Engines; engine++) begin
      for (int index = 0; index < engine_jobs[engine].size(); index++) begin
        if (release_valid[engine] && engine_jobs[engine][index].release_edge == edge_count) begin
          ctus[engine_jobs[engine][index].k].release_edge[engine] = edge_count;
        end
      end
      if (done_valid[engine] && engine_jobs[engine].size() > 0 &&
          engine_jobs[engine][0].done_edge == edge_count) begin
        ctus[engine_jobs[engine][0].k].engine_done_edge[engine] = edge_count;
        void'(engine_jobs[engine].pop_front());
      end
    end
  endfunction

  // partition jobs in descriptor order
  function automatic void check_part_job(input me_part_job_t job);
    part_entry_t  entry;
    me_part_job_t expected;
    if (part_expect_q.size() == 0) begin
      fail("partition job with no descriptor");
      return;
    end
    entry = part_expect_q.pop_front();
    if (entry.bad) begin
      if (!job.bad || job.tag != entry.desc.tag || job.ctu_x != entry.desc.ctu_x ||
          job.ctu_y != entry.desc.ctu_y) begin
        fail($sformatf(
             "partition job for bad descriptor tag %0d: seen bad %0d tag %0d",
             entry.desc.tag,
             job.bad,
             job.tag
             ));
      end
    end else begin
      int k;
      k = entry.k;
      if (!(ctus[k].start_edge >= 0 && ctus[k].start_edge <= edge_count)) begin
        fail($sformatf("partition job of ctu %0d (tag %0d) before its start", k, ctus[k].tag));
      end
      expected = '0;
      expected.read_error = ctus[k].read_error;
      expected.slot = 1'(ctus[k].slot);
      expected.tag = ctus[k].desc.tag;
      expected.ctu_x = ctus[k].desc.ctu_x;
      expected.ctu_y = ctus[k].desc.ctu_y;
      expected.sizes = ctus[k].desc.mode.sizes;
      expected.in_picture = ctus[k].in_picture;
      expected.search = ctus[k].search;
      if (job != expected) begin
        fail($sformatf(
             "partition job of ctu %0d (tag %0d): seen %h, expected %h",
             k,
             ctus[k].tag,
             job,
             expected
             ));
      end
    end
    part_q.push_back(entry);
  endfunction

  function automatic bit part_head_ready();
    int k;
    if (part_q.size() == 0) return 1'b0;
    if (part_q[0].bad) return 1'b1;
    k = part_q[0].k;
    for (int engine = 0; engine < Engines; engine++) begin
      if (EnginesPresent[engine] && ctus[k].engine_done_edge[engine] < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit part_done_event();
    part_entry_t entry;
    result_t result;
    bit error;
    entry = part_q.pop_front();
    part_head_due = -1;
    result.tag = int'(entry.desc.tag);
    result.ctu_x = int'(entry.desc.ctu_x);
    result.ctu_y = int'(entry.desc.ctu_y);
    result.bad = entry.bad;
    result.read_error = entry.bad ? 1'b0 : ctus[entry.k].read_error;
    if (!entry.bad) ctus[entry.k].part_done_edge = edge_count;
    results_q.push_back(result);
    error = result.bad || result.read_error;
    return error;
  endfunction

  // one clock edge, every signal is sampled before the edge updates it
  always @(posedge clk) begin
    edge_count++;
    if (rst_n !== 1'b1) begin
      // at power-up the first edge is what applies the reset, so outputs are checked from the second
      reset_edges++;
      if (reset_edges > 1) check_reset_outputs();
      model_reset();
      fetch_ctrl_cmd_ready <= 1'b0;
      fetch_ctrl_done_valid <= 1'b0;
      fetch_ctrl_done_error <= 1'b0;
      eng_ctrl_win_release_valid <= '0;
      eng_ctrl_win_release_slot <= '0;
      eng_ctrl_done_valid <= '0;
      eng_ctrl_done_slot <= '0;
      part_ctrl_job_ready <= 1'b0;
      part_ctrl_done_valid <= 1'b0;
      part_ctrl_done_bad <= 1'b0;
      part_ctrl_done_slot <= 1'b0;
      part_regs_done_valid <= 1'b0;
      part_regs_done_error <= 1'b0;
    end else begin
      reset_edges = 0;
      monitor_step();
    end
  end

  function automatic void check_reset_outputs();
    if (apb_pready !== 1'b0) fail("pready not low in reset");
    if (irq !== 1'b0) fail("irq not low in reset");
    if (regs_ctrl_desc_valid !== 1'b0 || ctrl_fetch_cmd_valid !== 1'b0 ||
        ctrl_eng_start_valid !== 1'b0 || ctrl_part_job_valid !== 1'b0) begin
      fail("valid output in reset");
    end
  endfunction

  task automatic monitor_step();
    int queue_size;
    int inflight;
    logic [31:0] irq_status;
    logic [3:0] irq_events;
    logic [3:0] irq_clear;
    bit access;
    int word;
    access_e kind;
    bit expected_error;
    bit push_accepted;
    bit pop;
    bit perf_clear;
    bit write_effect;
    logic [31:0] write_value;
    bit done_error;
    logic [3:0] strobe_bits;

    queue_size = queue_model.size();
    inflight = inflight_model;
    irq_status = mirror[RegIrqStatus/4];
    irq_events = '0;
    irq_clear = '0;
    push_accepted = 1'b0;
    perf_clear = 1'b0;
    write_effect = 1'b0;
    write_value = '0;
    strobe_bits = apb_pstrb;

    // state visible in this cycle
    if (irq !== |(irq_status[3:0] & mirror[RegIrqEnable/4][3:0])) begin
      fail($sformatf("irq %b, status %h enable %h", irq, irq_status, mirror[RegIrqEnable/4]));
    end
    if (ctrl_regs_idle !== (inflight == 0)) begin
      fail($sformatf("idle %b with %0d descriptors in flight", ctrl_regs_idle, inflight));
    end
    if (regs_ctrl_desc_valid !== (queue_size != 0)) begin
      fail($sformatf("queue head valid %b with %0d queued", regs_ctrl_desc_valid, queue_size));
    end

    // apb access
    access = apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1;
    word   = int'(apb_paddr[11:2]);
    kind   = register_access(word);
    if (access) begin
      expected_error = kind == AccessNone || (apb_pwrite && kind == AccessRo) ||
          (apb_pwrite && kind == AccessWo && queue_size == DescQueueDepth);
      if (apb_pslverr !== expected_error) begin
        fail($sformatf(
             "%0s of 0x%03h: pslverr %b, expected %b",
             apb_pwrite ? "write" : "read",
             apb_paddr,
             apb_pslverr,
             expected_error
             ));
      end
      if (!apb_pwrite && !expected_error) begin
        logic [31:0] expected_data;
        expected_data = model_read(word, queue_size, inflight);
        if (apb_prdata !== expected_data) begin
          fail($sformatf(
               "read of 0x%03h: 0x%08h, expected 0x%08h", apb_paddr, apb_prdata, expected_data));
        end
      end
      if (apb_pwrite && kind == AccessWo) begin
        if (expected_error) irq_events[3] = 1'b1;
        else push_accepted = 1'b1;
        if (expected_error) overflow_count++;
        else push_count++;
      end
      if (apb_pwrite && kind == AccessRw1c) begin
        irq_clear = apb_pwdata[3:0] & {4{strobe_bits[0]}};
      end
      if (apb_pwrite && kind == AccessRw) begin
        logic [31:0] writable;
        writable = register_writable(word) & strobe_mask(strobe_bits);
        write_effect = 1'b1;
        write_value = (mirror[word] & ~writable) | (apb_pwdata & writable);
        if (word * 4 == RegCtrl && strobe_bits[0] && apb_pwdata[1]) perf_clear = 1'b1;
      end
    end else if (apb_pslverr === 1'b1) begin
      fail("pslverr outside an access");
    end

    // descriptor leaves the queue
    pop = regs_ctrl_desc_valid === 1'b1 && ctrl_regs_desc_ready === 1'b1;
    if (pop) begin
      me_desc_t expected_desc;
      if (mirror[RegCtrl/4][0]) fail("descriptor left the queue while STOP is set");
      if (queue_size == 0) begin
        fail("descriptor left an empty queue");
      end else begin
        expected_desc = queue_model.pop_front();
        if (regs_ctrl_desc !== expected_desc) begin
          fail($sformatf(
               "descriptor tag %0d: seen %h, expected %h",
               expected_desc.tag,
               regs_ctrl_desc,
               expected_desc
               ));
        end
        plan_descriptor(expected_desc);
      end
    end
    if (push_accepted) queue_model.push_back(model_push_desc());
    if (push_accepted && pop) push_with_pop_count++;
    if (pop && queue_model.size() < int'(mirror[RegQueueWatermark/4][3:0])) irq_events[2] = 1'b1;

    // fetch
    if (ctrl_fetch_cmd_valid === 1'b1) begin
      if (!offer_checked) check_command_offer(ctrl_fetch_cmd);
      offer_checked = 1'b1;
      if (fetch_ctrl_cmd_ready === 1'b1) begin
        accept_command(ctrl_fetch_cmd);
        offer_checked = 1'b0;
      end
    end
    if (fetch_ctrl_done_valid === 1'b1) fetch_done();

    // engines
    if (ctrl_eng_start_valid === 1'b1) check_start(ctrl_eng_job);
    engine_events(eng_ctrl_win_release_valid, eng_ctrl_done_valid);

    // partition
    if (ctrl_part_job_valid === 1'b1 && part_ctrl_job_ready === 1'b1) check_part_job(ctrl_part_job);
    if (part_ctrl_done_valid === 1'b1) begin
      done_error = part_done_event();
      if (part_regs_done_error !== done_error) fail("done error flag differs from the model");
      irq_events[0] = 1'b1;
      irq_events[1] = done_error;
    end

    // register updates at this edge
    if ((irq_clear & irq_events) != '0) irq_clear_with_event_count++;
    mirror[RegIrqStatus/4] = {28'b0, (irq_status[3:0] & ~irq_clear) | irq_events};
    if (write_effect) mirror[word] = write_value;
    if (perf_clear) begin
      perf_ctus_model = 0;
      perf_busy_model = 0;
    end else begin
      if (part_ctrl_done_valid === 1'b1) perf_ctus_model++;
      if (inflight != 0) perf_busy_model++;
    end
    inflight_model = inflight + int'(pop) - int'(part_ctrl_done_valid === 1'b1);

    drive_responders();
  endtask

  // responders, driven for the next edge
  task automatic drive_responders();
    logic [Engines-1:0] release_valid;
    logic [Engines-1:0] release_slot;
    logic [Engines-1:0] done_valid;
    logic [Engines-1:0] done_slot;

    fetch_ctrl_cmd_ready <= $urandom_range(0, 99) < fetch_ready_percent;
    if (accepted_q.size() > 0 && accepted_q[0].due == edge_count + 1) begin
      fetch_ctrl_done_valid <= 1'b1;
      fetch_ctrl_done_error <= accepted_q[0].error;
    end else begin
      fetch_ctrl_done_valid <= 1'b0;
      fetch_ctrl_done_error <= 1'b0;
    end

    release_valid = '0;
    release_slot = '0;
    done_valid = '0;
    done_slot = '0;

    // engines can be told to keep one ctu's window
    for (int engine = 0; engine < Engines; engine++) begin
      foreach (engine_jobs[engine][index]) begin
        if (engine_jobs[engine][index].k == held_ctu &&
            engine_jobs[engine][index].release_edge <= edge_count + 1) begin
          engine_jobs[engine][index].release_edge = edge_count + 2;
          if (engine_jobs[engine][index].done_edge < edge_count + 2) begin
            engine_jobs[engine][index].done_edge = edge_count + 2;
          end
        end
      end
    end

    for (int engine = 0; engine < Engines; engine++) begin
      for (int index = 0; index < engine_jobs[engine].size(); index++) begin
        if (engine_jobs[engine][index].release_edge == edge_count + 1) begin
          release_valid[engine] = 1'b1;
          release_slot[engine]  = engine_jobs[engine][index].slot;
        end
      end
      if (engine_jobs[engine].size() > 0 &&
          engine_jobs[engine][0].done_edge == edge_count + 1) begin
        done_valid[engine] = 1'b1;
        done_slot[engine]  = engine_jobs[engine][0].slot;
      end
    end
    eng_ctrl_win_release_valid <= release_valid;
    eng_ctrl_win_release_slot <= release_slot;
    eng_ctrl_done_valid <= done_valid;
    eng_ctrl_done_slot <= done_slot;

    part_ctrl_job_ready <= $urandom_range(0, 99) < part_ready_percent;
    if (part_head_due < 0 && part_head_ready()) begin
      part_head_due = edge_count + 1 + $urandom_range(0, part_delay_max);
    end
    if (part_head_due == edge_count + 1) begin
      part_ctrl_done_valid <= 1'b1;
      part_ctrl_done_bad   <= part_q[0].bad;
      part_ctrl_done_slot  <= part_q[0].bad ? 1'b0 : 1'(ctus[part_q[0].k].slot);
      part_regs_done_valid <= 1'b1;
      part_regs_done_error <= part_q[0].bad || ctus[part_q[0].k].read_error;
    end else begin
      part_ctrl_done_valid <= 1'b0;
      part_ctrl_done_bad   <= 1'b0;
      part_ctrl_done_slot  <= 1'b0;
      part_regs_done_valid <= 1'b0;
      part_regs_done_error <= 1'b0;
    end
  endtask

  // the apb master changes the bus at the falling edge, so the order of processes at the rising
  // edge never matters
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write ? data : $urandom();
    apb_pstrb = write ? strobe : 4'b0;
    apb_pprot = 3'($urandom_range(0, 7));
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    read_data = apb_prdata;
    error = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] read_data;
    bit error;
    apb_access(1'b1, address, data, strobe, read_data, error);
  endtask

  task automatic apb_write_status(input logic [11:0] address, input logic [31:0] data,
                                  output bit error);
    logic [31:0] read_data;
    apb_access(1'b1, address, data, 4'hF, read_data, error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    apb_access(1'b0, address, '0, 4'h0, data, error);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic start_test(input string name);
    test_name = name;
    results_q.delete();
    continue_by_tag.delete();
    apply_reset();
  endtask

  task automatic apply_reset(input int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // programming helpers
  typedef struct {
    logic [39:0] ref_base;
    logic [39:0] cur_base;
    logic [31:0] pitch;
    int width;
    int height;
  } picture_t;

  function automatic picture_t make_picture(input int width, input int height, input int index,
                                            input bit bitdepth10 = 1'b1);
    picture_t picture;
    picture.ref_base = 40'h10_0000_0000 + 40'(index) * 40'h0100_0000;
    picture.cur_base = 40'h20_0000_0000 + 40'(index) * 40'h0100_0000;
    picture.pitch = 32'((height * (bitdepth10 ? 20 : 16) + 31) / 32 * 32);
    picture.width = width;
    picture.height = height;
    return picture;
  endfunction

  task automatic set_picture(input picture_t picture);
    apb_write(RegRefBaseLo, picture.ref_base[31:0]);
    apb_write(RegRefBaseHi, 32'(picture.ref_base[39:32]));
    apb_write(RegCurBaseLo, picture.cur_base[31:0]);
    apb_write(RegCurBaseHi, 32'(picture.cur_base[39:32]));
    apb_write(RegPitch, picture.pitch);
    apb_write(RegPicSize, {2'b0, 14'(picture.height), 2'b0, 14'(picture.width)});
  endtask

  function automatic logic [31:0] mode_word(input logic [3:0] sizes, input int size_select = 0,
                                            input int cap = 64, input bit bitdepth10 = 1'b1,
                                            input bit satd = 1'b0, input bit half_quarter = 1'b0);
    return {13'b0, half_quarter, satd, bitdepth10, 8'(cap), 2'b0, 2'(size_select), sizes};
  endfunction

  task automatic push_ctu(input int tag, input int ctu_x, input int ctu_y,
                          input logic [31:0] mode = 32'h0001_4006);
    apb_write(RegCtuPos, {9'b0, 7'(ctu_y), 9'b0, 7'(ctu_x)});
    apb_write(RegCtuTag, 32'(tag));
    apb_write(RegLambda, $urandom() & 32'h00FF_FFFF);
    apb_write(RegMvp, $urandom());
    apb_write(RegMode, mode);
    apb_write(RegPush, $urandom(), 4'($urandom_range(0, 15)));
  endtask

  task automatic wait_drained(input int limit = 200000);
    int waited;
    wait_cycles(2);
    waited = 0;
    while ((queue_model.size() != 0 || inflight_model != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("timed out waiting for the queue to drain");
  endtask

  function automatic int find_result(input int tag);
    for (int index = results_q.size() - 1; index >= 0; index--) begin
      if (results_q[index].tag == tag) return index;
    end
    return -1;
  endfunction

  task automatic expect_result(input int tag, input bit bad, input bit read_error);
    int index;
    index = find_result(tag);
    if (index < 0) begin
      fail($sformatf("no result for tag %0d", tag));
    end else if (results_q[index].bad != bad || results_q[index].read_error != read_error) begin
      fail($sformatf(
           "tag %0d: bad %0d read error %0d, expected %0d %0d",
           tag,
           results_q[index].bad,
           results_q[index].read_error,
           bad,
           read_error
           ));
    end
  endtask

  task automatic expect_continue(input int tag, input bit continues);
    if (!continue_by_tag.exists(tag)) fail($sformatf("tag %0d was never fetched", tag));
    else if (continue_by_tag[tag] != continues) begin
      fail($sformatf("tag %0d: continues %0d, expected %0d", tag, continue_by_tag[tag], continues));
    end
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    apb_read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      fail(
          $sformatf(
          "read of 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h", address, data, expected, mask
          ));
    end
  endtask

  task automatic set_speed(input int fetch_ready, input int fetch_delay, input int release_delay,
                           input int done_delay, input int part_ready, input int part_delay);
    fetch_ready_percent = fetch_ready;
    fetch_delay_max = fetch_delay;
    release_delay_max = release_delay;
    done_delay_max = done_delay;
    part_ready_percent = part_ready;
    part_delay_max = part_delay;
  endtask

  // tests
  task automatic test_reset_values();
    logic [31:0] data;
    test_name = "reset_values";
    // an access that starts in the first cycle after reset completes normally
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = RegId;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    if (apb_prdata !== 32'h414D_4531 || apb_pslverr !== 1'b0) fail("first access after reset");
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    expect_read(RegId, 32'h414D_4531);
    expect_read(RegVersion, 32'h0001_0001);
    expect_read(RegCtrl, 32'h0);
    expect_read(RegStatus, 32'h0000_0803);
    expect_read(RegIrqStatus, 32'h0);
    expect_read(RegIrqEnable, 32'h0);
    expect_read(RegQueueWatermark, 32'h2);
    expect_read(RegDebug, 32'h0);
    expect_read(RegOpC0, 32'hF);
    expect_read(RegOpC6, 32'hF);
    expect_read(RegOpC10, 32'hF);
    expect_read(RegPerfCtus, 32'h0);
    expect_read(RegPerfBusy, 32'h0);
    for (logic [11:0] address = RegRefBaseLo; address <= RegPicSize; address += 4) begin
      expect_read(address, 32'h0);
    end
    for (logic [11:0] address = RegCtuPos; address <= RegPush; address += 4) begin
      expect_read(address, 32'h0);
    end
    if (irq !== 1'b0) fail("irq after reset");
  endtask

  task automatic test_register_access();
    logic [11:0] addresses[$];
    logic [31:0] data;
    bit error;
    start_test("register_access");
    addresses = '{
        RegCtrl,
        RegIrqEnable,
        RegQueueWatermark,
        RegDebug,
        RegOpC0,
        RegOpC6,
        RegOpC10,
        RegRefBaseLo,
        RegRefBaseHi,
        RegCurBaseLo,
        RegCurBaseHi,
        RegPitch,
        RegPicSize,
        RegCtuPos,
        RegCtuTag,
        RegLambda,
        RegMvp,
        RegMode
    };
    // full writes, partial writes, reads back through the model
    for (int round = 0; round < 12; round++) begin
      foreach (addresses[index]) begin
        logic [31:0] value;
        value = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : $urandom();
        if (addresses[index] == RegCtrl) value[0] = 1'b0;
        apb_write(addresses[index], value, round < 2 ? 4'hF : 4'($urandom_range(0, 15)));
        apb_read(addresses[index], data);
      end
    end

    // read-only registers refuse writes and keep their value
    apb_write_status(RegId, 32'h0, error);
    if (!error) fail("write to ID accepted");
    apb_write_status(RegVersion, 32'h0, error);
    if (!error) fail("write to VERSION accepted");
    apb_write_status(RegStatus, 32'h0, error);
    if (!error) fail("write to STATUS accepted");
    apb_write_status(RegPerfCtus, 32'h5, error);
    if (!error) fail("write to PERF_CTUS accepted");
    apb_write_status(RegPerfBusy, 32'h5, error);
    if (!error) fail("write to PERF_BUSY accepted");
    expect_read(RegId, 32'h414D_4531);
    expect_read(RegVersion, 32'h0001_0001);

    // unmapped addresses
    for (logic [11:0] address = 12'h000; address < 12'h100; address += 4) begin
      if (register_access(int'(address[11:2])) == AccessNone) begin
        apb_read(address, data);
        apb_write(address, $urandom());
      end
    end
    apb_read(12'hFFC, data);
    apb_write(12'h800, 32'h1);

    // the low address bits are ignored
    apb_write(RegCtuTag | 12'h3, 32'h0000_BEEF);
    expect_read(RegCtuTag | 12'h1, 32'h0000_BEEF);
    expect_read(RegPush, 32'h0);
  endtask

  task automatic test_queue_full();
    picture_t picture;
    bit error;
    start_test("queue_full");
    set_speed(100, 2, 5, 5, 100, 2);
    picture = make_picture(512, 128, 1);
    set_picture(picture);
    apb_write(RegIrqEnable, 32'hF);
    apb_write(RegCtrl, 32'h1);
    for (int index = 0; index < 8; index++) begin
      push_ctu(16'h100 + index, index, 0);
    end
    expect_read(RegStatus, 32'h0000_0005);
    apb_write_status(RegPush, 32'h0, error);
    if (!error) fail("push to a full queue accepted");
    expect_read(RegIrqStatus, 32'h8);
    if (irq !== 1'b1) fail("irq low with OVERFLOW set and enabled");
    apb_write(RegIrqStatus, 32'h8);
    expect_read(RegIrqStatus, 32'h0);
    expect_read(RegStatus, 32'h0000_0005);
    apb_write(RegCtrl, 32'h0);
    wait_drained();
    expect_read(RegStatus, 32'h0000_0803);
    for (int index = 0; index < 8; index++) expect_result(16'h100 + index, 1'b0, 1'b0);
    apb_write(RegIrqStatus, 32'hF);
  endtask

  task automatic test_validation();
    picture_t picture;
    logic [31:0] mode;
    start_test("validation");
    set_speed(80, 3, 10, 5, 80, 3);
    picture = make_picture(200, 136, 2);
    set_picture(picture);
    mode = mode_word(4'b0110);

    push_ctu(1, 0, 0, mode_word(4'b0010));
    push_ctu(2, 0, 0, mode_word(4'b0000));
    push_ctu(3, 0, 0, mode_word(4'b1001));
    apb_write(RegOpC6, 32'h4);
    push_ctu(4, 0, 0, mode_word(4'b1111, 2));
    apb_write(RegOpC6, 32'h5);
    push_ctu(5, 0, 0, mode_word(4'b0000, 2));
    push_ctu(6, 0, 0, mode_word(4'b0110, 0, 0));
    push_ctu(7, 0, 0, mode_word(4'b0110, 0, 240));
    push_ctu(8, 0, 0, mode_word(4'b0110, 0, 241));
    push_ctu(9, 0, 0, mode_word(4'b0110, 0, 255));
    push_ctu(10, 3, 0, mode);
    push_ctu(11, 4, 0, mode);
    push_ctu(12, 0, 2, mode);
    push_ctu(13, 0, 3, mode);

    // geometry
    apb_write(RegPicSize, {2'b0, 14'd136, 2'b0, 14'd0});
    push_ctu(20, 0, 0, mode);
    apb_write(RegPicSize, {2'b0, 14'd0, 2'b0, 14'd200});
    push_ctu(21, 0, 0, mode);
    apb_write(RegPicSize, {2'b0, 14'd136, 2'b0, 14'd204});
    push_ctu(22, 0, 0, mode);
    apb_write(RegPicSize, {2'b0, 14'd140, 2'b0, 14'd200});
    push_ctu(23, 0, 0, mode);
    apb_write(RegPicSize, {2'b0, 14'd136, 2'b0, 14'd8200});
    push_ctu(24, 0, 0, mode);
    apb_write(RegPitch, 32'd8192 * 20);
    apb_write(RegPicSize, {2'b0, 14'd8192, 2'b0, 14'd8192});
    push_ctu(25, 127, 127, mode);
    apb_write(RegPicSize, {2'b0, 14'd8200, 2'b0, 14'd64});
    push_ctu(26, 0, 0, mode);
    set_picture(picture);

    // alignment and pitch
    apb_write(RegRefBaseLo, 32'h0000_0010);
    push_ctu(30, 0, 0, mode);
    apb_write(RegRefBaseLo, 32'h0000_0020);
    push_ctu(31, 0, 0, mode);
    apb_write(RegCurBaseLo, 32'h0000_0008);
    push_ctu(32, 0, 0, mode);
    set_picture(picture);
    apb_write(RegPitch, 32'd136 * 20 + 16);
    push_ctu(33, 0, 0, mode);
    apb_write(RegPitch, 32'd136 * 20);
    push_ctu(34, 0, 0, mode);
    apb_write(RegPitch, 32'd136 * 20 - 32);
    push_ctu(35, 0, 0, mode);
    push_ctu(36, 0, 0, mode_word(4'b0110, 0, 64, 1'b0));
    apb_write(RegPitch, 32'd136 * 16 - 32);
    push_ctu(37, 0, 0, mode_word(4'b0110, 0, 64, 1'b0));
    set_picture(picture);
    wait_drained();

    expect_result(1, 1'b1, 1'b0);
    expect_result(2, 1'b1, 1'b0);
    expect_result(3, 1'b0, 1'b0);
    expect_result(4, 1'b1, 1'b0);
    expect_result(5, 1'b0, 1'b0);
    expect_result(6, 1'b1, 1'b0);
    expect_result(7, 1'b0, 1'b0);
    expect_result(8, 1'b1, 1'b0);
    expect_result(9, 1'b1, 1'b0);
    expect_result(10, 1'b0, 1'b0);
    expect_result(11, 1'b1, 1'b0);
    expect_result(12, 1'b0, 1'b0);
    expect_result(13, 1'b1, 1'b0);
    for (int tag = 20; tag <= 24; tag++) expect_result(tag, 1'b1, 1'b0);
    expect_result(25, 1'b0, 1'b0);
    expect_result(26, 1'b1, 1'b0);
    expect_result(30, 1'b1, 1'b0);
    expect_result(31, 1'b0, 1'b0);
    expect_result(32, 1'b1, 1'b0);
    expect_result(33, 1'b1, 1'b0);
    expect_result(34, 1'b0, 1'b0);
    expect_result(35, 1'b1, 1'b0);
    expect_result(36, 1'b0, 1'b0);
    expect_result(37, 1'b1, 1'b0);
  endtask

  task automatic test_continuation();
    picture_t picture;
    int tag;
    start_test("continuation");
    set_speed(90, 4, 60, 10, 90, 4);
    overlap_count = 0;

    // a width that is not a multiple of 16 leaves a partial last stripe
    picture = make_picture(200, 136, 3);
    set_picture(picture);
    tag = 0;
    for (int row = 0; row < 3; row++) begin
      for (int column = 0; column < 4; column++) begin
        push_ctu(tag, column, row);
        tag++;
      end
    end
    wait_drained();
    for (int index = 0; index < 12; index++) expect_continue(index, index % 4 != 0);

    // a new picture, a new bit depth and a jump each reload
    picture = make_picture(200, 136, 4);
    set_picture(picture);
    push_ctu(20, 1, 0);
    push_ctu(21, 2, 0);
    picture = make_picture(200, 136, 5);
    set_picture(picture);
    push_ctu(22, 3, 0);
    push_ctu(23, 0, 1, mode_word(4'b0110, 0, 64, 1'b0));
    push_ctu(24, 1, 1, mode_word(4'b0110, 0, 64, 1'b1));
    push_ctu(25, 2, 1);
    push_ctu(26, 0, 1);
    push_ctu(27, 1, 1);
    apb_write(RegPitch, picture.pitch + 32);
    push_ctu(28, 2, 1);
    wait_drained();
    expect_continue(20, 1'b0);
    expect_continue(21, 1'b1);
    expect_continue(22, 1'b0);
    expect_continue(23, 1'b0);
    expect_continue(24, 1'b0);
    expect_continue(25, 1'b1);
    expect_continue(26, 1'b0);
    expect_continue(27, 1'b1);
    expect_continue(28, 1'b0);

    // a picture one ctu wide pads on both sides
    picture = make_picture(64, 64, 6);
    set_picture(picture);
    push_ctu(30, 0, 0);
    picture = make_picture(24, 16, 7);
    set_picture(picture);
    push_ctu(31, 0, 0);
    wait_drained();

    // the last ctu of a full-width row is never continued by the first of the same row
    picture = make_picture(8192, 128, 9);
    set_picture(picture);
    push_ctu(32, 126, 1);
    push_ctu(33, 127, 1);
    push_ctu(34, 0, 1);
    push_ctu(35, 1, 1);
    wait_drained();
    expect_continue(32, 1'b0);
    expect_continue(33, 1'b1);
    expect_continue(34, 1'b0);
    expect_continue(35, 1'b1);

    // a long row with slow engines overlaps the fetch of k + 1 with the search of k
    picture = make_picture(1024, 64, 8);
    set_picture(picture);
    for (int column = 0; column < 16; column++) push_ctu(40 + column, column, 0);
    wait_drained();
    if (overlap_count == 0) fail("no continuing fetch overlapped the search of its predecessor");
  endtask

  task automatic test_valid_invalid_valid();
    picture_t picture;
    start_test("valid_invalid_valid");
    set_speed(80, 4, 20, 10, 80, 4);
    picture = make_picture(512, 64, 9);
    set_picture(picture);
    push_ctu(1, 0, 0);
    push_ctu(2, 1, 0, mode_word(4'b0110, 0, 0));
    push_ctu(3, 2, 0);
    push_ctu(4, 3, 0);
    push_ctu(5, 4, 0, mode_word(4'b0001));
    push_ctu(6, 4, 0);
    push_ctu(7, 5, 0);
    wait_drained();
    expect_continue(1, 1'b0);
    expect_result(2, 1'b1, 1'b0);
    expect_continue(3, 1'b0);
    expect_continue(4, 1'b1);
    expect_result(5, 1'b1, 1'b0);
    expect_continue(6, 1'b1);
    expect_continue(7, 1'b1);
  endtask

  task automatic test_invalid_before_reload();
    picture_t picture;
    start_test("invalid_before_reload");
    // engines hold the window long, the fetcher and partition are fast
    set_speed(100, 1, 400, 20, 100, 1);
    picture = make_picture(256, 128, 10);
    set_picture(picture);
    for (int column = 0; column < 4; column++) push_ctu(column, column, 0);
    push_ctu(10, 9, 0);
    push_ctu(11, 0, 5);
    push_ctu(12, 0, 1);
    push_ctu(13, 1, 1);
    push_ctu(14, 3, 1);
    push_ctu(15, 5, 1, mode_word(4'b0110, 0, 0));
    push_ctu(16, 6, 1, mode_word(4'b0100));
    push_ctu(17, 0, 0);
    reload_wait_count = 0;
    reload_overlap_count = 0;
    wait_drained();
    if (reload_wait_count < 2) fail("no reload met a window still in use");
    if (reload_overlap_count == 0) fail("no reload wrote its first stripes during a held window");
    expect_continue(12, 1'b0);
    expect_continue(13, 1'b1);
    expect_continue(14, 1'b0);
    expect_continue(17, 1'b0);
    for (int tag = 10; tag <= 11; tag++) expect_result(tag, 1'b1, 1'b0);
  endtask

  // a fetched ctu holds its window until every engine has released it
  function automatic bit window_held(input int k);
    if (ctus[k].start_edge < 0) return 1'b1;
    for (int engine = 0; engine < Engines; engine++) begin
      if (EnginesPresent[engine] && ctus[k].release_edge[engine] < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int commands_left(input int k);
    int left;
    left = 0;
    foreach (command_expect_q[index]) if (command_expect_q[index].k == k) left++;
    return left;
  endfunction

  // reset while a reload holds the rest of its window for the ctu before it
  task automatic test_reset_in_split_reload();
    picture_t picture;
    int waited;
    start_test("reset_in_split_reload");
    set_speed(100, 1, 40, 20, 100, 1);
    held_ctu = 3;
    picture  = make_picture(256, 128, 17);
    set_picture(picture);
    for (int column = 0; column < 4; column++) push_ctu(column, column, 0);
    push_ctu(4, 0, 1);
    waited = 0;
    while (!(ctus.size() == 5 && commands_left(
        4
    ) == WinWords - 4) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) fail("the reload never issued its first part");
    wait_cycles($urandom_range(2, 20));
    if (!window_held(3)) fail("the ctu before the reload is not holding its window");
    if (commands_left(4) != WinWords - 4) fail("the reload did not hold the rest of its window");
    apply_reset();
    held_ctu = -1;
    set_picture(picture);
    push_ctu(10, 0, 1);
    push_ctu(11, 1, 1);
    push_ctu(12, 0, 0);
    push_ctu(13, 1, 0);
    wait_drained();
    if (find_result(4) >= 0) fail("the ctu cut by the reset streamed out");
    expect_continue(10, 1'b0);
    expect_continue(11, 1'b1);
    expect_continue(12, 1'b0);
    expect_continue(13, 1'b1);
    for (int tag = 10; tag <= 13; tag++) expect_result(tag, 1'b0, 1'b0);
  endtask

  task automatic test_read_errors();
    picture_t picture;
    start_test("read_errors");
    set_speed(80, 5, 30, 10, 80, 4);
    picture = make_picture(640, 64, 11);
    set_picture(picture);
    error_plan.delete();
    error_plan[$sformatf("%0d:%0d:%0d", 100, FetchWindow, 6)]   = 1'b1;
    error_plan[$sformatf("%0d:%0d:%0d", 102, FetchWindow, 15)]  = 1'b1;
    error_plan[$sformatf("%0d:%0d:%0d", 107, FetchCurrent, 29)] = 1'b1;
    for (int column = 0; column < 10; column++) push_ctu(100 + column, column, 0);
    push_ctu(110, 0, 0);
    wait_drained();
    for (int column = 0; column < 10; column++) begin
      expect_result(100 + column, 1'b0, column <= 5 || column == 7);
    end
    expect_result(110, 1'b0, 1'b0);

    // a padded stripe of a reload and the last current column
    error_plan.delete();
    picture = make_picture(72, 64, 12);
    set_picture(picture);
    error_plan[$sformatf("%0d:%0d:%0d", 120, FetchWindow, -2)] = 1'b1;
    error_plan[$sformatf("%0d:%0d:%0d", 122, FetchCurrent, 4)] = 1'b1;
    push_ctu(120, 0, 0);
    push_ctu(121, 1, 0);
    push_ctu(122, 1, 0);
    push_ctu(123, 0, 0);
    wait_drained();
    expect_result(120, 1'b0, 1'b1);
    expect_result(121, 1'b0, 1'b0);
    expect_result(122, 1'b0, 1'b1);
    expect_result(123, 1'b0, 1'b0);
    error_plan.delete();
  endtask

  task automatic test_pushed_values_travel();
    picture_t picture;
    picture_t other;
    start_test("pushed_values_travel");
    set_speed(80, 3, 20, 10, 80, 3);
    picture = make_picture(256, 128, 13);
    set_picture(picture);
    apb_write(RegCtrl, 32'h1);
    apb_write(RegOpC0, 32'h3);
    apb_write(RegOpC6, 32'h6);
    apb_write(RegOpC10, 32'hF);
    apb_write(RegDebug, 32'h1);
    push_ctu(1, 0, 0, mode_word(4'b0000, 1, 200, 1'b1, 1'b1, 1'b0));
    push_ctu(2, 1, 0, mode_word(4'b0000, 2, 17, 1'b1, 1'b0, 1'b1));
    apb_write(RegDebug, 32'h0);
    push_ctu(3, 2, 0, mode_word(4'b0000, 3, 240));

    // rewrites after the pushes touch none of them
    apb_write(RegOpC0, 32'h1);
    apb_write(RegOpC6, 32'h8);
    apb_write(RegOpC10, 32'h0);
    apb_write(RegDebug, 32'h1);
    other = make_picture(64, 64, 14);
    set_picture(other);
    apb_write(RegMode, mode_word(4'b0001, 0, 0));
    apb_write(RegCtuPos, 32'h0005_0005);
    apb_write(RegCtuTag, 32'hFFFF);
    apb_write(RegLambda, 32'h0);
    apb_write(RegMvp, 32'h0);
    apb_write(RegCtrl, 32'h0);
    wait_drained();
    expect_result(1, 1'b0, 1'b0);
    expect_result(2, 1'b0, 1'b0);
    expect_result(3, 1'b0, 1'b0);
    expect_continue(2, 1'b1);
    expect_continue(3, 1'b1);
  endtask

  task automatic test_stop_and_idle();
    picture_t picture;
    logic [31:0] status;
    int results_before;
    int waited;
    start_test("stop_and_idle");
    set_speed(60, 8, 300, 50, 60, 10);
    picture = make_picture(512, 64, 15);
    set_picture(picture);
    for (int column = 0; column < 6; column++) push_ctu(column, column, 0);

    // stop keeps queued descriptors, lets the ones in flight finish
    wait_cycles(40);
    apb_write(RegCtrl, 32'h1);
    waited = 0;
    do begin
      apb_read(RegStatus, status);
      waited++;
    end while (!status[0] && waited < 5000);
    if (!status[0]) fail("IDLE never rose with STOP set");
    if (status[1]) fail("queue drained although STOP was set");
    results_before = results_q.size();
    wait_cycles(200);
    if (results_q.size() != results_before) fail("results while stopped and idle");
    apb_read(RegStatus, status);
    if (!status[0] || status[1]) fail("STATUS changed while stopped");

    // quiescing before a reset leaves STOP low and waits for IDLE and QUEUE_EMPTY
    apb_write(RegCtrl, 32'h0);
    waited = 0;
    do begin
      apb_read(RegStatus, status);
      waited++;
    end while ((!status[0] || !status[1]) && waited < 20000);
    if (!status[0] || !status[1]) fail("never quiesced");
    for (int column = 0; column < 6; column++) expect_result(column, 1'b0, 1'b0);

    // a reset discards queued descriptors and the window record
    apb_write(RegCtrl, 32'h1);
    push_ctu(10, 0, 0);
    push_ctu(11, 1, 0);
    results_before = results_q.size();
    apply_reset();
    expect_read(RegStatus, 32'h0000_0803);
    set_picture(picture);
    push_ctu(12, 2, 0);
    push_ctu(13, 3, 0);
    wait_drained();
    if (find_result(10) >= 0 || find_result(11) >= 0) fail("discarded descriptors streamed out");
    expect_continue(12, 1'b0);
    expect_continue(13, 1'b1);
  endtask

  task automatic test_interrupts();
    picture_t picture;
    logic [31:0] data;
    start_test("interrupts");
    set_speed(80, 3, 10, 5, 80, 3);
    picture = make_picture(256, 64, 16);
    set_picture(picture);
    apb_write(RegQueueWatermark, 32'h0);
    apb_write(RegIrqEnable, 32'h1);
    push_ctu(1, 0, 0);
    wait_drained();
    wait_cycles(2);
    if (irq !== 1'b1) fail("CTU_DONE does not raise irq");
    expect_read(RegIrqStatus, 32'h1);
    apb_write(RegIrqStatus, 32'h1);
    wait_cycles(1);
    if (irq !== 1'b0) fail("irq stays high after CTU_DONE cleared");

    apb_write(RegIrqEnable, 32'h2);
    push_ctu(2, 1, 0);
    wait_drained();
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq raised by CTU_DONE while only CTU_ERROR is enabled");
    push_ctu(3, 9, 0);
    wait_drained();
    wait_cycles(2);
    if (irq !== 1'b1) fail("CTU_ERROR does not raise irq");
    expect_read(RegIrqStatus, 32'h3);
    apb_write(RegIrqStatus, 32'h3, 4'h0);
    expect_read(RegIrqStatus, 32'h3);
    apb_write(RegIrqStatus, 32'h2);
    expect_read(RegIrqStatus, 32'h1);

    // queue low, with a watermark of 3
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegIrqEnable, 32'h4);
    apb_write(RegQueueWatermark, 32'h3);
    expect_read(RegIrqStatus, 32'h0);
    apb_write(RegCtrl, 32'h1);
    for (int column = 0; column < 4; column++) push_ctu(10 + column, column, 0);
    expect_read(RegIrqStatus, 32'h0);
    apb_write(RegCtrl, 32'h0);
    wait_drained();
    expect_read(RegIrqStatus, 32'h5);
    apb_write(RegQueueWatermark, 32'h0);
    apb_write(RegIrqStatus, 32'hF);
    push_ctu(20, 0, 0);
    wait_drained();
    expect_read(RegIrqStatus, 32'h1);

    // counters
    apb_read(RegPerfCtus, data);
    apb_read(RegPerfBusy, data);
    apb_write(RegCtrl, 32'h2);
    expect_read(RegPerfCtus, 32'h0);
    expect_read(RegCtrl, 32'h0);
    push_ctu(21, 1, 0);
    push_ctu(22, 2, 0);
    apb_write(RegCtrl, 32'h2, 4'h2);
    wait_drained();
    apb_read(RegPerfCtus, data);
    apb_read(RegPerfBusy, data);
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegIrqEnable, 32'h0);
  endtask

  task automatic test_random(input int descriptors, input int resets);
    picture_t picture;
    int tag;
    int row;
    int column;
    int columns;
    int rows;
    int picture_index;
    int reset_points[$];
    start_test("random");
    error_percent = 4;
    tag = 1000;
    picture_index = 20;
    for (int index = 0; index < resets; index++) begin
      reset_points.push_back($urandom_range(descriptors / 4, descriptors - 1));
    end
    while (tag - 1000 < descriptors) begin
      int width;
      int height;
      bit bitdepth10;
      width = 8 * $urandom_range(1, 80);
      height = 8 * $urandom_range(1, 24);
      bitdepth10 = $urandom_range(0, 1);
      picture = make_picture(width, height, picture_index, bitdepth10);
      picture_index++;
      set_picture(picture);
      set_speed($urandom_range(20, 100), $urandom_range(0, 12), $urandom_range(0, 120),
                $urandom_range(0, 40), $urandom_range(20, 100), $urandom_range(0, 20));
      apb_write(RegIrqEnable, $urandom());
      apb_write(RegQueueWatermark, $urandom_range(0, 9));
      apb_write(RegOpC0, $urandom());
      columns = (width + 63) / 64;
      rows = (height + 63) / 64;
      row = 0;
      column = 0;
      while (row < rows && tag - 1000 < descriptors) begin
        logic [31:0] mode;
        int choice;
        int x;
        int y;
        x = column;
        y = row;
        mode = mode_word(
            4'($urandom_range(
                3, 15
            )) | 4'b0010,
            $urandom_range(
                0, 3
            ) == 0 ? 1 : 0,
            $urandom_range(
                1, 240
            ),
            bitdepth10,
            $urandom_range(
                0, 1
            ),
            $urandom_range(
                0, 1)
        );
        choice = $urandom_range(0, 99);
        if (choice < 5) mode[15:8] = 0;
        else if (choice < 8) x = columns + $urandom_range(0, 3);
        else if (choice < 11) mode[3:0] = 4'b0010;
        else if (choice < 13) x = $urandom_range(0, columns - 1);
        else if (choice < 15) mode[16] = !bitdepth10;
        foreach (reset_points[index]) begin
          if (reset_points[index] == tag - 1000) begin
            wait_cycles($urandom_range(0, 300));
            apply_reset();
            set_picture(picture);
          end
        end
        if ($urandom_range(0, 39) == 0) apb_write(RegCtrl, 32'h1);
        if ($urandom_range(0, 3) == 0) apb_write(RegCtrl, 32'h0);
        if ($urandom_range(0, 4) == 0) apb_write(RegIrqStatus, $urandom());
        if ($urandom_range(0, 9) == 0) begin
          logic [31:0] data;
          apb_read(RegStatus, data);
        end
        if ($urandom_range(0, 29) == 0) apb_write(RegCtrl, 32'h2);
        if ($urandom_range(0, 19) == 0) apb_write(RegDebug, $urandom());
        // software mostly waits for room, and sometimes pushes blindly
        if ($urandom_range(0, 9) != 0) begin
          logic [31:0] status;
          int polls;
          polls = 0;
          do begin
            apb_read(RegStatus, status);
            polls++;
            if (status[2] && polls > 50) apb_write(RegCtrl, 32'h0);
          end while (status[2] && polls < 1000);
        end
        push_ctu(tag, x, y, mode);
        tag++;
        column++;
        if (column == columns) begin
          column = 0;
          row++;
        end
      end
    end
    apb_write(RegCtrl, 32'h0);
    wait_drained(400000);
    error_percent = 0;
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    fetch_ctrl_cmd_ready = 1'b0;
    fetch_ctrl_done_valid = 1'b0;
    fetch_ctrl_done_error = 1'b0;
    eng_ctrl_win_release_valid = '0;
    eng_ctrl_win_release_slot = '0;
    eng_ctrl_done_valid = '0;
    eng_ctrl_done_slot = '0;
    part_ctrl_job_ready = 1'b0;
    part_ctrl_done_valid = 1'b0;
    part_ctrl_done_bad = 1'b0;
    part_ctrl_done_slot = 1'b0;
    part_regs_done_valid = 1'b0;
    part_regs_done_error = 1'b0;
    model_reset();
    overlap_count = 0;
    reload_wait_count = 0;
    reload_overlap_count = 0;
    hold_count = 0;
    irq_clear_with_event_count = 0;
    push_with_pop_count = 0;
    push_count = 0;
    overflow_count = 0;

    test_reset_values();
    test_register_access();
    test_queue_full();
    test_validation();
    test_continuation();
    test_valid_invalid_valid();
    test_invalid_before_reload();
    test_reset_in_split_reload();
    test_read_errors();
    test_pushed_values_travel();
    test_stop_and_idle();
    test_interrupts();
    test_random(3000, 6);

    test_name = "end";
    $display("edges %0d, pushes %0d, refused %0d, last test results %0d", edge_count, push_count,
             overflow_count, results_q.size());
    $display("overlapped fetches %0d, reloads behind a held window %0d", overlap_count,
             reload_wait_count);
    $display("reload stripes written during a held window %0d, reloads started on one %0d",
             reload_overlap_count, hold_count);
    $display("clears meeting an event %0d, pushes meeting a pop %0d", irq_clear_with_event_count,
             push_with_pop_count);
    if (errors == 0) $display("PASS alt_me_ctu_ctrl_tb engines %b", EnginesPresent);
    else $display("FAIL alt_me_ctu_ctrl_tb engines %b: %0d errors", EnginesPresent, errors);
    $finish;
  end

  // watchdog
  initial begin
    #20_000_000;
    $error("watchdog expired in %0s", test_name);
    $finish;
  end

endmodule
