// =============================================================================
// coverage_scope_common.vlt  Line coverage of rtl/common alone
// =============================================================================
`verilator_config

// Added to coverage_scope.vlt in the d17 macro build, which is counted for
// the macro branch of the RAM wrappers only
coverage_off -file "rtl/*.sv"
coverage_off -file "rtl/if/*"
coverage_off -file "rtl/units/*"
coverage_off -file "rtl/check/*"
