package alt_me_tz_pkg;

  import alt_me_pkg::*;

  // search geometry
  localparam int unsigned ExpansionWidth = 3;
  localparam int unsigned LastExpansion = 4;
  localparam int unsigned MissLimit = 3;
  localparam int unsigned PointWidth = 4;
  localparam int unsigned ChargeWidth = 5;
  localparam int unsigned RowOffsetWidth = 6;
  localparam int unsigned NormWidth = 8;
  localparam int unsigned RateWidth = 15;
  localparam int unsigned WideMvWidth = IntMvWidth + 1;
  localparam int unsigned ColumnSumWidth = WinColumnWidth + 1;

  localparam logic [IntMvWidth-1:0] MvBias = IntMvWidth'(1 << (IntMvWidth - 1));

  // window rows an 8x8 quadrant engine reaches, from its candidates and refinement block
  localparam int unsigned QuadrantSize = CtuSize / 2;

  function automatic int unsigned quadrant_row_first(input int unsigned quadrant);
    return WinTopMargin - SearchRange - FilterMargin + (quadrant / 2) * QuadrantSize;
  endfunction

  function automatic int unsigned quadrant_row_count();
    return QuadrantSize + 2 * SearchRange + 2 * FilterMargin;
  endfunction

  // banks of one window copy, 8x8 engines read two copies of eight banks
  function automatic int unsigned bank_period(input int unsigned size);
    return size < WinBanks ? WinBanks / 2 : WinBanks;
  endfunction

  // rate terms formed per issue cycle, so that all 16 are ready within a pass
  function automatic int unsigned rate_lanes(input int unsigned size);
    return size < PassCandidates ? PassCandidates / size : 1;
  endfunction

  // candidate as the issue ring and the key formation see it
  typedef struct packed {
    logic valid;
    logic signed [IntMvWidth-1:0] mv_x;
    logic signed [IntMvWidth-1:0] mv_y;
    logic [NormWidth-1:0] norm;
    logic [WinRowWidth-1:0] row;
    logic [RowOffsetWidth-1:0] row_offset;
    logic [WinColumnWidth-1:0] column;
    logic [PointWidth-1:0] delay;
  } tz_cand_t;

  // compare key, a lower value is better
  typedef struct packed {
    logic invalid;
    logic [CostWidth-1:0] cost;
    logic [NormWidth-1:0] norm;
    logic [IntMvWidth-1:0] mv_y_biased;
    logic [IntMvWidth-1:0] mv_x_biased;
  } tz_key_t;

  localparam tz_key_t WorstKey = '1;

  // pu handed from the dispatch to a context
  typedef struct packed {
    logic slot;
    logic [5:0] pu_index;
    logic [2:0] pu_x8;
    logic [2:0] pu_y8;
    logic [WinSlotWidth-1:0] win_base_slot;
    logic [CapWidth-1:0] cap;
    logic nostop;
    logic [LambdaWidth-1:0] lambda;
    logic signed [MvpWidth-1:0] mvp_x;
    logic signed [MvpWidth-1:0] mvp_y;
    logic bitdepth10;
    logic fme_satd;
    logic fme_half_quarter;
  } tz_pu_t;

  // issue ring entry, the valid bit is kept apart
  typedef struct packed {
    logic [WinRowWidth-1:0] row;
    logic [RowOffsetWidth-1:0] row_offset;
    logic [WinColumnWidth-1:0] column;
    logic [PointWidth-1:0] delay;
  } tz_ring_t;

  typedef enum logic [2:0] {
    CtxIdle   = 3'd0,
    CtxStart  = 3'd1,
    CtxCentre = 3'd2,
    CtxReady  = 3'd3,
    CtxBusy   = 3'd4,
    CtxGen    = 3'd5,
    CtxFinish = 3'd6,
    CtxCopy   = 3'd7
  } tz_phase_e;

  typedef enum logic [1:0] {
    IssueIdle = 2'd0,
    IssuePass = 2'd1,
    IssueCopy = 2'd2
  } tz_issue_e;

  localparam int unsigned WrapWidth = ColumnSumWidth + 1;
  localparam logic signed [WrapWidth-1:0] SlotColumns = WrapWidth'(WinSlotColumns);

  // slot column of a sum that is at most one store width out of range
  function automatic logic [WinColumnWidth-1:0] wrap_column(input logic signed [WrapWidth-1:0] sum);
    if (sum < 0) return WinColumnWidth'(sum + SlotColumns);
    if (sum >= SlotColumns) return WinColumnWidth'(sum - SlotColumns);
    return WinColumnWidth'(sum);
  endfunction

  // expansion points as unit steps, scaled per expansion
  function automatic logic signed [3:0] square_unit_x(input logic [2:0] point);
    case (point)
      3'd1, 3'd4, 3'd6: return -4'sd1;
      3'd2, 3'd5, 3'd7: return 4'sd1;
      default: return 4'sd0;
    endcase
  endfunction

  function automatic logic signed [3:0] square_unit_y(input logic [2:0] point);
    case (point)
      3'd0, 3'd4, 3'd5: return -4'sd1;
      3'd3, 3'd6, 3'd7: return 4'sd1;
      default: return 4'sd0;
    endcase
  endfunction

  function automatic logic signed [3:0] diamond_unit_x(input logic [PointWidth-1:0] point);
    case (point)
      4'd1: return -4'sd4;
      4'd2: return 4'sd4;
      4'd4, 4'd6: return -4'sd1;
      4'd5, 4'd7: return 4'sd1;
      4'd8, 4'd10: return -4'sd2;
      4'd9, 4'd11: return 4'sd2;
      4'd12, 4'd14: return -4'sd3;
      4'd13, 4'd15: return 4'sd3;
      default: return 4'sd0;
    endcase
  endfunction

  function automatic logic signed [3:0] diamond_unit_y(input logic [PointWidth-1:0] point);
    case (point)
      4'd0: return -4'sd4;
      4'd3: return 4'sd4;
      4'd4, 4'd5: return -4'sd3;
      4'd6, 4'd7: return 4'sd3;
      4'd8, 4'd9: return -4'sd2;
      4'd10, 4'd11: return 4'sd2;
      4'd12, 4'd13: return -4'sd1;
      4'd14, 4'd15: return 4'sd1;
      default: return 4'sd0;
    endcase
  endfunction

  // E1 rings 1 and 2, E2 rings 4 and 8, E3 to E5 diamonds 16, 32 and 64
  function automatic logic signed [WideMvWidth-1:0] point_offset(
      input logic [ExpansionWidth-1:0] expansion, input logic [PointWidth-1:0] point,
      input logic vertical);
    logic signed [WideMvWidth-1:0] square;
    logic signed [WideMvWidth-1:0] diamond;
    square  = WideMvWidth'(vertical ? square_unit_y(point[2:0]) : square_unit_x(point[2:0]));
    diamond = WideMvWidth'(vertical ? diamond_unit_y(point) : diamond_unit_x(point));
    case (expansion)
      3'd0: return point[3] ? square <<< 1 : square;
      3'd1: return point[3] ? square <<< 3 : square <<< 2;
      3'd2: return diamond <<< 2;
      3'd3: return diamond <<< 3;
      default: return diamond <<< 4;
    endcase
  endfunction

endpackage
