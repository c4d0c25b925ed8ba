# =============================================================================
# rtl_netlist.tcl  Elaborated RTL as plain Verilog for Icarus and Verilator
# =============================================================================

set file_list $::env(GATE_FILE_LIST)
set output    $::env(GATE_OUTPUT)
set sram_libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# SRAM macros as black boxes
foreach lib [glob $sram_libs/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}

yosys read_slang -D SYNTHESIS --ignore-assertions -f $file_list --top cq_top
yosys hierarchy -check -top cq_top
yosys proc
yosys flatten
yosys bwmuxmap
yosys opt_clean
yosys write_verilog -noattr $output
