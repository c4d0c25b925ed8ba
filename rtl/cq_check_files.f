// =============================================================================
// cq_check_files.f  Bound checker modules for simulation
// =============================================================================
rtl/check/cq_fifo_check.sv
rtl/check/cq_common_bind.sv
