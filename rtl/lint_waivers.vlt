// =============================================================================
// lint_waivers.vlt  Verilator lint waivers
// =============================================================================

`verilator_config
