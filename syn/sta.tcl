# =============================================================================
# sta.tcl  Slow and fast corner timing of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# =============================================================================
# Input to output paths
# =============================================================================

# Every port path must pass a register, except the three paths from rst_n to
# the ports that it gates so that no transfer completes in reset (interface
# section 9). syn/constraint.sdc bounds those three and gives the reason.
# The paths are searched before rst_n is cut below, so that a reset gating
# any other output is found as well. The clock port is left out because it
# would start every register path.
set port_limit  10000
set reset_port  rst_n
set reset_gated {s_axis_tready m_axis_tvalid pready}

set other_inputs {}
foreach input [all_inputs -no_clocks] {
  if {[get_full_name $input] ne $reset_port} {
    lappend other_inputs $input
  }
}
set gated_outputs {}
set other_outputs {}
foreach output [all_outputs] {
  if {[lsearch -exact $reset_gated [get_full_name $output]] >= 0} {
    lappend gated_outputs $output
  } else {
    lappend other_outputs $output
  }
}

# Path ends from some inputs to some outputs, at most port_limit of them
proc port_path_ends {inputs outputs} {
  global port_limit
  if {[llength $inputs] == 0 || [llength $outputs] == 0} {
    return {}
  }
  return [find_timing_paths -from $inputs -to $outputs -unconstrained -path_delay max \
            -sort_by_slack -unique_paths_to_endpoint -group_path_count $port_limit \
            -endpoint_path_count $port_limit]
}

# Forbidden: any other input to any output, and rst_n to any other output
set other_count [llength [port_path_ends $other_inputs [all_outputs]]]
set reset_other_count [llength [port_path_ends [get_ports $reset_port] $other_outputs]]
set port_count [expr {$other_count + $reset_other_count}]
set port_text  "$port_count"
if {$other_count >= $port_limit || $reset_other_count >= $port_limit} {
  set port_text "at least $port_count"
}
set allowed_count [llength [port_path_ends [get_ports $reset_port] $gated_outputs]]

# Port pairs are counted one input at a time, because the path lists above
# are cut at the limit. This runs for rst_n always and for the other inputs
# only when the check already fails.
set port_pairs {}
set allowed_pairs {}
set outputs [all_outputs]
foreach input [all_inputs -no_clocks] {
  set input_name [get_full_name $input]
  if {$input_name ne $reset_port && $port_count == 0} {
    continue
  }
  foreach path_end [find_timing_paths -from $input -to $outputs -unconstrained \
                      -path_delay max -group_path_count [llength $outputs] \
                      -endpoint_path_count 1] {
    set output_name [get_full_name [$path_end pin]]
    if {$input_name eq $reset_port && [lsearch -exact $reset_gated $output_name] >= 0} {
      lappend allowed_pairs "$input_name $output_name"
    } else {
      lappend port_pairs "$input_name $output_name"
    }
  }
}

set port_file $::env(REPORTS_DIR)/sta_ports.txt
set ports     [open $port_file w]
puts $ports "$port_text input to output paths over [llength $port_pairs] port pairs,\
             besides the allowed ones"
foreach pair [lsort -dictionary $port_pairs] {
  puts $ports $pair
}
puts $ports ""
puts $ports "$allowed_count allowed paths from $reset_port to the ports it gates over\
             [llength $allowed_pairs] port pairs"
foreach pair [lsort -dictionary $allowed_pairs] {
  puts $ports $pair
}
close $ports
if {$port_count > 0} {
  report_checks -from $other_inputs -to [all_outputs] -unconstrained \
    -path_delay max -fields {fanout} -digits 3 -group_path_count 20 >> $port_file
  if {[llength $other_outputs] > 0} {
    report_checks -from [get_ports $reset_port] -to $other_outputs -unconstrained \
      -path_delay max -fields {fanout} -digits 3 -group_path_count 20 >> $port_file
  }
}

# The synchronous reset reaches every control flop through one net that is
# buffered only at placement. Its unbuffered load gives a slew no real tree
# has, so its paths into registers and macros are left out of timing here
# and timed after placement. Its paths to the ports it gates stay timed
# with the bound of syn/constraint.sdc.
set reset_macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
set_false_path -from [get_ports $reset_port] -to [all_registers -data_pins]
if {[llength $reset_macros] > 0} {
  set_false_path -from [get_ports $reset_port] \
    -to [get_pins -of_objects $reset_macros -filter "direction == input"]
}

