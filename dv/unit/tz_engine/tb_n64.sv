module tb_n64;

  tb #(.N(64)) u_tb ();

endmodule
