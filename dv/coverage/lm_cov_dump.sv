// Writes the coverage counters of a coverage build when the model is finished.
module lm_cov_dump;

  import "DPI-C" context function void lm_coverage_write();

  final lm_coverage_write();

endmodule