set report_dir  $::env(REPORTS_DIR)
set scenes      {slow fast}
set clock_period [get_property [get_clocks core_clock] period]
set period      [format %.2f $clock_period]
set sram_margin [expr {0.2 * $clock_period}]
set logic_margin 1.0
set margin_pairs 100
set top_paths   20
set unit_paths  5
set max_ends    200000

# =============================================================================
# Naming
# =============================================================================

# Unit of an instance or port name, with the graph for the engine units
proc unit_of {name} {
  set name [string map {"\\" ""} $name]
  if {[regexp {^g_engine\[([01])\]\.u_([a-z]+)} $name -> graph unit]} {
    return "cq_${unit}.[lindex {x z} $graph]"
  }
  if {[regexp {^u_([a-z]+)} $name -> unit]} {
    return "cq_$unit"
  }
  return "port"
}

proc instance_of {pin_name} {
  set slash [string last "/" $pin_name]
  if {$slash < 0} {
    return $pin_name
  }
  return [string range $pin_name 0 [expr {$slash - 1}]]
}

# Register or port name without the cell type suffix
proc signal_of {pin_name} {
  set name [string map {"\\" ""} [instance_of $pin_name]]
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  return $name
}

# A slack that could not be found prints as a dash and fails the run
proc ns {seconds} {
  if {$seconds eq ""} {
    return "-"
  }
  return [format "%.3f" [expr {$seconds * 1e9}]]
}

# =============================================================================
# Path measures
# =============================================================================

proc start_pin {path_end} {
  return [[[$path_end path] start_path] pin]
}

proc start_of {path_end} {
  return [get_full_name [start_pin $path_end]]
}

proc end_of {path_end} {
  return [get_full_name [$path_end pin]]
}

# Logic cells and fanout buffers from the launch point to the capture pin
proc path_shape {path_end} {
  set start [start_of $path_end]
  set logic 0
  set buffers 0
  foreach pin [[$path_end path] pins] {
    set name [get_full_name $pin]
    if {$name eq $start} {
      break
    }
    if {[string first "/" $name] < 0 || [get_property $pin direction] ne "output"} {
      continue
    }
    if {[string match "sg13g2_buf_*" [get_property [get_cells -of_objects $pin] ref_name]]} {
      incr buffers
    } else {
      incr logic
    }
  }
  return [list $logic $buffers]
}

# Unnamed registers left by synthesis are counted with the launching unit
proc end_unit {path_end} {
  set unit [unit_of [end_of $path_end]]
  if {$unit eq "port" && [string index [end_of $path_end] 0] eq "_"} {
    set unit [unit_of [start_of $path_end]]
    if {$unit eq "port" && [string index [start_of $path_end] 0] eq "_"} {
      set unit "unnamed"
    }
  }
  return $unit
}

# Launch register and capture bus, to list one path per register pair
proc register_pair {path_end} {
  set start [regsub {\.g_row\[[0-9]+\]\.g_column\[[0-9]+\]\.g_tile\.u_macro$} \
               [signal_of [start_of $path_end]] {}]
  set end_bus [regsub {\[[0-9]+\]$} [signal_of [end_of $path_end]] {}]
  return "$start $end_bus"
}

# Path ends die at the next path search, so each one is turned into a line
# of text at once. The start and end pins stay valid.
proc setup_ends {scene args} {
  global max_ends
  return [find_timing_paths -scenes $scene -path_delay max -sort_by_slack \
            -group_path_count $max_ends -endpoint_path_count 1 {*}$args]
}

# One path per path group is found, so a set_max_delay gives a second one
proc worst_path {scene min_max args} {
  return [lindex [find_timing_paths -scenes $scene -path_delay $min_max -sort_by_slack \
                    -group_path_count 1 {*}$args] 0]
}

proc slack_of {path_end} {
  if {$path_end eq ""} {
    return ""
  }
  return [$path_end slack]
}

proc path_line {path_end} {
  if {$path_end eq ""} {
    return "none"
  }
  lassign [path_shape $path_end] logic buffers
  return [format "%-11s %8s %5d %7d %8s  %s -> %s" [end_unit $path_end] \
            [ns [$path_end slack]] $logic $buffers [ns [$path_end data_arrival_time]] \
            [signal_of [start_of $path_end]] [signal_of [end_of $path_end]]]
}

set path_header [format "%-11s %8s %5s %7s %8s  %s" unit slack logic buffers arrival \
                   "start -> end"]

