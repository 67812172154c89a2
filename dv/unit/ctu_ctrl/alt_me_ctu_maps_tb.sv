module alt_me_ctu_maps_tb;

  import alt_me_pkg::*;
  import alt_me_ctu_ctrl_tb_pkg::*;

  logic clk = 1'b0;
  logic load_p2;
  logic load_p3;
  logic [PicDimWidth-4:0] width8;
  logic [PicDimWidth-4:0] height8;
  logic [CtuIndexWidth-1:0] ctu_x;
  logic [CtuIndexWidth-1:0] ctu_y;
  size_mask_t sizes;
  me_block_map_t in_picture;
  me_block_map_t search;
  int errors = 0;

  always #1 clk = !clk;

  alt_me_ctu_maps u_maps (
      .clk                 (clk),
      .ctrl_maps_load_p2   (load_p2),
      .ctrl_maps_load_p3   (load_p3),
      .ctrl_maps_width8_p1 (width8),
      .ctrl_maps_height8_p1(height8),
      .ctrl_maps_ctu_x_p1  (ctu_x),
      .ctrl_maps_ctu_y_p1  (ctu_y),
      .ctrl_maps_sizes_p1  (sizes),
      .maps_ctrl_inside_p3 (in_picture),
      .maps_ctrl_search_p3 (search)
  );

  // every size mask against the model, on ctus inside pictures of random size
  initial begin
    me_block_map_t expected_inside;
    me_block_map_t expected_search;
    int width;
    int height;
    int x;
    int y;
    load_p2 = 1'b0;
    load_p3 = 1'b0;
    for (int trial = 0; trial < 20000; trial++) begin
      width = 8 * $urandom_range(1, trial % 2 ? 1024 : 40);
      height = 8 * $urandom_range(1, trial % 3 ? 1024 : 40);
      x = $urandom_range(0, (width - 1) / 64);
      y = $urandom_range(0, (height - 1) / 64);
      if (trial % 4 == 0) x = (width - 1) / 64;
      if (trial % 5 == 0) y = (height - 1) / 64;
      @(posedge clk);
      width8  <= 11'(width / 8);
      height8 <= 11'(height / 8);
      ctu_x   <= 7'(x);
      ctu_y   <= 7'(y);
      sizes   <= 4'(trial % 16);
      load_p2 <= 1'b1;
      @(posedge clk);
      load_p2 <= 1'b0;
      load_p3 <= 1'b1;
      @(posedge clk);
      load_p3 <= 1'b0;
      @(posedge clk);
      block_maps(width, height, x, y, 4'(trial % 16), expected_inside, expected_search);
      if (in_picture !== expected_inside || search !== expected_search) begin
        errors++;
        if (errors < 10) begin
          $error("maps of %0dx%0d ctu (%0d, %0d) sizes %b: inside %h search %h, expected %h %h",
                 width, height, x, y, 4'(trial % 16), in_picture, search, expected_inside,
                 expected_search);
        end
      end
    end
    if (errors == 0) $display("PASS alt_me_ctu_maps_tb");
    else $display("FAIL alt_me_ctu_maps_tb: %0d errors", errors);
    $finish;
  end

endmodule
