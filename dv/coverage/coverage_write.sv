module alt_coverage_write;

  import "DPI-C" function void alt_coverage_write();

  final alt_coverage_write();

endmodule

bind `ALT_COVERAGE_TOP alt_coverage_write u_alt_coverage_write ();
