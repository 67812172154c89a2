module tb #(
    parameter int unsigned N = 16
);

  import alt_me_pkg::*;
  import alt_me_tz_pkg::*;

  localparam int unsigned Parts = N == 8 ? 4 : N == 16 ? 2 : 1;
  localparam int unsigned Contexts = N == 64 ? 1 : N == 8 ? 4 : 2;
  localparam int unsigned SizeBlocks = (CtuSize / N) * (CtuSize / N);
  localparam int unsigned PartPus = SizeBlocks / Parts;
  localparam int unsigned BlockRows = N + 2 * FilterMargin;
  localparam int unsigned CopyBeats = (BlockRows + WinBanks - 1) / WinBanks;
  localparam int unsigned WinDataWidth = BlockRows * SampleWidth;
  localparam int unsigned CurDataWidth = N * SampleWidth;
  localparam int unsigned MaxCtus = 4;
  localparam int unsigned Timeout = 200_000;
  localparam int Ctu = CtuSize;
  localparam int Margin = FilterMargin;

  // the pus of a part at cap 240 must issue their passes back to back
  localparam int unsigned CapPasses = 1 + (CapMax - 1 + PassCandidates - 1) / PassCandidates;
  localparam longint CapCtuBound = longint'(PartPus * CapPasses * N) + 200;

  // scenario kinds of the c++ side, and one of this file
  localparam int KindRandom10 = 0;
  localparam int KindRandom8 = 1;
  localparam int KindNostop = 2;
  localparam int KindSmallCap = 3;
  localparam int KindFlat = 4;
  localparam int KindEdge = 5;
  localparam int KindPlanted = 6;
  localparam int KindEmpty = 7;
  localparam int KindReset = 8;

  import "DPI-C" function int tb_scenario(
    input int kind,
    input int seed,
    input int size
  );
  import "DPI-C" function void tb_ctu(
    input int k,
    output int ctu_x,
    output int ctu_y,
    output longint map,
    output int lambda,
    output int mvp_x,
    output int mvp_y,
    output int cap,
    output int nostop,
    output int bitdepth10
  );
  import "DPI-C" function int tb_ref(
    input int x,
    input int y
  );
  import "DPI-C" function int tb_cur(
    input int x,
    input int y
  );
  import "DPI-C" function void tb_expect(
    input  int k,
    input  int pu_index,
    output int mv_x,
    output int mv_y,
    output int cost,
    output int evaluated,
    output int charged,
    output int passes
  );

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // stores as the engines see them
  logic [SampleWidth-1:0] win_mem[WinRows][WinSlotColumns];
  logic [SampleWidth-1:0] cur_mem[2][CtuSize][CtuSize];

  // scenario
  int ctu_count;
  int ctu_x[MaxCtus];
  int ctu_y[MaxCtus];
  longint ctu_map[MaxCtus];
  me_ctu_job_t ctu_job[MaxCtus];
  int slot_ctu[2];
  longint ctu_start_cycle[MaxCtus];
  longint worst_ctu_cycles = 0;
  bit ctu_started[MaxCtus];
  logic start_valid = 1'b0;
  bit fme_eager = 1'b0;
  me_ctu_job_t start_job;
  int errors = 0;
  int scenarios = 0;
  int pus_checked = 0;

  // cases the plan must reach
  int edge_winners = 0;
  int unevaluated_points = 0;
  int cap_ends = 0;
  int next_ctu_starts = 0;
  int alternating_passes = 0;
  int rotating_passes = 0;

  // issue figures over every part
  longint pass_rows_total = 0;
  longint busy_total = 0;
  longint loop_worst = 0;

  // per part progress in the running scenario
  int released_count[Parts];
  int done_count[Parts];
  longint job_mask[Parts][MaxCtus];
  int result_count[Parts][MaxCtus];

  // the two 16x16 engines take the left and right halves, the 8x8 engines one quadrant each
  function automatic bit in_part(int z, int part);
    if (N == 16) return ((z / 4) % 2) == part;
    if (N == 8) return z / 16 == part;
    return 1'b1;
  endfunction

  function automatic longint part_mask(longint map, int part);
    longint mask = 0;
    for (int z = 0; z < SizeBlocks; z++) begin
      if (map[z] && in_part(z, part)) mask |= longint'(1) << z;
    end
    return mask;
  endfunction

  function automatic int pu_x(int z);
    return N * ((z & 1) | ((z >> 1) & 2) | ((z >> 2) & 4));
  endfunction

  function automatic int pu_y(int z);
    return N * (((z >> 1) & 1) | ((z >> 2) & 2) | ((z >> 3) & 4));
  endfunction

  function automatic int stripe_slot(int stripe);
    int slot = stripe % int'(WinSlots);
    return slot < 0 ? slot + WinSlots : slot;
  endfunction

  // a read must lie in the window of a ctu that the part has not released
  function automatic bit read_allowed(int part, int column);
    for (int k = released_count[part]; k < ctu_count; k++) begin
      if (ctu_started[k]) begin
        int offset = column - int'(ctu_job[k].win_base_slot) * int'(WordSamples);
        if (offset < 0) offset += WinSlotColumns;
        if (offset + BlockRows <= WinWords * WordSamples) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string describe(int k);
    return $sformatf(
        "cap %0d nostop %0d lambda %0d mvp %0d,%0d",
        ctu_job[k].mode.cap,
        ctu_job[k].mode.nostop,
        ctu_job[k].lambda,
        ctu_job[k].mvp_x,
        ctu_job[k].mvp_y
    );
  endfunction

  function automatic bit job_matches_ctu(me_fme_job_t job, int k);
    int x8 = pu_x(job.pu_index) / 8;
    int y8 = pu_y(job.pu_index) / 8;
    return int'(job.pu_x8) == x8 && int'(job.pu_y8) == y8 && job.lambda == ctu_job[k].lambda &&
        job.mvp_x == ctu_job[k].mvp_x && job.mvp_y == ctu_job[k].mvp_y &&
        job.bitdepth10 == ctu_job[k].mode.bitdepth10 && job.fme_satd == ctu_job[k].mode.fme_satd &&
        job.fme_half_quarter == ctu_job[k].mode.fme_half_quarter;
  endfunction

  // refinement block rows of one beat against the picture
  function automatic int block_mismatches(int k, me_fme_job_t job, int beat,
                                          logic [WinBanks-1:0][WinDataWidth-1:0] rows);
    int x0 = ctu_x[k] * Ctu + pu_x(job.pu_index) + int'(job.mv_x) - Margin;
    int y0 = ctu_y[k] * Ctu + pu_y(job.pu_index) + int'(job.mv_y) - Margin;
    int mismatches = 0;
    for (int j = 0; j < WinBanks; j++) begin
      int row = WinBanks * beat + j;
      if (row < BlockRows) begin
        for (int m = 0; m < BlockRows; m++) begin
          if (rows[j][m*SampleWidth+:SampleWidth] !== SampleWidth'(tb_ref(x0 + m, y0 + row))) begin
            mismatches++;
          end
        end
      end
    end
    return mismatches;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("FAIL at cycle %0d: %s", cycle, message);
  endtask

  // engines with their stores and refinement stubs
  for (genvar part = 0; part < Parts; part++) begin : g_part
    logic clock_request;
    logic release_valid;
    logic release_slot;
    logic done_valid;
    logic done_slot;
    me_win_rd_t [WinBanks-1:0] win_rd;
    logic [WinBanks-1:0][WinDataWidth-1:0] win_data;
    me_cur_rd_t cur_rd;
    logic [CurDataWidth-1:0] cur_data;
    logic job_valid;
    me_fme_job_t job;
    logic job_ready = 1'b0;
    logic block_valid;
    logic [2:0] block_beat;
    logic [WinBanks-1:0][WinDataWidth-1:0] block_rows;
    logic fme_done_valid = 1'b0;
    logic fme_done_slot = 1'b0;

    alt_me_tz_engine #(
        .N   (N),
        .Part(part)
    ) u_engine (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .eng_clock_request         (clock_request),
        .ctrl_eng_start_valid      (start_valid),
        .ctrl_eng_job              (start_job),
        .eng_ctrl_win_release_valid(release_valid),
        .eng_ctrl_win_release_slot (release_slot),
        .eng_ctrl_done_valid       (done_valid),
        .eng_ctrl_done_slot        (done_slot),
        .eng_win_rd                (win_rd),
        .win_eng_data              (win_data),
        .eng_cur_rd                (cur_rd),
        .cur_eng_data              (cur_data),
        .eng_fme_job_valid         (job_valid),
        .eng_fme_job               (job),
        .fme_eng_job_ready         (job_ready),
        .eng_fme_block_valid       (block_valid),
        .eng_fme_block_beat        (block_beat),
        .eng_fme_block_rows        (block_rows),
        .fme_eng_done_valid        (fme_done_valid),
        .fme_eng_done_slot         (fme_done_slot)
    );

    // window store, data of an idle bank is unknown
    me_win_rd_t [WinBanks-1:0] win_pipe[WinReadLatency-1];

    always @(posedge clk) begin
      win_pipe[0] <= win_rd;
      for (int stage = 1; stage < WinReadLatency - 1; stage++) win_pipe[stage] <= win_pipe[stage-1];
      for (int bank = 0; bank < WinBanks; bank++) begin
        automatic me_win_rd_t request = win_pipe[WinReadLatency-2][bank];
        for (int j = 0; j < BlockRows; j++) begin
          win_data[bank][j*SampleWidth+:SampleWidth] <= request.valid ?
              win_mem[request.row][(int'(request.column) + j) % WinSlotColumns] : 'x;
        end
      end
    end

    // current store
    me_cur_rd_t cur_pipe[CurReadLatency-1];

    always @(posedge clk) begin
      cur_pipe[0] <= cur_rd;
      for (int stage = 1; stage < CurReadLatency - 1; stage++) cur_pipe[stage] <= cur_pipe[stage-1];
      for (int j = 0; j < N; j++) begin
        automatic me_cur_rd_t request = cur_pipe[CurReadLatency-2];
        cur_data[j*SampleWidth+:SampleWidth] <= request.valid ?
            cur_mem[request.half][request.row][int'(request.column8) * 8 + j] : 'x;
      end
    end

    // refinement stub
    typedef struct {
      me_fme_job_t job;
      int ctu;
      int beats;
    } copy_entry_t;

    typedef struct {
      longint due;
      logic   slot;
    } result_entry_t;

    copy_entry_t copies[$];
    result_entry_t results[$];
    int passes[Contexts];
    longint last_due = 0;

    always @(posedge clk) begin
      fme_done_valid <= 1'b0;
      if (!rst_n) begin
        copies.delete();
        results.delete();
        job_ready <= 1'b0;
      end else begin
        // the worst-case runs take a job from every context at once, so that the cycle count
        // measures the pass issue and not the stub
        if (fme_eager) job_ready <= copies.size() + results.size() < Contexts;
        else job_ready <= copies.size() + results.size() < 3 && $urandom_range(0, 3) != 0;

        if (job_valid) begin
          int k;
          int mv_x;
          int mv_y;
          int cost;
          int evaluated;
          int charged;
          int expected_passes;
          int seen_cost;
          int context_index;
          copy_entry_t entry;
          k = slot_ctu[job.slot];
          context_index = int'(u_engine.issue_ctl_copy_context);
          seen_cost = int'(u_engine.ctl_cmp_best[u_engine.issue_ctl_copy_context].cost);
          if (!job_ready) fail($sformatf("part %0d job while not ready", part));
          if (!part_mask(ctu_map[k], part) [job.pu_index]) begin
            fail($sformatf(
                 "part %0d ctu %0d job for pu %0d, not searched here", part, k, job.pu_index));
          end
          if (job_mask[part][k][job.pu_index]) begin
            fail($sformatf("part %0d ctu %0d pu %0d searched twice", part, k, job.pu_index));
          end
          job_mask[part][k] |= longint'(1) << job.pu_index;
          tb_expect(k, job.pu_index, mv_x, mv_y, cost, evaluated, charged, expected_passes);
          pus_checked++;
          if (mv_x == 64 || mv_x == -64 || mv_y == 64 || mv_y == -64) edge_winners++;
          if (evaluated < charged) unevaluated_points++;
          if (charged == int'(ctu_job[k].mode.cap) && !ctu_job[k].mode.nostop) cap_ends++;
          if (job.mv_x != mv_x || job.mv_y != mv_y || seen_cost != cost ||
              job.evaluated != evaluated || job.charged != charged ||
              passes[context_index] != expected_passes) begin
            string expected;
            string seen;
            expected = $sformatf(
                "mv %0d,%0d cost %0d evaluated %0d charged %0d passes %0d",
                mv_x,
                mv_y,
                cost,
                evaluated,
                charged,
                expected_passes
            );
            seen = $sformatf(
                "mv %0d,%0d cost %0d evaluated %0d charged %0d passes %0d",
                job.mv_x,
                job.mv_y,
                seen_cost,
                job.evaluated,
                job.charged,
                passes[context_index]
            );
            fail($sformatf(
                 "part %0d ctu %0d pu %0d (%s): expected %s, seen %s",
                 part,
                 k,
                 job.pu_index,
                 describe(
                     k
                 ),
                 expected,
                 seen
                 ));
          end
          if (!job_matches_ctu(job, k)) begin
            fail($sformatf(
                 "part %0d ctu %0d pu %0d job fields differ from the ctu", part, k, job.pu_index));
          end
          entry.job   = job;
          entry.ctu   = k;
          entry.beats = 0;
          copies.push_back(entry);
        end

        if (block_valid) begin
          if (copies.size() == 0) begin
            fail($sformatf("part %0d block beat without a job", part));
          end else begin
            automatic copy_entry_t entry = copies[0];
            automatic
            int
            mismatches = block_mismatches(
                entry.ctu, entry.job, entry.beats, block_rows
            );
            if (block_beat != 3'(entry.beats)) begin
              fail($sformatf("part %0d beat %0d where %0d was due", part, block_beat, entry.beats));
            end
            if (mismatches != 0) begin
              fail($sformatf(
                   "part %0d ctu %0d pu %0d block beat %0d: %0d samples differ",
                   part,
                   entry.ctu,
                   entry.job.pu_index,
                   entry.beats,
                   mismatches
                   ));
            end
            copies[0].beats++;
            if (copies[0].beats == CopyBeats) begin
              result_entry_t result;
              automatic longint due = cycle + $urandom_range(0, 120);
              result.due = due > last_due ? due : last_due + 1;
              result.slot = entry.job.slot;
              last_due = result.due;
              results.push_back(result);
              void'(copies.pop_front());
            end
          end
        end

        if (results.size() != 0 && results[0].due <= cycle) begin
          fme_done_valid <= 1'b1;
          fme_done_slot  <= results[0].slot;
          result_count[part][slot_ctu[results[0].slot]]++;
          void'(results.pop_front());
        end
      end
    end

    // passes per pu, and the contexts of the last passes
    int last_pass_context = 0;
    int recent_contexts[$];

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_engine.dispatch_fire) passes[u_engine.dispatch_context] <= 0;
        if (u_engine.issue_ctl_pass_valid) begin
          passes[u_engine.issue_ctl_pass_context] <= passes[u_engine.issue_ctl_pass_context] + 1;
          if (int'(u_engine.issue_ctl_pass_context) != last_pass_context) alternating_passes++;
          last_pass_context = int'(u_engine.issue_ctl_pass_context);
          recent_contexts.push_back(int'(u_engine.issue_ctl_pass_context));
          if (recent_contexts.size() > Contexts) void'(recent_contexts.pop_front());
          if (recent_contexts.size() == Contexts && Contexts > 2) begin
            automatic int seen = 0;
            foreach (recent_contexts[index]) seen |= 1 << recent_contexts[index];
            if (seen == (1 << Contexts) - 1) rotating_passes++;
          end
        end

        // a free context takes a pu of the younger ctu while the older one is still searched
        if (u_engine.dispatch_fire && u_engine.dispatch_slot != u_engine.ctu_older_q) begin
          for (int context_index = 0; context_index < Contexts; context_index++) begin
            if (!u_engine.ctl_eng_idle[context_index] &&
                u_engine.ctl_eng_pu[context_index].slot == u_engine.ctu_older_q) begin
              next_ctu_starts++;
              break;
            end
          end
        end
      end
    end

    // reads, then release and done in ctu order
    always @(posedge clk) begin
      for (int bank = 0; bank < WinBanks; bank++) begin
        if (rst_n && win_rd[bank].valid && !read_allowed(part, int'(win_rd[bank].column))) begin
          fail($sformatf(
               "part %0d bank %0d reads column %0d outside every unreleased window",
               part,
               bank,
               win_rd[bank].column
               ));
        end
      end

      if (rst_n && release_valid) begin
        automatic int k = released_count[part];
        if (k >= ctu_count || release_slot != 1'(k % 2)) begin
          fail($sformatf("part %0d release of slot %0d, ctu %0d was due", part, release_slot, k));
        end
        // the first ctu of a nostop row has the engine to itself from its start
        if (k == 0 && fme_eager && ctu_job[0].mode.nostop &&
            ctu_job[0].mode.cap == CapWidth'(CapMax) &&
            part_mask(
                ctu_map[0], part
            ) == part_mask(
                '1, part
            ) && cycle - ctu_start_cycle[0] > worst_ctu_cycles) begin
          worst_ctu_cycles = cycle - ctu_start_cycle[0];
        end
        released_count[part]++;
      end
      if (rst_n && done_valid) begin
        automatic int k = done_count[part];
        if (k >= ctu_count || done_slot != 1'(k % 2)) begin
          fail($sformatf("part %0d done of slot %0d, ctu %0d was due", part, done_slot, k));
        end else begin
          automatic longint mask = part_mask(ctu_map[k], part);
          if (job_mask[part][k] != mask || result_count[part][k] != $countones(mask)) begin
            fail($sformatf(
                 "part %0d ctu %0d done with jobs %h of %h and %0d results",
                 part,
                 k,
                 job_mask[part][k],
                 mask,
                 result_count[part][k]
                 ));
          end
          if (released_count[part] <= k)
            fail($sformatf("part %0d ctu %0d done before release", part, k));
        end
        done_count[part]++;
      end
    end

    // pass issue figures
    longint pass_rows = 0;
    longint pass_count = 0;
    longint copy_rows = 0;
    longint busy_cycles = 0;
    longint loop_min = 1 << 30;
    longint loop_max = 0;
    longint last_row[Contexts];
    logic [Contexts-1:0] ready_q = '0;

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_engine.issue_sad_valid) begin
          pass_rows++;
          pass_rows_total++;
          if (u_engine.issue_sad_first) pass_count++;
          if (u_engine.issue_sad_last) last_row[u_engine.issue_sad_context] = cycle;
        end
        if (u_engine.u_issue.issue_kind_q == IssueCopy) copy_rows++;
        if (!(&u_engine.ctl_eng_idle)) begin
          busy_cycles++;
          busy_total++;
        end
        for (int context_index = 0; context_index < Contexts; context_index++) begin
          if (u_engine.ctl_eng_ready[context_index] && !ready_q[context_index] &&
              !u_engine.ctl_eng_centre_pass[context_index]) begin
            automatic longint loop = cycle + 1 - last_row[context_index];
            if (loop < loop_min) loop_min = loop;
            if (loop > loop_max) loop_max = loop;
            if (loop > loop_worst) loop_worst = loop;
          end
        end
        ready_q <= u_engine.ctl_eng_ready;
      end
    end

    final report(part, pass_count, pass_rows, copy_rows, busy_cycles, loop_min, loop_max);
  end

  logic [Parts-1:0] parts_active;

  for (genvar part = 0; part < Parts; part++) begin : g_active
    always_comb begin
      parts_active[part] = g_part[part].clock_request || g_part[part].job_valid ||
          g_part[part].block_valid || g_part[part].release_valid || g_part[part].done_valid ||
          g_part[part].cur_rd.valid;
      for (int bank = 0; bank < WinBanks; bank++) begin
        parts_active[part] |= g_part[part].win_rd[bank].valid;
      end
    end
  end

  // store fills
  task automatic fill_stripes(int k, int first, int count);
    for (int stripe = first; stripe < first + count; stripe++) begin
      int slot = stripe_slot(stripe);
      for (int row = 0; row < WinRows; row++) begin
        for (int column = 0; column < WordSamples; column++) begin
          win_mem[row][slot*WordSamples+column] = SampleWidth
              '(tb_ref(stripe * WordSamples + column, ctu_y[k] * Ctu - int'(WinTopMargin) + row));
        end
      end
    end
  endtask

  task automatic fill_current(int k);
    for (int row = 0; row < CtuSize; row++) begin
      for (int column = 0; column < CtuSize; column++) begin
        cur_mem[k%2][row][column] =
            SampleWidth'(tb_cur(ctu_x[k] * Ctu + column, ctu_y[k] * Ctu + row));
      end
    end
  endtask

  task automatic wait_parts(bit done, int target);
    longint limit = cycle + Timeout;
    string  what = done ? "done" : "release";
    forever begin
      bit reached;
      reached = 1'b1;
      for (int part = 0; part < Parts; part++) begin
        reached &= (done ? done_count[part] : released_count[part]) >= target;
      end
      if (reached) break;
      @(negedge clk);
      if (cycle > limit) $fatal(1, "timeout waiting for %s of ctu %0d", what, target - 1);
    end
  endtask

  task automatic load_scenario(int kind, int seed);
    ctu_count = tb_scenario(kind == KindReset ? KindRandom10 : kind, seed, N);
    for (int k = 0; k < ctu_count; k++) begin
      longint map;
      int lambda;
      int mvp_x;
      int mvp_y;
      int cap;
      int nostop;
      int bitdepth10;
      tb_ctu(k, ctu_x[k], ctu_y[k], map, lambda, mvp_x, mvp_y, cap, nostop, bitdepth10);
      ctu_map[k] = map;
      ctu_job[k] = '0;
      ctu_started[k] = 1'b0;
      ctu_job[k].slot = 1'(k % 2);
      ctu_job[k].ctu_x = CtuIndexWidth'(ctu_x[k]);
      ctu_job[k].ctu_y = CtuIndexWidth'(ctu_y[k]);
      ctu_job[k].win_base_slot = WinSlotWidth'(stripe_slot(ctu_x[k] * 4 - int'(WinLeftWords)));
      ctu_job[k].lambda = LambdaWidth'(lambda);
      ctu_job[k].mvp_x = MvpWidth'(mvp_x);
      ctu_job[k].mvp_y = MvpWidth'(mvp_y);
      ctu_job[k].mode.cap = CapWidth'(cap);
      ctu_job[k].mode.nostop = nostop[0];
      ctu_job[k].mode.bitdepth10 = bitdepth10[0];
      ctu_job[k].mode.fme_satd = 1'($urandom_range(0, 1));
      ctu_job[k].mode.fme_half_quarter = 1'($urandom_range(0, 1));
      // maps of other sizes carry noise, the engine must ignore them
      ctu_job[k].search.map8 = {$urandom(), $urandom()};
      ctu_job[k].search.map16 = 16'($urandom());
      ctu_job[k].search.map32 = 4'($urandom());
      ctu_job[k].search.map64 = 1'($urandom());
      case (N)
        8: ctu_job[k].search.map8 = map;
        16: ctu_job[k].search.map16 = 16'(map);
        32: ctu_job[k].search.map32 = 4'(map);
        default: ctu_job[k].search.map64 = 1'(map);
      endcase
      ctu_job[k].mode.sizes = 4'(N / 8);
      for (int part = 0; part < Parts; part++) begin
        job_mask[part][k] = 0;
        result_count[part][k] = 0;
      end
    end
    for (int part = 0; part < Parts; part++) begin
      released_count[part] = 0;
      done_count[part] = 0;
    end

    // stripes of the first two ctus, and their current blocks
    fill_stripes(0, ctu_x[0] * 4 - int'(WinLeftWords), WinSlots);
    fill_current(0);
    if (ctu_count > 1) fill_current(1);
  endtask

  // Stimulus is driven on the falling edge with blocking assignments. Verilator 5.052 commits
  // the nonblocking assignments of a task with a timing control in source order, and so lost
  // the second of two back-to-back starts.
  task automatic start_ctu(int k);
    slot_ctu[k%2] = k;
    ctu_started[k] = 1'b1;
    ctu_start_cycle[k] = cycle;
    start_valid = 1'b1;
    start_job = ctu_job[k];
    @(negedge clk);
    start_valid = 1'b0;
  endtask

  task automatic run_scenario(int kind, int seed, int first_delay = 1);
    load_scenario(kind, seed);
    fme_eager = kind == KindNostop;
    for (int k = 0; k < ctu_count; k++) begin
      if (k >= 2) begin
        // the four new stripes overwrite those of ctu k - 2 once both engines released it
        wait_parts(1'b0, k - 1);
        fill_stripes(k, ctu_x[k] * 4 + 5, 4);
        wait_parts(1'b1, k - 1);
        fill_current(k);
      end
      repeat (k == 0 ? first_delay : $urandom_range(0, 60)) @(negedge clk);
      start_ctu(k);
    end
    wait_parts(1'b1, ctu_count);
    for (int k = 0; k < ctu_count; k++) begin
      for (int part = 0; part < Parts; part++) begin
        if (job_mask[part][k] != part_mask(ctu_map[k], part)) begin
          fail($sformatf(
               "scenario %0d part %0d ctu %0d: jobs %h of %h",
               kind,
               part,
               k,
               job_mask[part][k],
               part_mask(
                   ctu_map[k], part
               )
               ));
        end
      end
    end
    scenarios++;
  endtask

  // reset in the middle of a search, then a ctu in the first cycle after it
  task automatic run_reset(int seed);
    logic active;
    load_scenario(KindReset, seed);
    repeat (2) @(negedge clk);
    start_ctu(0);
    if (ctu_count > 1) start_ctu(1);
    repeat ($urandom_range(20, 1500)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    active = |parts_active;
    if (active) fail("engine active after reset");
    scenarios++;
    run_scenario(KindRandom10, seed + 500, 0);
  endtask

  function automatic void report(int part, longint pass_count, longint pass_rows, longint copy_rows,
                                 longint busy_cycles, longint loop_min, longint loop_max);
    $display("part %0d: %0d passes in %0d cycles, %0.2f cycles per pass, %0d copy cycles", part,
             pass_count, pass_rows, real'(pass_rows) / real'(pass_count), copy_rows);
    $display("part %0d: port busy %0.1f%% of %0d cycles with a pu in flight", part,
             100.0 * real'(pass_rows + copy_rows) / real'(busy_cycles), busy_cycles);
    $display("part %0d: decision loop %0d to %0d cycles from last row to next first row", part,
             loop_min, loop_max);
  endfunction

  // scenario plan
  typedef struct {
    int kind;
    int count;
  } plan_entry_t;

  plan_entry_t plan[] = '{
      '{KindRandom10, 8},
      '{KindRandom8, 4},
      '{KindNostop, 2},
      '{KindSmallCap, 5},
      '{KindFlat, 3},
      '{KindEdge, 4},
      '{KindPlanted, 3},
      '{KindEmpty, 4},
      '{KindReset, 2}
  };

  string kind_name[] = '{
      "random 10-bit",
      "random 8-bit",
      "nostop at cap 240",
      "small caps",
      "flat",
      "range edge",
      "planted far match",
      "empty parts",
      "reset in flight"
  };

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom_range(1, 100_000));
    $display("scenario seed %0d", seed);
    start_job = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int entry = 0; entry < plan.size(); entry++) begin
      automatic int errors_before = errors;
      automatic longint rows_before = pass_rows_total;
      automatic longint busy_before = busy_total;
      for (int run = 0; run < plan[entry].count; run++) begin
        automatic int scenario_seed = seed * 1000 + entry * 50 + run;
        if (plan[entry].kind == KindReset) run_reset(scenario_seed);
        else run_scenario(plan[entry].kind, scenario_seed);
      end
      busy_before = busy_total > busy_before ? busy_total - busy_before : 1;
      $display("%s: %0d scenarios, %0d errors, pass rows on %0.1f%% of busy cycles",
               kind_name[entry], plan[entry].count, errors - errors_before,
               100.0 * real'(pass_rows_total - rows_before) / real'(busy_before));
    end

    $display("reached: %0d winners on the range edge, %0d pus with unevaluated points,",
             edge_winners, unevaluated_points);
    $display("reached: %0d searches ended by the cap, %0d pus of a next ctu started early,",
             cap_ends, next_ctu_starts);
    $display("reached: %0d passes after a pass of another context", alternating_passes);
    if (Contexts > 2) begin
      $display("reached: %0d passes after one of every other context", rotating_passes);
    end
    if (edge_winners == 0 || unevaluated_points == 0 || cap_ends == 0 ||
        (Contexts > 1 && (next_ctu_starts == 0 || alternating_passes == 0)) ||
        (Contexts > 2 && rotating_passes == 0)) begin
      fail("a case of the plan was not reached");
    end
    if (worst_ctu_cycles != 0) begin
      $display("full ctu at cap 240 without stop rules: %0d cycles from start to window release",
               worst_ctu_cycles);
    end

    // with several contexts the passes must issue back to back
    if (Contexts > 1) begin
      $display("decision loop at most %0d cycles, %0d allowed", loop_worst, (Contexts - 1) * N);
      if (loop_worst > longint'((Contexts - 1) * N)) begin
        fail("the decision loop does not close within the passes of the other contexts");
      end
      if (worst_ctu_cycles == 0) begin
        fail("no full ctu at cap 240 without stop rules was measured");
      end else if (worst_ctu_cycles > CapCtuBound) begin
        fail($sformatf(
             "full ctu at cap 240 took %0d cycles, over %0d", worst_ctu_cycles, CapCtuBound));
      end
    end
    $display("%0d scenarios, %0d pus checked, %0d errors", scenarios, pus_checked, errors);
    if (errors != 0) $error("tz engine testbench failed");
    $finish;
  end

endmodule
