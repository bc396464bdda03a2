// Writes the coverage data of the top-level harness when the model ends
module gw_cov_dump;

  import "DPI-C" function void gw_coverage_write();

  final gw_coverage_write();

endmodule

bind gw_harness gw_cov_dump u_cov_dump ();
