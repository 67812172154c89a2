package alt_me_pkg;

  // samples and words
  localparam int unsigned SampleWidth = 10;
  localparam int unsigned WordSamples = 16;
  localparam int unsigned WordWidth = SampleWidth * WordSamples;
  localparam int unsigned CtuSize = 64;
  localparam int unsigned CtuWords = CtuSize / WordSamples;

  // picture
  localparam int unsigned PicDimWidth = 14;
  localparam int unsigned PicDimMax = 8192;
  localparam int unsigned CtuIndexWidth = 7;
  localparam int unsigned StripeWidth = 11;
  localparam int unsigned PicRowWidth = 15;
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned PitchWidth = 32;

  // axi read master
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;
  localparam int unsigned AxiMaxBurst = 16;
  localparam int unsigned AxiMaxOutstanding = 8;

  // reference window
  localparam int unsigned WinRows = 200;
  localparam int unsigned WinTopMargin = 68;
  localparam int unsigned WinLeftWords = 5;
  localparam int unsigned WinWords = 14;
  localparam int unsigned WinSlots = 18;
  localparam int unsigned WinSlotColumns = WinSlots * WordSamples;
  localparam int unsigned WinLeftMargin = WinLeftWords * WordSamples;
  localparam int unsigned WinRowWidth = 8;
  localparam int unsigned WinSlotWidth = 5;
  localparam int unsigned WinColumnWidth = 9;
  localparam int unsigned WinBanks = 16;
  localparam int unsigned WinReadLatency = 3;
  localparam int unsigned CurReadLatency = 2;

  // search
  localparam int unsigned SearchRange = 64;
  localparam int unsigned FracRange = 256;
  localparam int unsigned FilterMargin = 4;
  localparam int unsigned PassCandidates = 16;
  localparam int unsigned CapWidth = 8;
  localparam int unsigned CapMax = 240;
  localparam int unsigned IntMvWidth = 8;
  localparam int unsigned MvWidth = 10;
  localparam int unsigned MvpWidth = 16;
  localparam int unsigned LambdaWidth = 24;
  localparam int unsigned LambdaFracBits = 16;
  localparam int unsigned DistWidth = 23;
  localparam int unsigned CostWidth = 32;
  localparam int unsigned TagWidth = 16;

  // job queue and results
  localparam int unsigned DescQueueDepth = 8;
  localparam int unsigned PartJobDepth = 4;
  localparam int unsigned ResultWidth = 128;
  localparam int unsigned Engines = 8;

  // size codes, bit i of a size mask is size 8 << i
  typedef enum logic [1:0] {
    Size8  = 2'd0,
    Size16 = 2'd1,
    Size32 = 2'd2,
    Size64 = 2'd3
  } pu_size_e;

  typedef logic [3:0] size_mask_t;

  // mode word as software writes it
  typedef enum logic [1:0] {
    SizeSelExplicit = 2'd0,
    SizeSelC0       = 2'd1,
    SizeSelC6       = 2'd2,
    SizeSelC10      = 2'd3
  } size_sel_e;

  typedef struct packed {
    logic [12:0] reserved;
    logic fme_half_quarter;
    logic fme_satd;
    logic bitdepth10;
    logic [CapWidth-1:0] cap;
    logic [1:0] reserved_sel;
    size_sel_e size_sel;
    size_mask_t sizes;
  } me_mode_reg_t;

  // mode as carried by a ctu
  typedef struct packed {
    logic nostop;
    logic fme_half_quarter;
    logic fme_satd;
    logic bitdepth10;
    logic [CapWidth-1:0] cap;
    size_mask_t sizes;
  } me_mode_t;

  typedef struct packed {
    logic [AddrWidth-1:0]   ref_base;
    logic [AddrWidth-1:0]   cur_base;
    logic [PitchWidth-1:0]  pitch;
    logic [PicDimWidth-1:0] width;
    logic [PicDimWidth-1:0] height;
  } me_picture_t;

  typedef struct packed {
    logic bad;
    logic [TagWidth-1:0] tag;
    logic [CtuIndexWidth-1:0] ctu_x;
    logic [CtuIndexWidth-1:0] ctu_y;
    logic [LambdaWidth-1:0] lambda;
    logic signed [MvpWidth-1:0] mvp_x;
    logic signed [MvpWidth-1:0] mvp_y;
    me_mode_t mode;
    me_picture_t picture;
  } me_desc_t;

  // per-block maps, z-order index within each size
  typedef struct packed {
    logic map64;
    logic [3:0] map32;
    logic [15:0] map16;
    logic [63:0] map8;
  } me_block_map_t;

  // ctu handed to the engine clusters
  typedef struct packed {
    logic slot;
    logic [CtuIndexWidth-1:0] ctu_x;
    logic [CtuIndexWidth-1:0] ctu_y;
    logic [WinSlotWidth-1:0] win_base_slot;
    logic [LambdaWidth-1:0] lambda;
    logic signed [MvpWidth-1:0] mvp_x;
    logic signed [MvpWidth-1:0] mvp_y;
    me_mode_t mode;
    me_block_map_t search;
  } me_ctu_job_t;

  // ctu handed to the partition comparator, in descriptor order
  typedef struct packed {
    logic bad;
    logic read_error;
    logic slot;
    logic [TagWidth-1:0] tag;
    logic [CtuIndexWidth-1:0] ctu_x;
    logic [CtuIndexWidth-1:0] ctu_y;
    size_mask_t sizes;
    me_block_map_t in_picture;
    me_block_map_t search;
  } me_part_job_t;

  // fetch commands, one stripe each
  typedef enum logic {
    FetchWindow  = 1'b0,
    FetchCurrent = 1'b1
  } fetch_kind_e;

  typedef struct packed {
    fetch_kind_e kind;
    logic signed [StripeWidth-1:0] stripe;
    logic [WinSlotWidth-1:0] dest;
    logic signed [PicRowWidth-1:0] row0;
    logic [AddrWidth-1:0] base;
    logic [PitchWidth-1:0] pitch;
    logic [PicDimWidth-1:0] width;
    logic [PicDimWidth-1:0] height;
    logic bitdepth10;
  } me_fetch_cmd_t;

  // store writes, lane 1 goes to the row after lane 0. A fill writes the eight rows from row, a
  // multiple of 8, each with its own sample of lane 0 in every column.
  localparam int unsigned FillRows = 8;

  typedef struct packed {
    logic [WinSlotWidth-1:0] slot;
    logic [WinRowWidth-1:0] row;
    logic fill;
    logic [1:0] lane_valid;
    logic [1:0][WordWidth-1:0] data;
  } me_win_wr_t;

  typedef struct packed {
    logic half;
    logic [1:0] column;
    logic [5:0] row;
    logic [1:0] lane_valid;
    logic [1:0][WordWidth-1:0] data;
  } me_cur_wr_t;

  // store reads
  typedef struct packed {
    logic valid;
    logic [WinRowWidth-1:0] row;
    logic [WinColumnWidth-1:0] column;
  } me_win_rd_t;

  typedef struct packed {
    logic valid;
    logic half;
    logic [5:0] row;
    logic [2:0] column8;
  } me_cur_rd_t;

  // integer winner handed from an engine to its refinement
  typedef struct packed {
    logic slot;
    logic [5:0] pu_index;
    logic [2:0] pu_x8;
    logic [2:0] pu_y8;
    logic signed [IntMvWidth-1:0] mv_x;
    logic signed [IntMvWidth-1:0] mv_y;
    logic [CapWidth-1:0] evaluated;
    logic [CapWidth-1:0] charged;
    logic [LambdaWidth-1:0] lambda;
    logic signed [MvpWidth-1:0] mvp_x;
    logic signed [MvpWidth-1:0] mvp_y;
    logic bitdepth10;
    logic fme_satd;
    logic fme_half_quarter;
  } me_fme_job_t;

  // final pu result written into the partition tables
  typedef struct packed {
    logic slot;
    pu_size_e size;
    logic [5:0] pu_index;
    logic signed [MvWidth-1:0] mv_x;
    logic signed [MvWidth-1:0] mv_y;
    logic [CostWidth-1:0] cost;
    logic [CapWidth-1:0] evaluated;
    logic [CapWidth-1:0] charged;
  } me_pu_result_t;

  // result stream beats
  typedef struct packed {
    logic is_header;
    logic [62:0] reserved;
    logic [15:0] total_evaluated;
    logic [7:0] pu_count;
    logic [5:0] reserved_flags;
    logic read_error;
    logic bad_descriptor;
    logic [CtuIndexWidth:0] ctu_y;
    logic [CtuIndexWidth:0] ctu_x;
    logic [TagWidth-1:0] tag;
  } me_result_header_t;

  typedef struct packed {
    logic is_header;
    logic [50:0] reserved;
    logic [CapWidth-1:0] charged;
    logic [CapWidth-1:0] evaluated;
    logic [CostWidth-1:0] cost;
    logic signed [MvWidth-1:0] mv_y;
    logic signed [MvWidth-1:0] mv_x;
    logic [2:0] pu_y8;
    logic [2:0] pu_x8;
    pu_size_e size;
  } me_result_pu_t;

  // engines 0..3 take the 8x8 quadrants, 4..5 the 16x16 halves, 6 and 7 the whole ctu
  function automatic int unsigned engine_size_code(input int unsigned engine);
    return engine < 4 ? 0 : engine < 6 ? 1 : engine - 4;
  endfunction

  function automatic int unsigned engine_pu_size(input int unsigned engine);
    return 8 << engine_size_code(engine);
  endfunction

  function automatic int unsigned engine_part(input int unsigned engine);
    return engine < 4 ? engine : engine < 6 ? engine - 4 : 0;
  endfunction

  // tie order: cost, then |x|+|y|, then y, then x
  function automatic logic better(
      input logic [CostWidth-1:0] cost_a, input logic signed [MvWidth-1:0] mv_x_a,
      input logic signed [MvWidth-1:0] mv_y_a, input logic [CostWidth-1:0] cost_b,
      input logic signed [MvWidth-1:0] mv_x_b, input logic signed [MvWidth-1:0] mv_y_b);
    logic [MvWidth:0] norm_a;
    logic [MvWidth:0] norm_b;
    norm_a = (MvWidth + 1)'(mv_x_a < 0 ? -mv_x_a : mv_x_a) +
        (MvWidth + 1)'(mv_y_a < 0 ? -mv_y_a : mv_y_a);
    norm_b = (MvWidth + 1)'(mv_x_b < 0 ? -mv_x_b : mv_x_b) +
        (MvWidth + 1)'(mv_y_b < 0 ? -mv_y_b : mv_y_b);
    if (cost_a != cost_b) return cost_a < cost_b;
    if (norm_a != norm_b) return norm_a < norm_b;
    if (mv_y_a != mv_y_b) return mv_y_a < mv_y_b;
    return mv_x_a < mv_x_b;
  endfunction

endpackage
