bind alt_fifo alt_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_alt_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind alt_ram_1r1w alt_ram_1r1w_sva #(
    .DEPTH(DEPTH)
) u_alt_ram_1r1w_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