# Full report of one path, found again from its pins
proc report_path {scene min_max start end file} {
  if {$start eq "" || $end eq ""} {
    return
  }
  if {[string first "/" [get_full_name $start]] < 0} {
    set from [get_ports [get_full_name $start]]
  } else {
    set from [get_cells -of_objects $start]
  }
  report_checks -scenes $scene -path_delay $min_max -fields {fanout slew} -digits 3 \
    -from $from -to $end >> $file
}

# =============================================================================
# As synthesized
# =============================================================================

# Synthesis leaves high-fanout nets unbuffered, so these figures are kept
# only to show the size of that effect.
foreach scene $scenes {
  set unbuffered_wns($scene) [slack_of [worst_path $scene max]]
}

# =============================================================================
# Fanout buffering
# =============================================================================

# Gain-based buffering without placement gives every net a realistic drive.
# The synthesis buffers are removed first, as the floorplan step does.
set block [ord::get_db_block]
set synthesized_cells [llength [$block getInsts]]
remove_buffers
set unbuffered_cells [llength [$block getInsts]]
repair_design -pre_placement -match_cell_footprint
set buffered_cells [llength [$block getInsts]]

# =============================================================================
# Area, registers and macros
# =============================================================================

# Flat synthesis keeps instance names for registers and macros only
set dbu        [expr {double([$block getDbUnitsPerMicron])}]
set cell_area  0.0
set sram_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {[$master getWidth] * [$master getHeight] / $dbu / $dbu}]
  set macro  [string match "RM_IHPSG13_*" [$master getName]]
  if {$macro} {
    set sram_area [expr {$sram_area + $area}]
  } else {
    set cell_area [expr {$cell_area + $area}]
  }

  set name [$inst getName]
  if {[string index $name 0] eq "_"} {
    continue
  }
  set unit [unit_of $name]
  if {![info exists register_count($unit)]} {
    set register_count($unit) 0
    set macro_count($unit) 0
    set macro_area($unit) 0.0
  }
  if {$macro} {
    incr macro_count($unit)
    set macro_area($unit) [expr {$macro_area($unit) + $area}]
  } elseif {[$master isSequential]} {
    incr register_count($unit)
  }
}

set cells [open $report_dir/sta_cells.txt w]
puts $cells [format "%-11s %9s %7s %12s" unit registers macros macro_um2]
foreach unit [lsort [array names register_count]] {
  puts $cells [format "%-11s %9d %7d %12.0f" $unit $register_count($unit) \
                 $macro_count($unit) $macro_area($unit)]
}
close $cells

# =============================================================================
# Setup, hold and SRAM paths per corner
# =============================================================================

