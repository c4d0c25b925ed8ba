# =============================================================================
# gate_flatten.tcl  Netlist with cell functions for Verilator
# =============================================================================

set netlist   $::env(GATE_NETLIST)
set output    $::env(GATE_OUTPUT)
set cell_lib  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
set sram_libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# Standard cells get their Liberty functions, which Verilator can compile,
# while the macros stay instances for the models in dv/sram.
yosys read_liberty -ignore_miss_func $cell_lib
foreach lib [glob $sram_libs/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}

yosys read_verilog -defer $netlist
yosys hierarchy -check -top cq_top
yosys flatten
yosys opt_clean
yosys write_verilog -noattr $output
