# =============================================================================
# layout_report.tcl  Corner slack and routing figures after layout
# =============================================================================

# Run by the flow after its final report, with the extracted parasitics
# loaded. The lines are read by layout_check.py.

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set report      [open $report_file w]
set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]

proc put_figure {channel name value} {
  puts $channel [format "%-24s %s" $name $value]
}

# =============================================================================
# Cells and area
# =============================================================================

set cells        0
set macros       0
set physical     0
set cell_area    0.0
set macro_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || [$master isEndCap]
            || [$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL}} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set die  [$block getDieArea]
set core [$block getCoreArea]
set core_width  [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set core_offset [expr {double(min([$core xMin] - [$die xMin], [$core yMin] - [$die yMin],
                                  [$die xMax] - [$core xMax], [$die yMax] - [$core yMax])) / $dbu}]
set utilization [expr {100.0 * ($cell_area + $macro_area) / ($core_width * $core_height)}]

put_figure $report cells          $cells
put_figure $report physical_cells $physical
put_figure $report macros         $macros
put_figure $report cell_area      [format %.1f $cell_area]
put_figure $report macro_area     [format %.1f $macro_area]
put_figure $report core_width     [format %.2f $core_width]
put_figure $report core_height    [format %.2f $core_height]
put_figure $report core_offset    [format %.2f $core_offset]
put_figure $report utilization    [format %.1f $utilization]

# =============================================================================
# Routing
# =============================================================================

# A signal net with two or more pins and no wire is unrouted
set nets     0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

put_figure $report nets           $nets
put_figure $report unrouted_nets  [llength $unrouted]
foreach name [lrange $unrouted 0 19] {
  put_figure $report unrouted_net $name
}

# =============================================================================
# Slack per corner
# =============================================================================

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold  [sta::worst_slack -corner $corner -min]
  put_figure $report "setup_wns_$corner"  [format %.3f $setup]
  put_figure $report "hold_worst_$corner" [format %.3f $hold]
}

# =============================================================================
# SRAM access slack per corner
# =============================================================================

# Paths launched by a macro and paths captured at a macro input, as in
# syn/sta.tcl. The slack is written as none when no such path exists.
set sram_macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
set sram_inputs {}
if {[llength $sram_macros] > 0} {
  set sram_inputs [get_pins -of_objects $sram_macros -filter "direction == input"]
}
put_figure $report clock_period [format %.3f [get_property [get_clocks core_clock] period]]

foreach corner $::env(CORNERS) {
  foreach name {sram_out sram_in} direction {-from -to} objects [list $sram_macros $sram_inputs] {
    set path_end ""
    if {[llength $objects] > 0} {
      set path_end [lindex [find_timing_paths -scenes $corner -path_delay max -sort_by_slack \
                              -group_path_count 1 $direction $objects] 0]
    }
    if {$path_end eq ""} {
      put_figure $report "${name}_$corner" none
    } else {
      put_figure $report "${name}_$corner" [format %.3f [expr {[$path_end slack] * 1e9}]]
    }
  }
}

puts $report "end"
close $report
puts "Layout figures written to $report_file"
