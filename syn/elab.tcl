# =============================================================================
# elab.tcl  Elaboration check for latches, loops and drivers
# =============================================================================

set file_list $::env(ELAB_FILE_LIST)
set top       $::env(ELAB_TOP)
set sram_libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# SRAM macros as black boxes
foreach lib [glob $sram_libs/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}

# Checker modules are bound in simulation only
yosys read_slang -D SYNTHESIS --ignore-assertions -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# Latches, initial values, loops and multiple drivers
yosys check -assert -nolatches -noinit

# Undriven bits. read_slang ties them to x through a $buf cell, which check
# accepts as a driver, so those cells are searched for here. An explicit
# assign of 'x is reported the same way.
set undriven {}
foreach cell [split [yosys tee -q -s result.string dump t:\$buf] "\n"] {
  if {[regexp {connect \\A (.*)} $cell -> source]} {
    set constant_x [regexp {'[01xz]*x} $source]
  } elseif {[regexp {connect \\Y (.*)} $cell -> sink] && $constant_x} {
    lappend undriven $sink
  }
}
if {[llength $undriven] > 0} {
  error "undriven: [join $undriven {, }]"
}
