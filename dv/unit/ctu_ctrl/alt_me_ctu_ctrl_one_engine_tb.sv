module alt_me_ctu_ctrl_one_engine_tb;

  alt_me_ctu_ctrl_tb #(.EnginesPresent(8'b0100_0000)) u_tb ();

endmodule
