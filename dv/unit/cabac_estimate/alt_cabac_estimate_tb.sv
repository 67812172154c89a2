module alt_cabac_estimate_tb;

  import alt_cabac_pkg::*;

  localparam int unsigned Timeout = 200000;
  localparam int unsigned SnapshotSpacing = 300;
  localparam int unsigned SnapshotSettle = 40;

  typedef struct {
    logic [TagWidth-1:0] tag;
    longint bits;
    int version;
    logic error;
  } expected_t;

  typedef struct {
    int x;
    int y;
  } point_t;

  // ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic est_req_valid = 1'b0;
  logic est_req_ready;
  logic [RecordWidth-1:0] est_req_data = '0;
  logic estimator_enable = 1'b1;
  logic snapshot_valid = 1'b0;
  context_table_t snapshot_table = '0;
  logic est_res_valid;
  logic est_res_ready = 1'b0;
  logic [TagWidth-1:0] est_res_tag;
  logic [BitsWidth-1:0] est_res_bits;
  logic [VersionWidth-1:0] est_res_version;
  logic est_res_error;
  logic estimate_idle;

  always #1 clk = !clk;

  alt_cabac_estimate u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .est_req_valid   (est_req_valid),
      .est_req_ready   (est_req_ready),
      .est_req_data    (est_req_data),
      .estimator_enable(estimator_enable),
      .snapshot_valid  (snapshot_valid),
      .snapshot_table  (snapshot_table),
      .est_res_valid   (est_res_valid),
      .est_res_ready   (est_res_ready),
      .est_res_tag     (est_res_tag),
      .est_res_bits    (est_res_bits),
      .est_res_version (est_res_version),
      .est_res_error   (est_res_error),
      .estimate_idle   (estimate_idle)
  );

  // scans of ITU-T H.265 clauses 6.5.3 to 6.5.5, by log2 of the side, scanIdx and position
  point_t scan_order[4][3][64];

  function automatic void build_scans();
    for (int log2_side = 0; log2_side < 4; log2_side++) begin
      int side;
      int index;
      int x;
      int y;
      side = 1 << log2_side;
      index = 0;
      x = 0;
      y = 0;
      while (index < side * side) begin
        while (y >= 0) begin
          if (x < side && y < side) begin
            scan_order[log2_side][0][index].x = x;
            scan_order[log2_side][0][index].y = y;
            index++;
          end
          y--;
          x++;
        end
        y = x;
        x = 0;
      end
      for (int position = 0; position < side * side; position++) begin
        scan_order[log2_side][1][position].x = position % side;
        scan_order[log2_side][1][position].y = position / side;
        scan_order[log2_side][2][position].x = position / side;
        scan_order[log2_side][2][position].y = position % side;
      end
    end
  endfunction

  function automatic int subblock_position(int log2_blocks, int scan, int xs, int ys);
    for (int position = 0; position < (1 << (2 * log2_blocks)); position++) begin
      if (scan_order[log2_blocks][scan][position].x == xs &&
          scan_order[log2_blocks][scan][position].y == ys) begin
        return position;
      end
    end
    return -1;
  endfunction

  // reference table and cost of one bin
  context_state_t model_states[NumContexts];
  int model_version;

  function automatic longint ctx_cost(ref context_state_t states[NumContexts], input int index,
                                      input int bin);
    if (index < 0 || index >= NumContexts) $fatal(1, "context %0d out of the map", index);
    if (bin == int'(states[index].mps)) return longint'(CostMps[states[index].index]);
    return longint'(CostLps[states[index].index]);
  endfunction

  function automatic void init_model_table(int table_type, int qp);
    for (int index = 0; index < NumContexts; index++) begin
      model_states[index] = init_state(InitValue[table_type][index], 7'(qp));
    end
  endfunction

  // k-th order Exp-Golomb bin count, clause 9.3.3.3
  function automatic int exp_golomb_bins(longint value, int k);
    int bin_count;
    longint remaining;
    bin_count = 0;
    remaining = value;
    forever begin
      if (remaining >= (longint'(1) << k)) begin
        bin_count++;
        remaining -= longint'(1) << k;
        k++;
      end else begin
        bin_count += 1 + k;
        break;
      end
    end
    return bin_count;
  endfunction

  // coeff_abs_level_remaining bin count, clause 9.3.3.10 with the TR process of 9.3.3.2
  function automatic int remaining_bins(longint value, int rice);
    longint maximum;
    longint prefix_value;
    longint unary;
    int bin_count;
    maximum = longint'(4) << rice;
    prefix_value = value < maximum ? value : maximum;
    unary = prefix_value >> rice;
    if (unary < (maximum >> rice)) bin_count = int'(unary) + 1;
    else bin_count = int'(maximum >> rice);
    if (maximum > prefix_value && rice > 0) bin_count += rice;
    if (unary >= 4) bin_count += exp_golomb_bins(value - maximum, rice + 1);
    return bin_count;
  endfunction

  // last_sig_coeff prefix of a position, from the inverse of clause 7.4.9.11
  function automatic int last_prefix_of(int position);
    int chosen;
    chosen = 0;
    for (int prefix = 0; prefix < 10; prefix++) begin
      int low;
      low = prefix <= 3 ? prefix : (1 << ((prefix >> 1) - 1)) * (2 + (prefix & 1));
      if (low <= position) chosen = prefix;
    end
    return chosen;
  endfunction

  typedef struct {
    int log2_size;
    int c_idx;
    int scan;
    bit transquant_bypass;
    bit sign_hiding;
    bit skip_enabled;
    bit skip_flag;
  } block_header_t;

  // residual_coding of clause 7.3.8.11, bin by bin
  function automatic longint residual_cost(ref context_state_t states[NumContexts],
                                           input block_header_t header,
                                           ref int coefficient[32][32]);
    longint cost;
    int side;
    int log2_blocks;
    int blocks;
    int last_subblock;
    int last_scan_pos;
    int last_x;
    int last_y;
    bit csbf[8][8];
    bit first_g1_invocation;
    int previous_g1_ctx;
    int previous_g1_flag;
    int chroma;

    cost = 0;
    chroma = header.c_idx > 0 ? 1 : 0;
    side = 1 << header.log2_size;
    log2_blocks = header.log2_size - 2;
    blocks = 1 << log2_blocks;
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) csbf[x][y] = 0;

    if (header.skip_enabled && !header.transquant_bypass && header.log2_size == 2) begin
      cost += ctx_cost(states, CtxTransformSkip + chroma, header.skip_flag);
    end

    last_subblock = -1;
    last_scan_pos = -1;
    for (int i = blocks * blocks - 1; i >= 0 && last_subblock < 0; i--) begin
      for (int n = 15; n >= 0 && last_subblock < 0; n--) begin
        int x;
        int y;
        x = scan_order[log2_blocks][header.scan][i].x * 4 + scan_order[2][header.scan][n].x;
        y = scan_order[log2_blocks][header.scan][i].y * 4 + scan_order[2][header.scan][n].y;
        if (coefficient[x][y] != 0) begin
          last_subblock = i;
          last_scan_pos = n;
          last_x = x;
          last_y = y;
        end
      end
    end
    if (last_subblock < 0) $fatal(1, "block without a coefficient");

    // last position, coordinates swapped for the vertical scan
    for (int axis = 0; axis < 2; axis++) begin
      int value;
      int prefix;
      int maximum;
      int offset;
      int shift;
      value   = (axis == 0) == (header.scan == 2) ? last_y : last_x;
      prefix  = last_prefix_of(value);
      maximum = (header.log2_size << 1) - 1;
      if (chroma == 0) begin
        offset = 3 * (header.log2_size - 2) + ((header.log2_size - 1) >> 2);
        shift  = (header.log2_size + 1) >> 2;
      end else begin
        offset = 15;
        shift  = header.log2_size - 2;
      end
      for (int bin = 0; bin < prefix; bin++) begin
        cost += ctx_cost(states, (axis == 0 ? CtxLastX : CtxLastY) + offset + (bin >> shift), 1);
      end
      if (prefix < maximum) begin
        cost += ctx_cost(states, (axis == 0 ? CtxLastX : CtxLastY) + offset + (prefix >> shift), 0);
      end
      if (prefix > 3) cost += longint'((prefix >> 1) - 1) * BypassCost;
    end

    first_g1_invocation = 1;
    previous_g1_ctx = 0;
    previous_g1_flag = 0;
    for (int i = last_subblock; i >= 0; i--) begin
      int xs;
      int ys;
      bit infer_dc;
      bit sig[16];
      int level[16];
      int g1[16];
      int g2[16];
      int ctx_set;
      int g1_ctx;
      int greater1_flags;
      int last_greater1_pos;
      int first_sig_pos;
      int last_sig_pos;
      bit sign_hidden;
      int sig_count;
      int last_abs;
      int last_rice;
      bit first_remaining;

      xs = scan_order[log2_blocks][header.scan][i].x;
      ys = scan_order[log2_blocks][header.scan][i].y;
      for (int n = 0; n < 16; n++) begin
        level[n] = coefficient[xs*4+scan_order[2][header.scan][n].x]
            [ys*4+scan_order[2][header.scan][n].y];
        sig[n] = 0;
        g1[n] = 0;
        g2[n] = 0;
      end

      infer_dc = 0;
      if (i < last_subblock && i > 0) begin
        int csbf_ctx;
        bit any;
        any = 0;
        for (int n = 0; n < 16; n++) if (level[n] != 0) any = 1;
        csbf[xs][ys] = any;
        csbf_ctx = 0;
        if (xs < blocks - 1) csbf_ctx += csbf[xs+1][ys];
        if (ys < blocks - 1) csbf_ctx += csbf[xs][ys+1];
        cost += ctx_cost(states, CtxCodedSubBlock + (csbf_ctx > 0 ? 1 : 0) + 2 * chroma, any);
        infer_dc = 1;
      end else begin
        csbf[xs][ys] = 1;
      end

      // significance, clause 9.3.4.2.5
      if (i == last_subblock) sig[last_scan_pos] = 1;
      for (int n = (i == last_subblock) ? last_scan_pos - 1 : 15; n >= 0; n--) begin
        int x_c;
        int y_c;
        int sig_ctx;
        x_c = xs * 4 + scan_order[2][header.scan][n].x;
        y_c = ys * 4 + scan_order[2][header.scan][n].y;
        if (csbf[xs][ys] && (n > 0 || !infer_dc)) begin
          int map[15] = '{0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8};
          sig[n] = level[n] != 0;
          if (header.log2_size == 2) begin
            sig_ctx = map[(y_c<<2)+x_c];
          end else if (x_c + y_c == 0) begin
            sig_ctx = 0;
          end else begin
            int previous_csbf;
            int x_p;
            int y_p;
            previous_csbf = 0;
            if (xs < blocks - 1) previous_csbf += csbf[xs+1][ys];
            if (ys < blocks - 1) previous_csbf += csbf[xs][ys+1] << 1;
            x_p = x_c & 3;
            y_p = y_c & 3;
            if (previous_csbf == 0) sig_ctx = (x_p + y_p == 0) ? 2 : (x_p + y_p < 3) ? 1 : 0;
            else if (previous_csbf == 1) sig_ctx = (y_p == 0) ? 2 : (y_p == 1) ? 1 : 0;
            else if (previous_csbf == 2) sig_ctx = (x_p == 0) ? 2 : (x_p == 1) ? 1 : 0;
            else sig_ctx = 2;
            if (chroma == 0) begin
              if (xs > 0 || ys > 0) sig_ctx += 3;
              if (header.log2_size == 3) sig_ctx += (header.scan == 0) ? 9 : 15;
              else sig_ctx += 21;
            end else begin
              if (header.log2_size == 3) sig_ctx += 9;
              else sig_ctx += 12;
            end
          end
          cost += ctx_cost(states, CtxSig + (chroma ? 27 + sig_ctx : sig_ctx), sig[n]);
          if (sig[n]) infer_dc = 0;
        end else if (csbf[xs][ys] && n == 0 && infer_dc) begin
          sig[n] = 1;
        end
      end

      // greater1 flags, clause 9.3.4.2.6
      greater1_flags = 0;
      last_greater1_pos = -1;
      first_sig_pos = 16;
      last_sig_pos = -1;
      ctx_set = 0;
      g1_ctx = 0;
      for (int n = 15; n >= 0; n--) begin
        if (sig[n]) begin
          if (greater1_flags < 8) begin
            int flag;
            if (greater1_flags == 0) begin
              int last_ctx;
              ctx_set = (i == 0 || chroma) ? 0 : 2;
              if (first_g1_invocation) begin
                last_ctx = 1;
              end else begin
                last_ctx = previous_g1_ctx;
                if (last_ctx > 0) last_ctx = previous_g1_flag ? 0 : last_ctx + 1;
              end
              if (last_ctx == 0) ctx_set++;
              g1_ctx = 1;
            end else begin
              if (g1_ctx > 0) g1_ctx = previous_g1_flag ? 0 : g1_ctx + 1;
            end
            flag = (level[n] > 1 || level[n] < -1) ? 1 : 0;
            cost += ctx_cost(
                states, CtxGreater1 + ctx_set * 4 + (g1_ctx < 3 ? g1_ctx : 3) + 16 * chroma, flag
            );
            first_g1_invocation = 0;
            previous_g1_ctx = g1_ctx;
            previous_g1_flag = flag;
            g1[n] = flag;
            greater1_flags++;
            if (flag && last_greater1_pos == -1) last_greater1_pos = n;
          end
          if (last_sig_pos == -1) last_sig_pos = n;
          first_sig_pos = n;
        end
      end
      sign_hidden = (last_sig_pos - first_sig_pos > 3) && !header.transquant_bypass;
      if (last_greater1_pos != -1) begin
        int value;
        value = level[last_greater1_pos];
        g2[last_greater1_pos] = (value > 2 || value < -2) ? 1 : 0;
        cost += ctx_cost(states, CtxGreater2 + ctx_set + 4 * chroma, g2[last_greater1_pos]);
      end
      for (int n = 15; n >= 0; n--) begin
        if (sig[n] && (!header.sign_hiding || !sign_hidden || n != first_sig_pos)) begin
          cost += BypassCost;
        end
      end

      // remaining levels with the Rice parameter of clause 9.3.3.10
      sig_count = 0;
      first_remaining = 1;
      last_abs = 0;
      last_rice = 0;
      for (int n = 15; n >= 0; n--) begin
        if (sig[n]) begin
          int base_level;
          longint magnitude;
          magnitude  = level[n] < 0 ? -longint'(level[n]) : longint'(level[n]);
          base_level = 1 + g1[n] + g2[n];
          if (base_level == ((sig_count < 8) ? ((n == last_greater1_pos) ? 3 : 2) : 1)) begin
            int rice;
            if (first_remaining) begin
              last_abs  = 0;
              last_rice = 0;
            end
            rice = last_rice + (last_abs > 3 * (1 << last_rice) ? 1 : 0);
            if (rice > 4) rice = 4;
            cost += longint'(remaining_bins(magnitude - base_level, rice)) * BypassCost;
            last_abs = int'(magnitude);
            last_rice = rice;
            first_remaining = 0;
          end
          sig_count++;
        end
      end
    end
    return cost;
  endfunction

  // CU-level syntax of an estimate syntax record
  function automatic longint syntax_cost(ref context_state_t states[NumContexts],
                                         input est_syntax_record_t record);
    longint cost;
    int bypass;
    cost   = 0;
    bypass = 0;
    if (record.has_split_cu) begin
      cost += ctx_cost(
          states,
          CtxSplitCu +
                           ((record.left_available && record.left_depth > record.cqt_depth) ? 1 : 0) +
                           ((record.above_available && record.above_depth > record.cqt_depth) ? 1 : 0),
          record.split_cu_flag
      );
    end
    if (record.has_transquant_bypass) begin
      cost += ctx_cost(states, CtxTransquantBypass, record.transquant_bypass);
    end
    if (record.has_cu_skip) begin
      cost += ctx_cost(
          states,
          CtxCuSkip + ((record.left_available && record.left_skip) ? 1 : 0) +
                           ((record.above_available && record.above_skip) ? 1 : 0),
          record.cu_skip
      );
    end
    if (record.has_pred_mode) cost += ctx_cost(states, CtxPredMode, record.pred_mode_intra);

    // part_mode bin strings of clause 9.3.3.7
    if (record.has_part_mode) begin
      string bin_string;
      bit min_size;
      min_size   = record.log2_cb_size == record.log2_min_cb_size;
      bin_string = "";
      if (record.pred_mode_intra) begin
        if (min_size) bin_string = record.part_mode == Part2Nx2N ? "1" : "0";
      end else if (!min_size && !record.amp_enabled) begin
        case (record.part_mode)
          Part2Nx2N: bin_string = "1";
          Part2NxN:  bin_string = "01";
          default:   bin_string = "00";
        endcase
      end else if (!min_size) begin
        case (record.part_mode)
          Part2Nx2N: bin_string = "1";
          Part2NxN:  bin_string = "011";
          PartNx2N:  bin_string = "001";
          Part2NxnU: bin_string = "0100";
          Part2NxnD: bin_string = "0101";
          PartnLx2N: bin_string = "0000";
          default:   bin_string = "0001";
        endcase
      end else if (record.log2_cb_size == 3) begin
        case (record.part_mode)
          Part2Nx2N: bin_string = "1";
          Part2NxN:  bin_string = "01";
          default:   bin_string = "00";
        endcase
      end else begin
        case (record.part_mode)
          Part2Nx2N: bin_string = "1";
          Part2NxN:  bin_string = "01";
          PartNx2N:  bin_string = "001";
          default:   bin_string = "000";
        endcase
      end
      for (int bin = 0; bin < bin_string.len(); bin++) begin
        int value;
        value = bin_string[bin] == "1" ? 1 : 0;
        if (bin < 2) cost += ctx_cost(states, CtxPartMode + bin, value);
        else if (bin == 2) cost += ctx_cost(states, CtxPartMode + (min_size ? 2 : 3), value);
        else bypass++;
      end
    end

    for (int index = 0; index < 4; index++) begin
      if (index < int'(record.intra_pus)) begin
        cost += ctx_cost(states, CtxPrevIntraLuma, record.prev_intra_luma_pred_flag[index]);
        if (record.prev_intra_luma_pred_flag[index]) bypass += record.mpm_idx[index] == 0 ? 1 : 2;
        else bypass += 5;
      end
    end
    if (record.has_intra_chroma) begin
      cost += ctx_cost(states, CtxIntraChroma, record.intra_chroma_pred_mode == 4 ? 0 : 1);
      if (record.intra_chroma_pred_mode != 4) bypass += 2;
    end

    for (int index = 0; index < 2; index++) begin
      est_pu_t pu;
      pu = record.pu[index];
      if (pu.has_merge_flag) cost += ctx_cost(states, CtxMergeFlag, pu.merge_flag);
      if (pu.has_merge_idx && record.max_num_merge_cand > 1) begin
        int maximum;
        maximum = record.max_num_merge_cand - 1;
        for (int bin = 0; bin < maximum && bin <= int'(pu.merge_idx); bin++) begin
          if (bin == 0) cost += ctx_cost(states, CtxMergeIdx, pu.merge_idx > 0);
          else bypass++;
        end
      end
      if (pu.has_inter_pred_idc) begin
        if (pu.small_pu) begin
          cost += ctx_cost(states, CtxInterPredIdc + 4, pu.inter_pred_idc == PredL1);
        end else begin
          cost += ctx_cost(states, CtxInterPredIdc + record.cqt_depth, pu.inter_pred_idc == PredBi);
          if (pu.inter_pred_idc != PredBi) begin
            cost += ctx_cost(states, CtxInterPredIdc + 4, pu.inter_pred_idc == PredL1);
          end
        end
      end
      for (int list = 0; list < 2; list++) begin
        int maximum;
        int value;
        maximum = (list == 0 ? record.num_ref_idx_l0_active : record.num_ref_idx_l1_active) - 1;
        value   = list == 0 ? pu.ref_idx_l0 : pu.ref_idx_l1;
        if ((list == 0 ? pu.has_ref_idx_l0 : pu.has_ref_idx_l1) && maximum > 0) begin
          for (int bin = 0; bin < maximum && bin <= value; bin++) begin
            int bit_value;
            bit_value = bin < value ? 1 : 0;
            if (bin < 2) cost += ctx_cost(states, CtxRefIdx + bin, bit_value);
            else bypass++;
          end
        end
      end
      for (int list = 0; list < 2; list++) begin
        if (list == 0 ? pu.has_mvd_l0 : pu.has_mvd_l1) begin
          int magnitude[2];
          magnitude[0] = list == 0 ? int'(pu.mvd_l0_x) : int'(pu.mvd_l1_x);
          magnitude[1] = list == 0 ? int'(pu.mvd_l0_y) : int'(pu.mvd_l1_y);
          for (int component = 0; component < 2; component++) begin
            if (magnitude[component] < 0) magnitude[component] = -magnitude[component];
            cost += ctx_cost(states, CtxMvdGreater0, magnitude[component] > 0);
          end
          for (int component = 0; component < 2; component++) begin
            if (magnitude[component] > 0) begin
              cost += ctx_cost(states, CtxMvdGreater1, magnitude[component] > 1);
            end
          end
          for (int component = 0; component < 2; component++) begin
            if (magnitude[component] > 1) bypass += exp_golomb_bins(magnitude[component] - 2, 1);
            if (magnitude[component] > 0) bypass++;
          end
        end
      end
      if (pu.has_mvp_l0) cost += ctx_cost(states, CtxMvpFlag, pu.mvp_l0_flag);
      if (pu.has_mvp_l1) cost += ctx_cost(states, CtxMvpFlag, pu.mvp_l1_flag);
    end

    if (record.has_pcm_flag && record.pcm_flag) cost += TerminateOneCost;
    if (record.has_rqt_root_cbf) cost += ctx_cost(states, CtxRqtRootCbf, record.rqt_root_cbf);
    if (record.has_split_transform) begin
      cost += ctx_cost(states, CtxSplitTransform + 5 - record.log2_trafo_size,
                       record.split_transform_flag);
    end
    if (record.has_cbf_luma) begin
      cost += ctx_cost(states, CtxCbfLuma + (record.trafo_depth == 0 ? 1 : 0), record.cbf_luma);
    end
    if (record.has_cbf_cb)
      cost += ctx_cost(states, CtxCbfChroma + record.trafo_depth, record.cbf_cb);
    if (record.has_cbf_cr)
      cost += ctx_cost(states, CtxCbfChroma + record.trafo_depth, record.cbf_cr);
    if (record.has_cu_qp_delta) begin
      int magnitude;
      magnitude = int'(record.cu_qp_delta);
      if (magnitude < 0) magnitude = -magnitude;
      for (int bin = 0; bin < 5 && bin <= magnitude; bin++) begin
        cost += ctx_cost(states, CtxCuQpDelta + (bin == 0 ? 0 : 1), bin < magnitude);
      end
      if (magnitude >= 5) bypass += exp_golomb_bins(magnitude - 5, 0);
      if (magnitude > 0) bypass++;
    end
    return cost + longint'(bypass) * BypassCost;
  endfunction

  // malformed requests, as the interface specification lists them
  function automatic bit select_bad(table_select_t select);
    return select.init && (select.init_type == 3 || select.qp < -12 || select.qp > 51);
  endfunction

  function automatic bit syntax_bad(est_syntax_record_t record);
    bit bad;
    bit min_size;
    bad = select_bad(record.table_select);
    min_size = record.log2_cb_size == record.log2_min_cb_size;
    if (record.has_part_mode) begin
      if (record.log2_min_cb_size < 3 || record.log2_cb_size > 6 ||
          record.log2_cb_size < record.log2_min_cb_size) begin
        bad = 1;
      end else if (record.pred_mode_intra) begin
        if (min_size && record.part_mode != Part2Nx2N && record.part_mode != PartNxN) bad = 1;
      end else begin
        if (record.part_mode == PartNxN && (!min_size || record.log2_cb_size == 3)) bad = 1;
        if (record.part_mode >= Part2NxnU && (!record.amp_enabled || min_size)) bad = 1;
      end
    end
    if (record.intra_pus != 0 && record.intra_pus != 1 && record.intra_pus != 4) bad = 1;
    for (int index = 0; index < 4; index++) begin
      if (index < int'(record.intra_pus) && record.prev_intra_luma_pred_flag[index] &&
          record.mpm_idx[index] == 3) begin
        bad = 1;
      end
    end
    if (record.has_intra_chroma && record.intra_chroma_pred_mode > 4) bad = 1;
    for (int index = 0; index < 2; index++) begin
      est_pu_t pu;
      pu = record.pu[index];
      if (pu.has_merge_idx && (record.max_num_merge_cand < 1 || record.max_num_merge_cand > 5 ||
                               pu.merge_idx >= record.max_num_merge_cand)) begin
        bad = 1;
      end
      if (pu.has_inter_pred_idc && (pu.inter_pred_idc == 3 ||
                                    (pu.small_pu && pu.inter_pred_idc == PredBi))) begin
        bad = 1;
      end
      if (pu.has_ref_idx_l0 && pu.ref_idx_l0 >= record.num_ref_idx_l0_active) bad = 1;
      if (pu.has_ref_idx_l1 && pu.ref_idx_l1 >= record.num_ref_idx_l1_active) bad = 1;
    end
    if (record.has_split_transform && (record.log2_trafo_size < 3 || record.log2_trafo_size > 5)) begin
      bad = 1;
    end
    if ((record.has_cbf_cb || record.has_cbf_cr) && record.trafo_depth > 3) bad = 1;
    return bad;
  endfunction

  // request stream model
  expected_t expected[$];
  logic [RecordWidth-1:0] send_queue[$];
  bit request_open;
  bit dropping;
  block_header_t open_header;
  logic [TagWidth-1:0] open_tag;
  int open_version;
  int open_previous_pos;
  context_state_t open_states[NumContexts];
  int open_coefficient[32][32];
  bit snapshot_waiting;
  context_state_t snapshot_states[NumContexts];
  int snapshot_taken_cycle;
  int cycle;

  function automatic void push_error(logic [TagWidth-1:0] tag);
    expected_t result;
    result.tag = tag;
    result.bits = 0;
    result.version = 0;
    result.error = 1;
    expected.push_back(result);
  endfunction

  function automatic void push_cost(logic [TagWidth-1:0] tag, longint bits, int version);
    expected_t result;
    result.tag = tag;
    result.bits = bits;
    result.version = version;
    result.error = 0;
    expected.push_back(result);
  endfunction

  function automatic bit group_rules_bad(est_group_record_t group, block_header_t header, bit first,
                                         int previous_pos);
    int log2_blocks;
    bit nonzero;
    int position;
    log2_blocks = header.log2_size - 2;
    if (group.xs >= (1 << log2_blocks) || group.ys >= (1 << log2_blocks)) return 1;
    nonzero  = group.level != '0;
    position = subblock_position(log2_blocks, header.scan, group.xs, group.ys);
    if (first) return !nonzero;
    if (position >= previous_pos) return 1;
    return !nonzero && (group.xs != 0 || group.ys != 0);
  endfunction

  function automatic void take_levels(est_group_record_t group);
    for (int index = 0; index < 16; index++) begin
      open_coefficient[group.xs*4+index%4][group.ys*4+index/4] = int'($signed(group.level[index]));
    end
  endfunction

  function automatic void model_accept(logic [RecordWidth-1:0] data);
    est_group_record_t group;
    est_syntax_record_t syntax;
    logic [3:0] kind;
    bit start;
    table_select_t select;
    group  = est_group_record_t'(data[$bits(est_group_record_t)-1:0]);
    syntax = est_syntax_record_t'(data[$bits(est_syntax_record_t)-1:0]);
    kind   = data[3:0];
    start  = kind == KindEstSyntax || (kind == KindEstGroup && group.first);

    if (request_open) begin
      if (start) begin
        push_error(open_tag);
        request_open = 0;
        dropping = 0;
      end else if (kind == KindEstGroup) begin
        if (group_rules_bad(group, open_header, 0, open_previous_pos)) begin
          push_error(open_tag);
          request_open = 0;
          dropping = 1;
        end else begin
          take_levels(group);
          open_previous_pos =
              subblock_position(open_header.log2_size - 2, open_header.scan, group.xs, group.ys);
          if (group.xs == 0 && group.ys == 0) begin
            push_cost(open_tag, residual_cost(open_states, open_header, open_coefficient),
                      open_version);
            request_open = 0;
          end
        end
        return;
      end else begin
        push_error(open_tag);
        request_open = 0;
        dropping = 1;
        return;
      end
    end

    if (!start) begin
      if (!dropping) push_error(data[11:4]);
      dropping = 1;
      return;
    end

    // table loads in front of the request
    if (snapshot_waiting) begin
      model_states = snapshot_states;
      model_version++;
      snapshot_waiting = 0;
      snapshot_taken_cycle = cycle;
    end
    select = kind == KindEstSyntax ? syntax.table_select : group.table_select;
    if (select.init && !select_bad(select)) begin
      init_model_table(select.init_type, int'(select.qp));
      model_version++;
    end

    dropping = 0;
    if (kind == KindEstSyntax) begin
      if (syntax_bad(syntax)) begin
        push_error(syntax.tag);
        dropping = 1;
      end else begin
        push_cost(syntax.tag, syntax_cost(model_states, syntax), model_version);
      end
      return;
    end

    open_header.log2_size = group.header.log2_trafo_size;
    open_header.c_idx = group.header.c_idx;
    open_header.scan = group.header.scan_idx;
    open_header.transquant_bypass = group.header.transquant_bypass;
    open_header.sign_hiding = group.header.sign_data_hiding;
    open_header.skip_enabled = group.header.transform_skip_enabled;
    open_header.skip_flag = group.header.transform_skip_flag;
    if (open_header.log2_size < 2 || open_header.log2_size > 5 || open_header.c_idx == 3 ||
        open_header.scan == 3 || select_bad(
            group.table_select
        ) || group_rules_bad(
            group, open_header, 1, 0
        )) begin
      push_error(group.tag);
      dropping = 1;
      return;
    end
    for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) open_coefficient[x][y] = 0;
    take_levels(group);
    open_tag = group.tag;
    open_version = model_version;
    open_states = model_states;
    open_previous_pos =
        subblock_position(open_header.log2_size - 2, open_header.scan, group.xs, group.ys);
    if (group.xs == 0 && group.ys == 0) begin
      push_cost(open_tag, residual_cost(open_states, open_header, open_coefficient), open_version);
    end else begin
      request_open = 1;
    end
  endfunction

  // request generation
  int error_percent;
  int init_percent;
  logic [TagWidth-1:0] next_tag;

  function automatic int random_level(int large_percent);
    int magnitude;
    int pick;
    pick = $urandom_range(99);
    if (pick < large_percent) magnitude = $urandom_range(32767, 1);
    else if (pick < 50) magnitude = $urandom_range(40, 1);
    else magnitude = $urandom_range(3, 1);
    if ($urandom_range(199) == 0) return -32768;
    return $urandom_range(1) ? -magnitude : magnitude;
  endfunction

  function automatic table_select_t random_select();
    table_select_t select;
    select.init = $urandom_range(99) < init_percent;
    select.init_type = 2'($urandom_range(2));
    select.qp = 7'($signed($urandom_range(63)) - 12);
    if ($urandom_range(3) == 0) select.qp = $urandom_range(1) ? 7'sd51 : -7'sd12;
    if ($urandom_range(99) < error_percent) begin
      select.init = 1;
      if ($urandom_range(1)) select.init_type = 2'd3;
      else select.qp = 7'sd60;
    end
    return select;
  endfunction

  // one residual request, its groups in coding order
  function automatic void make_residual(int log2_size, int density, bit dense_groups);
    est_group_record_t records[$];
    int coefficient[32][32];
    int log2_blocks;
    int scan;
    int c_idx;
    int last_i;
    residual_header_t header;
    table_select_t select;
    int side;
    int large_percent;

    side = 1 << log2_size;
    log2_blocks = log2_size - 2;
    c_idx = log2_size == 5 ? 0 : $urandom_range(2);
    scan = log2_size <= 3 || $urandom_range(9) == 0 ? $urandom_range(2) : 0;
    large_percent = $urandom_range(3) == 0 ? 20 : 1;
    for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) coefficient[x][y] = 0;
    for (int y = 0; y < side; y++) begin
      for (int x = 0; x < side; x++) begin
        if (dense_groups || $urandom_range(99) < density)
          coefficient[x][y] = random_level(large_percent);
      end
    end
    if (!dense_groups && $urandom_range(3) == 0) begin
      // sparse block with far-apart groups
      for (int y = 0; y < side; y++) for (int x = 0; x < side; x++) coefficient[x][y] = 0;
      for (int count = $urandom_range(6, 1); count > 0; count--) begin
        coefficient[$urandom_range(side-1)][$urandom_range(side-1)] = random_level(large_percent);
      end
    end
    if (coefficient[0][0] == 0 && $urandom_range(1)) coefficient[0][0] = random_level(1);
    coefficient[$urandom_range(side-1)][$urandom_range(side-1)] = random_level(large_percent);

    header.log2_trafo_size = 3'(log2_size);
    header.c_idx = 2'(c_idx);
    header.scan_idx = 2'(scan);
    header.transquant_bypass = $urandom_range(7) == 0;
    header.sign_data_hiding = $urandom_range(1);
    header.transform_skip_enabled = $urandom_range(1);
    header.transform_skip_flag = $urandom_range(1);
    select = random_select();

    last_i = -1;
    for (int i = (1 << (2 * log2_blocks)) - 1; i >= 0; i--) begin
      int xs;
      int ys;
      bit any;
      xs  = scan_order[log2_blocks][scan][i].x;
      ys  = scan_order[log2_blocks][scan][i].y;
      any = 0;
      for (int index = 0; index < 16; index++) begin
        if (coefficient[xs*4+index%4][ys*4+index/4] != 0) any = 1;
      end
      if (any && last_i < 0) last_i = i;
      if (last_i >= 0 && (any || i == 0)) begin
        est_group_record_t record;
        record = '0;
        record.kind = KindEstGroup;
        record.tag = next_tag;
        record.first = records.size() == 0;
        record.header = header;
        record.table_select = select;
        record.xs = 3'(xs);
        record.ys = 3'(ys);
        for (int index = 0; index < 16; index++) begin
          record.level[index] = 16'(coefficient[xs*4+index%4][ys*4+index/4]);
        end
        records.push_back(record);
      end
    end

    // malformed variants
    if ($urandom_range(99) < error_percent) begin
      case ($urandom_range(
          5
      ))
        0: records[0].first = 0;
        1: if (records.size() > 1) records.delete(records.size() - 1);
        2:
        if (records.size() > 2) begin
          est_group_record_t moved;
          moved = records[1];
          records[1] = records[2];
          records[2] = moved;
        end
        3: if (records.size() > 2) records[1].level = '0;
        4: records[0].header.c_idx = 2'd3;
        default: records[records.size()-1].xs = 3'd7;
      endcase
    end
    foreach (records[index]) send_queue.push_back(RecordWidth'(records[index]));
    next_tag++;
  endfunction

  function automatic void make_syntax();
    est_syntax_record_t record;
    logic [RecordWidth-1:0] word;
    word = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    record = est_syntax_record_t'(word[$bits(est_syntax_record_t)-1:0]);
    record.kind = KindEstSyntax;
    record.tag = next_tag;
    record.table_select = random_select();
    record.log2_min_cb_size = 3'($urandom_range(6, 3));
    record.log2_cb_size = 3'($urandom_range(6, record.log2_min_cb_size));
    record.max_num_merge_cand = 3'($urandom_range(5, 1));
    record.num_ref_idx_l0_active = 4'($urandom_range(15, 1));
    record.num_ref_idx_l1_active = 4'($urandom_range(15, 1));
    case ($urandom_range(
        2
    ))
      0: record.intra_pus = 3'd0;
      1: record.intra_pus = 3'd1;
      default: record.intra_pus = 3'd4;
    endcase
    for (int index = 0; index < 4; index++) begin
      record.mpm_idx[index] = 2'($urandom_range(2));
    end
    record.intra_chroma_pred_mode = 3'($urandom_range(4));
    if (record.pred_mode_intra) begin
      record.part_mode = $urandom_range(1) ? PartNxN : Part2Nx2N;
    end else begin
      do
      record.part_mode = part_mode_e'($urandom_range(7));
      while ((record.part_mode == PartNxN &&
              (record.log2_cb_size != record.log2_min_cb_size || record.log2_cb_size == 3)) ||
             (record.part_mode >= Part2NxnU &&
              (!record.amp_enabled || record.log2_cb_size == record.log2_min_cb_size)));
    end
    for (int index = 0; index < 2; index++) begin
      record.pu[index].merge_idx = 3'($urandom_range(record.max_num_merge_cand - 1));
      record.pu[index].inter_pred_idc =
          inter_pred_e'($urandom_range(record.pu[index].small_pu ? 1 : 2));
      record.pu[index].ref_idx_l0 = 4'($urandom_range(record.num_ref_idx_l0_active - 1));
      record.pu[index].ref_idx_l1 = 4'($urandom_range(record.num_ref_idx_l1_active - 1));
      if ($urandom_range(3) == 0) begin
        record.pu[index].mvd_l0_x = 16'($signed($urandom_range(8)) - 4);
        record.pu[index].mvd_l1_y = 16'($signed($urandom_range(8)) - 4);
      end
    end
    record.log2_trafo_size = 3'($urandom_range(5, 3));
    record.trafo_depth = 3'($urandom_range(3));
    if ($urandom_range(99) < error_percent) begin
      case ($urandom_range(
          3
      ))
        0: record.intra_pus = 3'd2;
        1: begin
          record.has_intra_chroma = 1;
          record.intra_chroma_pred_mode = 3'd6;
        end
        2: begin
          record.pu[0].has_ref_idx_l0 = 1;
          record.pu[0].ref_idx_l0 = record.num_ref_idx_l0_active;
        end
        default: begin
          record.has_cbf_cb  = 1;
          record.trafo_depth = 3'd4;
        end
      endcase
    end
    send_queue.push_back(RecordWidth'(record));
    next_tag++;
  endfunction

  function automatic void make_junk();
    logic [RecordWidth-1:0] word;
    word = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    case ($urandom_range(
        2
    ))
      0: word[3:0] = 4'd0;
      1: word[3:0] = 4'd5;
      default: word[3:0] = 4'd15;
    endcase
    send_queue.push_back(word);
  endfunction

  // a group record without first, which cannot start a request
  function automatic void make_stray_group();
    logic [RecordWidth-1:0] word;
    est_group_record_t group;
    word = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    group = est_group_record_t'(word[$bits(est_group_record_t)-1:0]);
    group.kind = KindEstGroup;
    group.first = 1'b0;
    word[$bits(est_group_record_t)-1:0] = group;
    send_queue.push_back(word);
  endfunction

  // checks at the result port
  int errors;
  int results_seen;
  int error_results;
  bit in_reset;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (est_req_ready || est_res_valid) begin
        $display("FAIL cycle %0d: ready or valid in reset", cycle);
        errors++;
      end
    end else if (est_res_valid && est_res_ready) begin
      if (expected.size() == 0) begin
        $display("FAIL cycle %0d: result tag %0d with none expected", cycle, est_res_tag);
        errors++;
      end else begin
        expected_t want;
        want = expected.pop_front();
        if (want.tag != est_res_tag || want.error != est_res_error ||
            (!want.error && (want.bits != longint'(est_res_bits) ||
                             want.version % 256 != int'(est_res_version))) ||
            (want.error && est_res_bits != '0)) begin
          $display("FAIL cycle %0d: expected tag %0d error %0d bits %0d version %0d", cycle,
                   want.tag, want.error, want.bits, want.version % 256);
          $display("  seen tag %0d error %0d bits %0d version %0d", est_res_tag, est_res_error,
                   est_res_bits, est_res_version);
          errors++;
        end
        results_seen++;
        if (want.error) error_results++;
      end
    end
  end

  // Watchdog. A run that stalls with work outstanding, or that keeps failing, is ended here,
  // because the loops that pace the requests wait without a limit.
  int quiet;

  always @(posedge clk) begin
    if (in_reset || est_req_valid && est_req_ready || est_res_valid && est_res_ready ||
        send_queue.size() == 0 && !est_req_valid && expected.size() == 0) begin
      quiet <= 0;
    end else begin
      quiet <= quiet + 1;
    end
    if (quiet >= Timeout || errors >= 1000) begin
      $error("FAIL cycle %0d: %0d errors, %0d cycles without progress", cycle, errors, quiet);
      $finish;
    end
  end

  // request driver and model
  int gap_percent;
  int ready_percent;
  int accepted;
  int last_snapshot_cycle;
  bit snapshot_enable;
  int first_take_cycle;
  int last_take_cycle;
  int snapshots_sent;

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (est_req_valid && est_req_ready) begin
        model_accept(est_req_data);
        accepted++;
        if (first_take_cycle < 0) first_take_cycle = cycle;
        last_take_cycle = cycle;
      end
      if (snapshot_valid) begin
        for (int index = 0; index < NumContexts; index++) begin
          snapshot_states[index] = context_state_t'(snapshot_table[index]);
        end
        snapshot_waiting = 1;
      end

      if (!est_req_valid || est_req_ready) begin
        if (send_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
          est_req_valid <= 1'b1;
          est_req_data  <= send_queue.pop_front();
        end else begin
          est_req_valid <= 1'b0;
        end
      end
      est_res_ready  <= $urandom_range(99) < ready_percent;

      // a snapshot now and then, once the previous one has been taken
      snapshot_valid <= 1'b0;
      if (snapshot_enable && !snapshot_waiting && cycle - last_snapshot_cycle > SnapshotSpacing &&
          cycle - snapshot_taken_cycle > SnapshotSettle && $urandom_range(
              19
          ) == 0) begin
        context_table_t states;
        for (int index = 0; index < NumContexts; index++) begin
          states[index] = StateWidth'({$urandom_range(1), 6'($urandom_range(62))});
        end
        snapshot_table <= states;
        snapshot_valid <= 1'b1;
        snapshots_sent++;
        last_snapshot_cycle <= cycle;
      end
    end
  end

  task automatic reset_model();
    expected.delete();
    send_queue.delete();
    request_open = 0;
    dropping = 0;
    snapshot_waiting = 0;
    model_version = 0;
    init_model_table(0, 26);
  endtask

  task automatic apply_reset(int cycles);
    in_reset = 1;
    rst_n <= 1'b0;
    est_req_valid <= 1'b0;
    snapshot_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    reset_model();
    #0.5 rst_n <= 1'b1;
    in_reset = 0;
  endtask

  task automatic wait_drain();
    int waited;
    waited = 0;
    while ((send_queue.size() != 0 || est_req_valid || expected.size() != 0) && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= Timeout) begin
      $display("FAIL cycle %0d: %0d results still expected", cycle, expected.size());
      errors++;
    end
  endtask

  // stream of one TU size with every result taken at once, for the group rate
  task automatic measure(int log2_size, int requests);
    int  records_before;
    real rate;
    error_percent = 0;
    init_percent = 0;
    gap_percent = 0;
    ready_percent = 100;
    snapshot_enable = 0;
    for (int index = 0; index < requests; index++) make_residual(log2_size, 60, 1);
    records_before   = accepted;
    first_take_cycle = -1;
    wait_drain();
    rate = real'(accepted - records_before) / real'(last_take_cycle - first_take_cycle + 1);
    $display("throughput %0dx%0d: %0d records in %0d cycles, %0.3f records a cycle",
             1 << log2_size, 1 << log2_size, accepted - records_before,
             last_take_cycle - first_take_cycle + 1, rate);
    if (rate < 1.0) begin
      $display("FAIL %0dx%0d below one record a cycle", 1 << log2_size, 1 << log2_size);
      errors++;
    end
  endtask

  string mode;
  int requests;
  int reset_after;

  initial begin
    // The reset falls at time zero, before the first clock edge, so the asynchronous reset
    // acts as at power-up and the first cycle in reset is checked like the others.
    rst_n = 1'b0;
    build_scans();
    errors = 0;
    cycle = 0;
    quiet = 0;
    accepted = 0;
    next_tag = '0;
    last_snapshot_cycle = 0;
    snapshots_sent = 0;
    snapshot_taken_cycle = 0;
    first_take_cycle = -1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("requests=%d", requests)) requests = 400;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    reset_model();
    in_reset = 1;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    in_reset = 0;

    if (mode == "throughput") begin
      measure(2, 400);
      measure(3, 150);
      measure(4, 40);
      measure(5, 12);
    end else if (mode == "reset_malformed") begin
      // a malformed first record after each reset, then a request
      error_percent = 0;
      init_percent = 0;
      gap_percent = 0;
      ready_percent = 100;
      snapshot_enable = 0;
      for (int index = 0; index < requests; index++) begin
        apply_reset(2);
        if (index % 2 == 0) make_junk();
        else make_stray_group();
        if (index % 3 == 0) make_junk();
        make_syntax();

        // up to the first error, and the watchdog ends a stall
        while ((send_queue.size() != 0 || est_req_valid || expected.size() != 0) && errors == 0) begin
          @(posedge clk);
        end
        if (errors != 0) break;
      end
    end else begin
      error_percent = 6;
      init_percent = 8;
      gap_percent = 20;
      ready_percent = 70;
      snapshot_enable = 1;
      for (int index = 0; index < requests; index++) begin
        while (send_queue.size() > 40) @(posedge clk);
        case ($urandom_range(
            9
        ))
          0, 1, 2: make_residual(2, 40, 0);
          3, 4: make_residual(3, 30, 0);
          5: make_residual(4, 15, 0);
          6: make_residual(5, 6, 0);
          7:
          if ($urandom_range(15) == 0) make_junk();
          else make_syntax();
          default: make_syntax();
        endcase
        if (reset_after != 0 && index == reset_after) begin
          repeat ($urandom_range(30)) @(posedge clk);
          apply_reset(4);
        end
        if (index % 97 == 50) begin
          estimator_enable <= 1'b0;
          repeat ($urandom_range(20, 5)) @(posedge clk);
          estimator_enable <= 1'b1;
        end
      end
      wait_drain();
    end

    repeat (30) @(posedge clk);
    if (!estimate_idle) begin
      $display("FAIL: not idle after the last result");
      errors++;
    end
    $display("%0d records, %0d results (%0d errors), %0d snapshots, table version %0d, %0d cycles",
             accepted, results_seen, error_results, snapshots_sent, model_version, cycle);
    if (errors == 0) $display("PASS cabac_estimate_%s", mode);
    else $error("FAIL cabac_estimate_%s: %0d errors", mode, errors);
    $finish;
  end

endmodule
