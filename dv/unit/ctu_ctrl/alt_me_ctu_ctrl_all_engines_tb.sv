module alt_me_ctu_ctrl_all_engines_tb;

  alt_me_ctu_ctrl_tb #(.EnginesPresent(8'hFF)) u_tb ();

endmodule