set macros       [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
set macro_inputs {}
if {[llength $macros] > 0} {
  set macro_inputs [get_pins -of_objects $macros -filter "direction == input"]
}
set units        {}
set worst_pairs  {}
set worst_lines  {}
set margin_lines {}
set margin_seen  {}
set below_logic  0
set below_sram   0

foreach scene $scenes {
  set ends [setup_ends $scene]
  set wns($scene) [slack_of [lindex $ends 0]]
  set tns($scene) 0.0
  set failing($scene) 0

  # Endpoints by capturing unit, in slack order
  foreach path_end $ends {
    set slack [$path_end slack]
    set unit  [end_unit $path_end]
    set key   "$scene $unit"
    if {![info exists unit_wns($key)]} {
      set unit_wns($key) $slack
      set unit_tns($key) 0.0
      set unit_failing($key) 0
      set unit_ends($key) 0
      set unit_pairs($key) {}
      if {[lsearch -exact $units $unit] < 0} {
        lappend units $unit
      }
      if {$scene eq "slow"} {
        set unit_worst($unit) [list [start_pin $path_end] [$path_end pin]]
      }
    }
    incr unit_ends($key)
    if {$slack < 0} {
      set tns($scene) [expr {$tns($scene) + $slack}]
      set unit_tns($key) [expr {$unit_tns($key) + $slack}]
      incr failing($scene)
      incr unit_failing($key)
    }

    # Slow corner endpoints short of their margin, SRAM access paths apart
    if {$scene eq "slow" && $slack < $sram_margin * 1e-9} {
      set sram_path [expr {([string first "/" [end_of $path_end]] >= 0 &&
                            [string match "RM_IHPSG13_*" \
                               [get_property [get_cells -of_objects [$path_end pin]] ref_name]]) ||
                           ([string first "/" [start_of $path_end]] >= 0 &&
                            [string match "RM_IHPSG13_*" \
                               [get_property [get_cells -of_objects [start_pin $path_end]] ref_name]])}]
      if {$sram_path} {
        incr below_sram
      } elseif {$slack < $logic_margin * 1e-9} {
        incr below_logic
        set pair [register_pair $path_end]
        if {[llength $margin_seen] < $margin_pairs && [lsearch -exact $margin_seen $pair] < 0} {
          lappend margin_seen $pair
          lappend margin_lines [path_line $path_end]
        }
      }
    }

    # Distinct register pairs only, because one bus would fill the lists
    if {$scene eq "slow"} {
      set pair [register_pair $path_end]
      if {[llength $unit_pairs($key)] < $unit_paths &&
          [lsearch -exact $unit_pairs($key) $pair] < 0} {
        lappend unit_pairs($key) $pair
        lappend unit_lines($unit) [path_line $path_end]
      }
      if {[llength $worst_pairs] < $top_paths && [lsearch -exact $worst_pairs $pair] < 0} {
        lappend worst_pairs $pair
        lappend worst_lines [path_line $path_end]
      }
    }
  }

  set hold_ends [find_timing_paths -scenes $scene -path_delay min -sort_by_slack \
                   -group_path_count $max_ends -endpoint_path_count 1 -slack_max 0]
  set hold_failing($scene) [llength $hold_ends]
  set hold_at_macros($scene) 0
  foreach path_end $hold_ends {
    if {[string first "/" [end_of $path_end]] >= 0 &&
        [string match "RM_IHPSG13_*" [get_property [get_cells -of_objects [$path_end pin]] ref_name]]} {
      incr hold_at_macros($scene)
    }
  }
  set path_end [lindex $hold_ends 0]
  if {$path_end eq ""} {
    set path_end [worst_path $scene min]
  }
  set hold($scene) [slack_of $path_end]
  set hold_pins($scene) {}
  if {$path_end ne ""} {
    set hold_pins($scene) [list [start_pin $path_end] [$path_end pin]]
  }

  # SRAM access paths, launched by a macro or captured at a macro input
  # OpenSTA rejects an empty -from or -to list
  set sram_lines($scene) {}
  set sram_pins($scene) {}
  foreach direction {-from -to} objects [list $macros $macro_inputs] {
    set path_end ""
    if {[llength $objects] > 0} {
      set path_end [worst_path $scene max $direction $objects]
    }
    set sram_slack($scene$direction) [slack_of $path_end]
    lappend sram_lines($scene) [path_line $path_end]
    if {$path_end ne ""} {
      lappend sram_pins($scene) [list [start_pin $path_end] [$path_end pin]]
    }
  }
}

# Worst input path of every RAM wrapper, to show which macro inputs are
# driven through logic rather than straight from a register
set wrappers {}
foreach macro $macros {
  regsub {\.g_macros\..*$} [get_full_name $macro] {} wrapper
  lappend wrapper_macros($wrapper) $macro
  if {[lsearch -exact $wrappers $wrapper] < 0} {
    lappend wrappers $wrapper
  }
}
set wrapper_lines {}
foreach wrapper [lsort $wrappers] {
  set inputs [get_pins -of_objects $wrapper_macros($wrapper) -filter "direction == input"]
  lappend wrapper_lines [path_line [worst_path slow max -to $inputs]]
}

# =============================================================================
# Pass criteria
# =============================================================================

set failures {}
if {$port_count > 0} {
  lappend failures "$port_text paths from an input port to an output port, see $port_file"
}
foreach scene $scenes {
  if {$wns($scene) eq ""} {
    lappend failures "no setup path found at the $scene corner"
  } elseif {$wns($scene) < 0} {
    lappend failures "setup slack [ns $wns($scene)] ns at the $scene corner,\
                      $failing($scene) failing endpoints"
  }
}

# Hold is timed here with ideal clocks and before any clock tree exists, so
# it shows the hold time of the capture cells against the delay of the
# launch path, not the skew of a real tree. Negative hold fails the run as
# reported, and hold is timed again with the clock tree after layout.
foreach scene $scenes {
  if {$hold($scene) eq ""} {
    lappend failures "no hold path found at the $scene corner"
  } elseif {$hold($scene) < 0} {
    lappend failures "hold slack [ns $hold($scene)] ns at the $scene corner,\
                      $hold_failing($scene) failing endpoints, $hold_at_macros($scene) of them\
                      at macro inputs"
  }
}

if {[llength $macros] > 0} {
  foreach scene $scenes {
    foreach direction {-from -to} text {"from a macro" "to a macro input"} {
      set slack $sram_slack($scene$direction)
      if {$slack eq ""} {
        lappend failures "no SRAM access path $text found at the $scene corner"
      } elseif {$slack < $sram_margin * 1e-9} {
        lappend failures "SRAM access slack [ns $slack] ns $text at the $scene corner,\
                          below [format %.3f $sram_margin] ns"
      }
    }
  }
}

# =============================================================================
# Reports
# =============================================================================

set summary [open $report_dir/sta_summary.txt w]
puts $summary [format "%-6s %10s %9s %11s %8s %9s %8s %9s %9s" corner unbuffered \
                 wns tns failing hold failing sram_out sram_in]
foreach scene $scenes {
  puts $summary [format "%-6s %10s %9s %11s %8d %9s %8d %9s %9s" $scene \
                   [ns $unbuffered_wns($scene)] [ns $wns($scene)] [ns $tns($scene)] \
                   $failing($scene) [ns $hold($scene)] $hold_failing($scene) \
                   [ns $sram_slack($scene-from)] [ns $sram_slack($scene-to)]]
}
puts $summary ""
puts $summary "Times in ns at a $period ns period. SRAM access paths need\
               [format %.2f $sram_margin] ns of slack."
if {[llength $macros] == 0} {
  puts $summary "The netlist has no SRAM macros, so it has no SRAM access paths."
}
foreach scene $scenes {
  puts $summary "Hold, $scene corner: $hold_at_macros($scene) of the $hold_failing($scene)\
                 failing endpoints are SRAM macro inputs."
}
puts $summary "Paths from an input port to an output port: $port_text, besides\
               $allowed_count allowed from $reset_port to the ports it gates."
puts $summary "Cells: $synthesized_cells as synthesized, $unbuffered_cells without\
               synthesis buffers, $buffered_cells after fanout buffering."
puts $summary [format "Area after fanout buffering: %.0f um2 of standard cells,\
               %.0f um2 of SRAM macros." $cell_area $sram_area]
puts $summary ""
if {[llength $failures] == 0} {
  puts $summary "Result: pass"
} else {
  puts $summary "Result: fail"
  foreach failure $failures {
    puts $summary "  $failure"
  }
}
foreach scene $scenes {
  puts $summary ""
  puts $summary "SRAM access paths, $scene corner"
  puts $summary $path_header
  puts $summary [join $sram_lines($scene) "\n"]
}
puts $summary ""
puts $summary "Worst input path of each RAM wrapper, slow corner"
puts $summary $path_header
puts $summary [join $wrapper_lines "\n"]
close $summary

set margin [open $report_dir/sta_margin.txt w]
puts $margin "Slow corner endpoints below [format %.2f $logic_margin] ns of slack, SRAM access\
              paths apart: $below_logic."
puts $margin "SRAM access path endpoints below [format %.2f $sram_margin] ns of slack: $below_sram."
puts $margin ""
puts $margin "Register pairs below [format %.2f $logic_margin] ns, at most $margin_pairs"
puts $margin $path_header
puts $margin [join $margin_lines "\n"]
close $margin

set worst [open $report_dir/sta_worst_paths.txt w]
puts $worst $path_header
puts $worst [join $worst_lines "\n"]
close $worst

set by_unit [open $report_dir/sta_units.txt w]
puts $by_unit [format "%-11s %9s %11s %8s %9s %11s %8s %9s" unit slow_wns slow_tns failing \
                 fast_wns fast_tns failing endpoints]
foreach unit $units {
  set line [format "%-11s" $unit]
  foreach scene $scenes {
    set key "$scene $unit"
    if {[info exists unit_wns($key)]} {
      append line [format " %9s %11s %8d" [ns $unit_wns($key)] [ns $unit_tns($key)] \
                     $unit_failing($key)]
    } else {
      append line [format " %9s %11s %8s" - - -]
    }
  }
  append line [format " %9d" $unit_ends(slow $unit)]
  puts $by_unit $line
}
puts $by_unit ""
puts $by_unit $path_header
foreach unit $units {
  if {[info exists unit_lines($unit)]} {
    puts $by_unit [join $unit_lines($unit) "\n"]
  }
}
close $by_unit

set detail $report_dir/sta_paths.txt
close [open $detail w]
foreach unit $units {
  if {[info exists unit_worst($unit)]} {
    report_path slow max {*}$unit_worst($unit) $detail
  }
}
foreach scene $scenes {
  foreach pins $sram_pins($scene) {
    report_path $scene max {*}$pins $detail
  }
  report_path $scene min {*}$hold_pins($scene) $detail
}

# The run fails only now, so that every report is written
foreach failure $failures {
  puts "Error: $failure"
}
if {[llength $failures] > 0} {
  exit 1
}
