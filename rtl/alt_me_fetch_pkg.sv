package alt_me_fetch_pkg;

  import alt_me_pkg::*;

  // rows as stored in memory, cut into 4-byte chunks
  localparam int unsigned RowBytes8 = 16;
  localparam int unsigned RowBytes10 = 20;
  localparam int unsigned ChunkBytes = 4;
  localparam int unsigned ChunkWidth = ChunkBytes * 8;
  localparam int unsigned RowChunks8 = RowBytes8 / ChunkBytes;
  localparam int unsigned RowChunks10 = RowBytes10 / ChunkBytes;
  localparam int unsigned RowRawWidth = RowBytes10 * 8;
  localparam int unsigned BeatChunks = AxiBeatBytes / ChunkBytes;
  localparam int unsigned ChunkIndexWidth = $clog2(BeatChunks);

  // bursts
  localparam int unsigned BeatOffsetWidth = $clog2(AxiBeatBytes);
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatOffsetWidth;
  localparam int unsigned BeatCountWidth = 8;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeats = PageBytes / AxiBeatBytes;
  localparam int unsigned PageBeatWidth = $clog2(PageBeats);
  localparam int unsigned OutstandingWidth = $clog2(AxiMaxOutstanding + 1);

  // buffering
  localparam int unsigned WindowBeats = 3;
  localparam int unsigned BeatFifoDepth = 4;
  localparam int unsigned CmdFifoDepth = 4;

  // edge buffers, one sample per window row, two rows a word, four banks read together for a fill
  localparam int unsigned EdgeBanks = FillRows / 2;
  localparam int unsigned EdgeGroups = WinRows / FillRows;
  localparam int unsigned EdgeGroupWidth = $clog2(EdgeGroups);
  localparam int unsigned SampleIndexWidth = $clog2(WordSamples);

  typedef struct packed {
    logic error;
    logic [AxiDataWidth-1:0] data;
  } fetch_beat_t;

  // one contiguous read of a stripe
  typedef struct packed {
    logic [BeatAddrWidth-1:0]  beat_addr;
    logic [BeatCountWidth-1:0] beats;
  } fetch_run_t;

  // row_top is the last window row that copies the first fetched row, and row_bottom the
  // first that copies the last one. a current block has row_top 0 and row_bottom rows - 1.
  typedef struct packed {
    fetch_kind_e kind;
    logic [WinSlotWidth-1:0] dest;
    logic bitdepth10;
    logic padded;
    logic pad_right;
    logic edge_left;
    logic edge_right;
    logic replicate;
    logic [SampleIndexWidth-1:0] edge_sample;
    logic [ChunkIndexWidth-1:0] offset;
    logic [BeatCountWidth-1:0] beats;
    logic [WinRowWidth-1:0] row_top;
    logic [WinRowWidth-1:0] row_bottom;
    logic [WinRowWidth-1:0] rows;
    logic second_new;
    logic lane1_valid;
    logic last_pair;
  } fetch_unpack_cmd_t;

  // a row pair on its way to the stores, still in memory byte order
  typedef struct packed {
    fetch_kind_e kind;
    logic [WinSlotWidth-1:0] dest;
    logic [WinRowWidth-1:0] row;
    logic [1:0] lane_valid;
    logic [1:0][RowRawWidth-1:0] data;
    logic bitdepth10;
    logic padded;
    logic pad_right;
    logic edge_left;
    logic edge_right;
    logic replicate;
    logic [SampleIndexWidth-1:0] edge_sample;
    logic last;
    logic error;
  } fetch_row_pair_t;

endpackage
