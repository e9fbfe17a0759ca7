// Writes the coverage counters when the harness calls the model's final.
module clw_coverage_dump;
  import "DPI-C" function void clw_coverage_write();

  final clw_coverage_write();
endmodule

bind clw_tb_top clw_coverage_dump coverage_dump ();
