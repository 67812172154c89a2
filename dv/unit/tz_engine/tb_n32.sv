module tb_n32;

  tb #(.N(32)) u_tb ();

endmodule
