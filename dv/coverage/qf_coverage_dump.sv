// Coverage dump at the end of a test

module qf_coverage_dump;

  import "DPI-C" function void qf_coverage_write();

  // Write the counters when the testbench calls final
  final qf_coverage_write();

endmodule
