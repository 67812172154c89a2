module alt_me_cur_store
  import alt_me_pkg::*;
#(
    parameter int unsigned N = 16
) (
    input logic clk,
    input logic rst_n,

    input logic       fetch_cur_wr_valid,
    input me_cur_wr_t fetch_cur_wr,

    input  me_cur_rd_t                     eng_cur_rd,
    output logic       [N*SampleWidth-1:0] cur_eng_data,

    input  me_cur_rd_t                     fme_cur_rd,
    output logic       [N*SampleWidth-1:0] cur_fme_data
);

  // each read port has its own copy, split by row parity so both write lanes land at once, and
  // by word column so one read returns every word of an aligned segment
  localparam int unsigned Ports = 2;
  localparam int unsigned Parities = 2;
  localparam int unsigned ReadWords = N > WordSamples ? N / WordSamples : 1;
  localparam int unsigned ReadWordBits = $clog2(ReadWords);
  localparam int unsigned ColumnBits = $clog2(CtuWords);
  localparam int unsigned SubColumnBits = ColumnBits - ReadWordBits;
  localparam int unsigned RowPairBits = $clog2(CtuSize) - 1;
  localparam int unsigned BankAddrWidth = 1 + RowPairBits + SubColumnBits;
  localparam int unsigned BankDepth = 1 << BankAddrWidth;
  localparam int unsigned ReadWidth = N * SampleWidth;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  if (N != 8 && N != 16 && N != 32 && N != 64) begin : g_bad_size
    $error("alt_me_cur_store: N must be 8, 16, 32 or 64");
  end

  function automatic bank_addr_t bank_addr(input logic half, input logic [RowPairBits-1:0] row_pair,
                                           input logic [ColumnBits-1:0] column);
    return bank_addr_t'({half, row_pair, column} >> ReadWordBits);
  endfunction

  // write lanes
  logic [5:0] write_next_row;

  assign write_next_row = fetch_cur_wr.row + 1'b1;

  me_cur_rd_t [Ports-1:0] read_request;
  logic [Ports-1:0][ReadWidth-1:0] read_data_s2;

  assign read_request = {fme_cur_rd, eng_cur_rd};
  assign cur_eng_data = read_data_s2[0];
  assign cur_fme_data = read_data_s2[1];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic [Parities-1:0][ReadWords-1:0][WordWidth-1:0] read_words_s1;
    logic [ReadWords*WordWidth-1:0] read_segment_s1;
    logic read_valid_s1;
    logic read_parity_s1;
    logic [ReadWidth-1:0] read_selected_s1;

    for (genvar parity = 0; parity < Parities; parity++) begin : g_parity
      logic                         write_lane0_hit;
      logic                         write_lane1_hit;
      logic       [RowPairBits-1:0] write_row_pair;
      logic       [  WordWidth-1:0] write_data;
      bank_addr_t                   write_addr;
      bank_addr_t                   read_addr;
      logic                         read_hit;

      assign write_lane0_hit = fetch_cur_wr.lane_valid[0] && fetch_cur_wr.row[0] == parity[0];
      assign write_lane1_hit = fetch_cur_wr.lane_valid[1] && write_next_row[0] == parity[0];
      assign write_row_pair = write_lane0_hit ? fetch_cur_wr.row[5:1] : write_next_row[5:1];
      assign write_data = write_lane0_hit ? fetch_cur_wr.data[0] : fetch_cur_wr.data[1];
      assign write_addr = bank_addr(fetch_cur_wr.half, write_row_pair, fetch_cur_wr.column);

      assign read_hit = read_request[port].valid && read_request[port].row[0] == parity[0];
      assign read_addr = bank_addr(
          read_request[port].half, read_request[port].row[5:1], read_request[port].column8[2:1]
      );

      for (genvar word = 0; word < ReadWords; word++) begin : g_word
        logic write_column_hit;

        if (ReadWords == 1) begin : g_single
          assign write_column_hit = 1'b1;
        end else begin : g_split
          assign write_column_hit = fetch_cur_wr.column[ReadWordBits-1:0] == ReadWordBits'(word);
        end

        alt_ram_1r1w #(
            .WIDTH(WordWidth),
            .DEPTH(BankDepth)
        ) u_ram (
            .clk(clk),
            .wr_en(fetch_cur_wr_valid && (write_lane0_hit || write_lane1_hit) && write_column_hit),
            .wr_addr(write_addr),
            .wr_data(write_data),
            .rd_en(read_hit),
            .rd_addr(read_addr),
            .rd_data(read_words_s1[parity][word])
        );
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_s1 <= 1'b0;
      end else begin
        read_valid_s1 <= read_request[port].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (read_request[port].valid) read_parity_s1 <= read_request[port].row[0];
    end

    assign read_segment_s1 = read_words_s1[read_parity_s1];

    // an 8-sample read takes one half of its word
    if (N == 8) begin : g_half
      logic read_upper_s1;

      always_ff @(posedge clk) begin
        if (read_request[port].valid) read_upper_s1 <= read_request[port].column8[0];
      end

      assign read_selected_s1 = read_upper_s1 ? read_segment_s1[ReadWidth+:ReadWidth] :
          read_segment_s1[0+:ReadWidth];
    end else begin : g_whole
      assign read_selected_s1 = read_segment_s1;
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) read_data_s2[port] <= read_selected_s1;
    end
  end

endmodule
