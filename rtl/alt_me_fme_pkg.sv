package alt_me_fme_pkg;

  import alt_me_pkg::*;

  // fractional offsets fx and fy run from -3 to 3 quarter samples
  localparam int unsigned FracSteps = 7;
  localparam int unsigned FracPositions = FracSteps * FracSteps;
  localparam int unsigned FracWidth = 3;
  localparam int unsigned FilterTaps = 8;
  localparam int unsigned FracKinds = 3;
  localparam int unsigned HorzWidth = 16;
  localparam int unsigned MaxPhases = 2;

  typedef logic signed [FracWidth-1:0] frac_t;

  // weights of one vertical pass, f3 is f1 over reversed taps
  typedef enum logic [1:0] {
    VertQuarter = 2'd0,
    VertHalf    = 2'd1,
    VertCopy    = 2'd2
  } vert_mode_e;

  typedef struct packed {
    logic lower;
    logic reversed;
    logic [MaxPhases-1:0] phase_valid;
    vert_mode_e [MaxPhases-1:0] phase_mode;
    frac_t [MaxPhases-1:0] phase_fy;
  } me_fme_pass_t;

  // row header from the interpolator to the cost unit, one cycle ahead of its samples
  typedef struct packed {
    logic parity;
    logic last_pass;
    logic [5:0] row;
    logic [MaxPhases-1:0] phase_valid;
    frac_t [MaxPhases-1:0] phase_fy;
  } me_fme_row_t;

  // the 8x8 refinement filters two vertical fractions in each pass
  function automatic int unsigned fme_phases(input int unsigned n);
    return n == 8 ? 2 : 1;
  endfunction

  function automatic int unsigned fme_passes(input int unsigned n);
    return n == 8 ? 4 : 7;
  endfunction

  // passes of a cost unit built with fewer lanes than steps, each pass sent once a group
  function automatic int unsigned fme_lane_groups(input int unsigned lanes);
    return (FracSteps + lanes - 1) / lanes;
  endfunction

  // Banks of the intermediate buffer. The vertical pass keeps its eight taps in a window that
  // takes one new row a cycle, so a bank count below eight costs 8 / banks - 1 fill cycles a
  // pass and lets the larger sizes use fewer, deeper memory macros.
  function automatic int unsigned fme_buffer_banks(input int unsigned n);
    case (n)
      8: return 8;
      16, 32: return 2;
      default: return 1;
    endcase
  endfunction

  // distortion of a pu, at most (n / 8)^2 SATD blocks of 130,944 or n^2 SAD terms of 1,023
  function automatic int unsigned fme_dist_width(input int unsigned n);
    return 2 * $clog2(n) + 11;
  endfunction

  function automatic int unsigned fme_budget(input int unsigned n);
    case (n)
      8: return 84;
      16: return 190;
      32: return 320;
      default: return 560;
    endcase
  endfunction

  function automatic me_fme_pass_t fme_single(input logic lower, input logic reversed,
                                              input vert_mode_e mode, input frac_t fy);
    me_fme_pass_t pass;
    pass = '0;
    pass.lower = lower;
    pass.reversed = reversed;
    pass.phase_valid[0] = 1'b1;
    pass.phase_mode[0] = mode;
    pass.phase_fy[0] = fy;
    return pass;
  endfunction

  // both phases of a pass share its window, so they need the same lower and reversed
  function automatic me_fme_pass_t fme_pass(input int unsigned n, input int unsigned index);
    me_fme_pass_t pass;
    if (n == 8) begin
      case (index)
        0: pass = fme_single(1'b0, 1'b0, VertQuarter, -3'sd3);
        1: pass = fme_single(1'b1, 1'b0, VertQuarter, 3'sd1);
        2: pass = fme_single(1'b1, 1'b1, VertQuarter, 3'sd3);
        default: pass = fme_single(1'b0, 1'b1, VertQuarter, -3'sd1);
      endcase
      if (index < 3) pass.phase_valid[1] = 1'b1;
      case (index)
        0: begin
          pass.phase_mode[1] = VertHalf;
          pass.phase_fy[1]   = -3'sd2;
        end
        1: begin
          pass.phase_mode[1] = VertHalf;
          pass.phase_fy[1]   = 3'sd2;
        end
        2: begin
          pass.phase_mode[1] = VertCopy;
          pass.phase_fy[1]   = 3'sd0;
        end
        default: ;
      endcase
    end else begin
      case (index)
        0: pass = fme_single(1'b0, 1'b0, VertQuarter, -3'sd3);
        1: pass = fme_single(1'b0, 1'b0, VertHalf, -3'sd2);
        2: pass = fme_single(1'b0, 1'b1, VertQuarter, -3'sd1);
        3: pass = fme_single(1'b0, 1'b0, VertCopy, 3'sd0);
        4: pass = fme_single(1'b1, 1'b0, VertQuarter, 3'sd1);
        5: pass = fme_single(1'b1, 1'b0, VertHalf, 3'sd2);
        default: pass = fme_single(1'b1, 1'b1, VertQuarter, 3'sd3);
      endcase
    end
    return pass;
  endfunction

endpackage
