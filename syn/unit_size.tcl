# =============================================================================
# unit_size.tcl  Generic cell and flop counts per module
# =============================================================================

set file_list $::env(SIZE_FILE_LIST)
set top       $::env(SIZE_TOP)
set report    $::env(SIZE_REPORT)
set sram_libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# SRAM macros as black boxes
foreach lib [glob $sram_libs/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}

yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --allow-toplevel-iface-ports \
  -f $file_list --top $top
yosys hierarchy -check -top $top

# Generic gates with the hierarchy kept, so each unit is counted on its own
yosys synth -top $top -noabc
yosys tee -q -o $report stat -json
