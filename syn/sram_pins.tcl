# =============================================================================
# sram_pins.tcl  One RAM wrapper mapped to cells, for sram_pins.py
# =============================================================================

set words     $::env(PINS_WORDS)
set width     $::env(PINS_WIDTH)
set next_read $::env(PINS_NEXT_READ)
set report    $::env(PINS_REPORT)
set sram_libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set cell_lib  $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# SRAM macros and cells as black boxes, so that the netlist gives the pin
# directions of both
yosys read_liberty -lib $cell_lib
foreach lib [glob $sram_libs/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}

yosys read_slang -D SYNTHESIS --ignore-assertions rtl/common/cq_sram_pkg.sv rtl/common/cq_sram_2p.sv \
  -G WORDS=$words -G WIDTH=$width -G NEXT_READ=$next_read --top cq_sram_2p
yosys synth -top cq_sram_2p -flatten
yosys dfflibmap -liberty $cell_lib
yosys abc -liberty $cell_lib
yosys opt_clean
yosys write_json $report
