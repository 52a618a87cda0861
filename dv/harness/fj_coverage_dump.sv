// Writes the coverage counts of a Verilator run when the model's final blocks run
module fj_coverage_dump;
  import "DPI-C" function void fj_coverage_write();

  final fj_coverage_write();
endmodule
