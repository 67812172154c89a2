module tb_n8;

  tb #(.N(8)) u_tb ();

endmodule
