// =============================================================================
// coverage_scope.vlt  Line coverage only in the files that are counted
// =============================================================================
`verilator_config

// The report counts the lines and branch arms of rtl/units, rtl/common and
// cq_top, and the cover points of cq_cover_points.sv. The counters of the
// checkers and bench files are left out, because they slowed the engine
// bench down without adding to any figure.
coverage_off -file "rtl/check/*_check.sv"
coverage_off -file "rtl/check/cq_formal_props.sv"
coverage_off -file "rtl/check/cq_common_bind.sv"
coverage_off -file "dv/*"
