module alt_me_win_store
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned RowFirst = 0,
    parameter int unsigned RowCount = WinRows
) (
    input logic clk,
    input logic rst_n,

    input logic       fetch_win_wr_valid,
    input me_win_wr_t fetch_win_wr,

    input  me_win_rd_t [WinBanks-1:0]                        eng_win_rd,
    output logic       [WinBanks-1:0][(N+8)*SampleWidth-1:0] win_eng_data
);

  // bank geometry
  localparam int unsigned BankPeriod = N == 8 ? 8 : 16;
  localparam int unsigned PeriodBits = $clog2(BankPeriod);
  localparam int unsigned SubBanks = N == 8 ? 2 : N == 16 ? 3 : 6;
  localparam int unsigned SubWidth = $clog2(SubBanks);
  localparam int unsigned SubSlots = WinSlots / SubBanks;
  localparam int unsigned IndexWidth = $clog2(SubSlots);
  localparam int unsigned BankRows = (RowCount + BankPeriod - 1) / BankPeriod;
  localparam int unsigned BankDepth = BankRows * SubSlots;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned BankRowWidth = WinRowWidth - PeriodBits;
  localparam int unsigned RowFirstPeriod = RowFirst / BankPeriod;
  localparam int unsigned FillBits = $clog2(FillRows);

  // read segment
  localparam int unsigned ReadSamples = SubBanks * WordSamples;
  localparam int unsigned OutSamples = N + 8;
  localparam int unsigned OffsetWidth = $clog2(WordSamples);
  localparam int unsigned SegmentIndexWidth = $clog2(ReadSamples);

  typedef logic [SubWidth-1:0] sub_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [BankAddrWidth-1:0] addr_t;
  typedef logic [BankRowWidth-1:0] bank_row_t;

  if (N != 8 && N != 16 && N != 32 && N != 64) begin : g_bad_size
    $error("alt_me_win_store: N must be 8, 16, 32 or 64");
  end
  if (RowFirst % WinBanks != 0 || RowFirst + RowCount > WinRows) begin : g_bad_rows
    $error("alt_me_win_store: RowFirst must be a multiple of 16 and the rows must fit the window");
  end

  // slot to sub-bank and index within it, padded to a power of two so that every slot number
  // reads a defined entry
  localparam int unsigned SlotEntries = 1 << WinSlotWidth;

  function automatic sub_t [SlotEntries-1:0] slot_sub_table();
    slot_sub_table = '0;
    for (int slot = 0; slot < WinSlots; slot++) begin
      slot_sub_table[slot] = sub_t'(slot % SubBanks);
    end
  endfunction

  function automatic index_t [SlotEntries-1:0] slot_index_table();
    slot_index_table = '0;
    for (int slot = 0; slot < WinSlots; slot++) begin
      slot_index_table[slot] = index_t'(slot / SubBanks);
    end
  endfunction

  localparam sub_t [SlotEntries-1:0] SlotSub = slot_sub_table();
  localparam index_t [SlotEntries-1:0] SlotIndex = slot_index_table();

  function automatic bank_row_t bank_row(input bank_row_t row_period);
    return row_period - bank_row_t'(RowFirstPeriod);
  endfunction

  function automatic logic row_held(input logic [WinRowWidth-1:0] row);
    return row - WinRowWidth'(RowFirst) < WinRowWidth'(RowCount);
  endfunction

  // fill write stage
  logic                         write_valid_s1;
  me_win_wr_t                   write_s1;
  logic       [WinRowWidth-1:0] write_next_row_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
    end else begin
      write_valid_s1 <= fetch_win_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_win_wr_valid) write_s1 <= fetch_win_wr;
  end

  assign write_next_row_s1 = write_s1.row + 1'b1;

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_bank
    localparam logic [PeriodBits-1:0] BankResidue = PeriodBits'(bank % BankPeriod);

    // write lane for this bank
    logic                        write_lane0_hit;
    logic                        write_lane1_hit;
    logic                        write_hit;
    logic                        write_row_held;
    bank_row_t                   write_bank_row;
    logic      [WinRowWidth-1:0] write_row;
    logic      [  WordWidth-1:0] write_data;
    logic                        write_fill_hit;
    logic      [WinRowWidth-1:0] write_fill_row;
    logic      [  WordWidth-1:0] write_fill_data;
    sub_t                        write_sub;
    addr_t                       write_addr;

    assign write_lane0_hit = write_s1.lane_valid[0] && write_s1.row[PeriodBits-1:0] == BankResidue;
    assign write_lane1_hit = write_s1.lane_valid[1] &&
        write_next_row_s1[PeriodBits-1:0] == BankResidue;

    // a fill gives each bank the row of its residue and that row's sample in every column
    if (PeriodBits > FillBits) begin : g_fill_half
      assign write_fill_hit =
          write_s1.row[PeriodBits-1:FillBits] == BankResidue[PeriodBits-1:FillBits];
    end else begin : g_fill_all
      assign write_fill_hit = 1'b1;
    end
    assign write_fill_row = {write_s1.row[WinRowWidth-1:FillBits], BankResidue[FillBits-1:0]};
    assign write_fill_data =
        {WordSamples{write_s1.data[0][(bank%FillRows)*SampleWidth+:SampleWidth]}};

    assign write_row = write_s1.fill ? write_fill_row :
        write_lane0_hit ? write_s1.row : write_next_row_s1;
    assign write_data = write_s1.fill ? write_fill_data :
        write_lane0_hit ? write_s1.data[0] : write_s1.data[1];
    assign write_row_held = row_held(write_row);
    assign write_hit = write_valid_s1 && write_row_held &&
        (write_s1.fill ? write_s1.lane_valid[0] && write_fill_hit :
         write_lane0_hit || write_lane1_hit);
    assign write_sub = SlotSub[write_s1.slot];
    assign write_bank_row = bank_row(write_row[WinRowWidth-1:PeriodBits]);
    assign write_addr = addr_t'(write_bank_row * SubSlots) + addr_t'(SlotIndex[write_s1.slot]);

    // read request stage
    logic                           read_valid_s1;
    bank_row_t                      read_row_period_s1;
    logic      [WinColumnWidth-1:0] read_column_s1;
    logic      [  WinSlotWidth-1:0] read_slot_s1;
    sub_t                           read_first_sub_s1;
    index_t                         read_first_index_s1;
    index_t                         read_next_index_s1;
    addr_t                          read_base_s1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_s1 <= 1'b0;
      end else begin
        read_valid_s1 <= eng_win_rd[bank].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (eng_win_rd[bank].valid) begin
        read_row_period_s1 <= eng_win_rd[bank].row[WinRowWidth-1:PeriodBits];
        read_column_s1 <= eng_win_rd[bank].column;
      end
    end

    assign read_slot_s1 = read_column_s1[WinColumnWidth-1:OffsetWidth];
    assign read_first_sub_s1 = SlotSub[read_slot_s1];
    assign read_first_index_s1 = SlotIndex[read_slot_s1];
    assign read_next_index_s1 = read_first_index_s1 == index_t'(SubSlots - 1) ? '0 :
        read_first_index_s1 + 1'b1;
    assign read_base_s1 = addr_t'(bank_row(read_row_period_s1) * SubSlots);

    // sub-banks, each one word of the segment
    logic [SubBanks-1:0][WordWidth-1:0] read_words_s2;

    for (genvar sub = 0; sub < SubBanks; sub++) begin : g_sub
      index_t read_index_s1;

      // sub-banks below the first one hold the words after the wrap to the next index
      if (sub == SubBanks - 1) begin : g_last
        assign read_index_s1 = read_first_index_s1;
      end else begin : g_wrap
        assign read_index_s1 = sub_t'(sub) < read_first_sub_s1 ? read_next_index_s1 :
            read_first_index_s1;
      end

      alt_ram_1r1w #(
          .WIDTH(WordWidth),
          .DEPTH(BankDepth)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_hit && write_sub == sub_t'(sub)),
          .wr_addr(write_addr),
          .wr_data(write_data),
          .rd_en  (read_valid_s1),
          .rd_addr(read_base_s1 + addr_t'(read_index_s1)),
          .rd_data(read_words_s2[sub])
      );
    end

    // alignment stage
    logic                                    read_valid_s2;
    sub_t                                    read_first_sub_s2;
    logic [OffsetWidth-1:0]                  read_offset_s2;
    logic [ReadSamples-1:0][SampleWidth-1:0] read_segment_s2;
    logic [ OutSamples-1:0][SampleWidth-1:0] read_shifted_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_s2 <= 1'b0;
      end else begin
        read_valid_s2 <= read_valid_s1;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        read_first_sub_s2 <= read_first_sub_s1;
        read_offset_s2 <= read_column_s1[OffsetWidth-1:0];
      end
    end

    // words in column order, then the sample shift
    always_comb begin
      read_segment_s2 = '0;
      for (int word = 0; word < SubBanks; word++) begin
        for (int first = 0; first < SubBanks; first++) begin
          if (read_first_sub_s2 == sub_t'(first)) begin
            read_segment_s2[word*WordSamples+:WordSamples] = read_words_s2[(first+word)%SubBanks];
          end
        end
      end
    end

    always_comb begin
      for (int sample = 0; sample < OutSamples; sample ++) begin
        read_shifted_s2[sample] =
            read_segment_s2[SegmentIndexWidth'(sample)+SegmentIndexWidth'(read_offset_s2)];
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_s2) win_eng_data[bank] <= read_shifted_s2;
    end
  end

endmodule
