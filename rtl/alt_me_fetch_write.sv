module alt_me_fetch_write
  import alt_me_pkg::*;
  import alt_me_fetch_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 unpack_edge_rd_en,
    input  logic            [EdgeGroupWidth-1:0] unpack_edge_rd_addr,
    input  logic                                 unpack_write_valid,
    input  fetch_row_pair_t                      unpack_write_pair,
    output logic                                 fetch_ctrl_done_valid,
    output logic                                 fetch_ctrl_done_error,
    output logic                                 fetch_win_wr_valid,
    output me_win_wr_t                           fetch_win_wr,
    output logic                                 fetch_cur_wr_valid,
    output me_cur_wr_t                           fetch_cur_wr
);

  localparam int unsigned EdgeWidth = 2 * SampleWidth;

  // samples from the memory bytes
  logic [1:0][WordSamples-1:0][SampleWidth-1:0] lane_samples;
  logic [1:0][WordSamples-1:0][SampleWidth-1:0] lane_words;
  logic [1:0][SampleWidth-1:0] lane_edge;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      for (int unsigned sample = 0; sample < WordSamples; sample ++) begin
        if (unpack_write_pair.bitdepth10) begin
          lane_samples[lane][sample] =
              unpack_write_pair.data[lane][sample*SampleWidth+:SampleWidth];
        end else begin
          lane_samples[lane][sample] = SampleWidth'(unpack_write_pair.data[lane][sample*8+:8]);
        end
      end
    end
  end

  // last stripe, columns past the picture repeat its last sample
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_edge[lane] = lane_samples[lane][unpack_write_pair.edge_sample];
      for (int unsigned sample = 0; sample < WordSamples; sample ++) begin
        lane_words[lane][sample] = lane_samples[lane][sample];
        if (unpack_write_pair.replicate &&
            SampleIndexWidth'(sample) > unpack_write_pair.edge_sample) begin
          lane_words[lane][sample] = lane_edge[lane];
        end
      end
    end
  end

  // edge buffers, row pair p in bank p mod 4
  logic [EdgeBanks-1:0][EdgeWidth-1:0] left_rd_data;
  logic [EdgeBanks-1:0][EdgeWidth-1:0] right_rd_data;
  logic [$clog2(EdgeBanks)-1:0] edge_wr_bank;
  logic [EdgeGroupWidth-1:0] edge_wr_addr;

  assign edge_wr_bank = unpack_write_pair.row[$clog2(FillRows)-1:1];
  assign edge_wr_addr = EdgeGroupWidth'(unpack_write_pair.row >> $clog2(FillRows));

  for (genvar bank = 0; bank < EdgeBanks; bank++) begin : g_edge
    logic bank_write;

    assign bank_write = unpack_write_valid && edge_wr_bank == $clog2(EdgeBanks)'(bank);

    alt_ram_1r1w #(
        .WIDTH(EdgeWidth),
        .DEPTH(EdgeGroups)
    ) u_left_edge (
        .clk    (clk),
        .wr_en  (bank_write && unpack_write_pair.edge_left),
        .wr_addr(edge_wr_addr),
        .wr_data({lane_words[1][0], lane_words[0][0]}),
        .rd_en  (unpack_edge_rd_en),
        .rd_addr(unpack_edge_rd_addr),
        .rd_data(left_rd_data[bank])
    );

    alt_ram_1r1w #(
        .WIDTH(EdgeWidth),
        .DEPTH(EdgeGroups)
    ) u_right_edge (
        .clk    (clk),
        .wr_en  (bank_write && unpack_write_pair.edge_right),
        .wr_addr(edge_wr_addr),
        .wr_data({lane_words[1][WordSamples-1], lane_words[0][WordSamples-1]}),
        .rd_en  (unpack_edge_rd_en),
        .rd_addr(unpack_edge_rd_addr),
        .rd_data(right_rd_data[bank])
    );
  end

  // store words, a padded stripe is written as fills of eight rows
  logic [EdgeBanks-1:0][EdgeWidth-1:0] pad_data;
  logic [1:0][WordWidth-1:0] store_data;

  assign pad_data = unpack_write_pair.pad_right ? right_rd_data : left_rd_data;

  always_comb begin
    store_data = lane_words;
    if (unpack_write_pair.padded) begin
      store_data = '0;
      store_data[0][FillRows*SampleWidth-1:0] = pad_data;
    end
  end

  logic window_write;
  logic current_write;
  logic last_write;
  logic error_write;

  assign window_write  = unpack_write_valid && unpack_write_pair.kind == FetchWindow;
  assign current_write = unpack_write_valid && unpack_write_pair.kind == FetchCurrent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_win_wr_valid <= 1'b0;
      fetch_cur_wr_valid <= 1'b0;
      last_write <= 1'b0;
    end else begin
      fetch_win_wr_valid <= window_write;
      fetch_cur_wr_valid <= current_write;
      last_write <= unpack_write_valid && unpack_write_pair.last;
    end
  end

  always_ff @(posedge clk) begin
    if (window_write) begin
      fetch_win_wr.slot <= unpack_write_pair.dest;
      fetch_win_wr.row <= unpack_write_pair.row;
      fetch_win_wr.fill <= unpack_write_pair.padded;
      fetch_win_wr.lane_valid <= unpack_write_pair.padded ? 2'b01 : unpack_write_pair.lane_valid;
      fetch_win_wr.data <= store_data;
    end
  end

  always_ff @(posedge clk) begin
    if (current_write) begin
      fetch_cur_wr.half <= unpack_write_pair.dest[2];
      fetch_cur_wr.column <= unpack_write_pair.dest[1:0];
      fetch_cur_wr.row <= $bits(fetch_cur_wr.row)'(unpack_write_pair.row);
      fetch_cur_wr.lane_valid <= unpack_write_pair.lane_valid;
      fetch_cur_wr.data <= store_data;
    end
  end

  always_ff @(posedge clk) begin
    if (unpack_write_valid && unpack_write_pair.last) error_write <= unpack_write_pair.error;
  end

  // done follows the last store write by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ctrl_done_valid <= 1'b0;
      fetch_ctrl_done_error <= 1'b0;
    end else begin
      fetch_ctrl_done_valid <= last_write;
      fetch_ctrl_done_error <= last_write && error_write;
    end
  end

endmodule
