// =============================================================================
// cq_coverage_dump.sv  Writes the coverage file when the model ends
// =============================================================================

module cq_coverage_dump;
  import "DPI-C" context function void cq_coverage_write();

  // The testbenches call final() on the model but never write coverage
  final cq_coverage_write();
endmodule

bind cq_top cq_coverage_dump u_coverage_dump ();
bind engine_wrap cq_coverage_dump u_coverage_dump ();
bind uf_wrap cq_coverage_dump u_coverage_dump ();
