// Writes the coverage counters of the model when its final blocks run.
/* verilator lint_off DECLFILENAME */
module ctg_coverage_dump;

  import "DPI-C" context function void ctg_coverage_write();

  final ctg_coverage_write();

endmodule
/* verilator lint_on DECLFILENAME */
