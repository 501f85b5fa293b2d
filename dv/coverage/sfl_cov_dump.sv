// Writes the coverage data of a C++-driven simulation when it ends.
module sfl_cov_dump;

  import "DPI-C" function void sfl_cov_dump_write();

  // The top-level harness owns main() and never writes coverage, so the data
  // is written from the final block through the running context.
  final sfl_cov_dump_write();

endmodule

bind sfl_slice sfl_cov_dump u_sfl_cov_dump ();
