# =============================================================================
# gate_flatten.tcl  Netlist with cell functions for Verilator
# =============================================================================

set netlist   $::env(GATE_NETLIST)
set output    $::env(GATE_OUTPUT)
set staging   [file rootname $output].il
set cell_lib  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
set sram_libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# Standard cells get their Liberty functions, which Verilator can compile,
# while the macros stay instances for the models in dv/sram.
yosys read_liberty -ignore_miss_func $cell_lib
foreach lib [glob $sram_libs/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}

# Netlist through RTLIL
# The Verilog front end keeps the syntax tree of the netlist as long as the
# design lives. The design is saved as RTLIL and read back into an empty one,
# which lowers the peak of this script from 10.0 to 7.4 GB.
yosys read_verilog $netlist
yosys hierarchy -check -top cq_top
yosys write_rtlil $staging
yosys design -reset
yosys read_rtlil $staging
file delete $staging

# Flattening
# The port wires of the flattened cells are only aliases of other nets. They
# are purged, because they took the Verilator conversion past 11 GB.
yosys hierarchy -check -top cq_top
yosys flatten -noscopeinfo
yosys opt_clean -purge
yosys write_verilog -noattr $output
