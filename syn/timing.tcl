# ============================================================================
# timing.tcl : netlist size and worst setup paths per unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set design      $::env(DESIGN_NAME)
set report_file $::env(REPORTS_DIR)/timing.rpt
set paths_file  $::env(REPORTS_DIR)/timing_paths.rpt
set group_count 10

# Only the worst endpoints are walked, to keep the report short on large
# units. The failing endpoint total comes from the timer.
set path_limit  5000

# ============================================================================
# Helpers
# ============================================================================

# Unit of an instance or pin, the first level below the core
proc unit_of { name } {
  global design
  if { $design eq "mqv_core" && [regexp {^(u_[A-Za-z0-9_]+)[/.]} $name -> unit] } {
    return $unit
  }
  return $design
}

# Cells passed between launch and capture, the launching flop excluded
proc path_levels { path } {
  set outputs 0
  set points [get_property $path points]
  foreach point $points {
    if { [get_property [get_property $point pin] direction] == "output" } {
      incr outputs
    }
  }
  set first [get_full_name [get_property [lindex $points 0] pin]]
  if { [llength [get_ports -quiet $first]] == 0 } {
    incr outputs -1
  }
  return $outputs
}

# Register or port name without bit index, flop suffix or pin
proc bus_name { name } {
  regsub {\$_[A-Za-z0-9_]+_/[A-Z]+$} $name {} name
  regsub {/[A-Za-z_]+(\[[0-9]+\])?$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# ============================================================================
# Totals
# ============================================================================

set setup_wns [sta::worst_slack -max -corner WC]
set setup_tns [sta::total_negative_slack -max -corner WC]
set hold_wns  [sta::worst_slack -min -corner BC]
set setup_fails [sta::endpoint_violation_count max]

# ============================================================================
# Size per unit
# ============================================================================

set units {}
foreach inst [[ord::get_db_block] getInsts] {
  set unit [unit_of [$inst getName]]
  if { ![info exists cells($unit)] } {
    set cells($unit) 0
    set flops($unit) 0
    set macros($unit) 0
    lappend units $unit
  }
  incr cells($unit)
  if { [[$inst getMaster] isBlock] } {
    incr macros($unit)
  }
}
foreach flop [all_registers -edge_triggered -cells] {
  incr flops([unit_of [get_full_name $flop]])
}
set units [lsort $units]

# ============================================================================
# Worst setup path per endpoint at the slow corner
# ============================================================================

# Path handles do not survive a later timing command, so each path is
# reduced to text here: the worst of every unit, and the worst path of each
# of its worst start and end register pairs, failing or not
set ends 0
foreach path [find_timing_paths -path_delay max -corner WC -sort_by_slack \
  -group_path_count $path_limit -endpoint_path_count 1] {
  incr ends
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  set unit  [unit_of $end]
  if { ![info exists worst($unit)] } {
    set worst($unit) [list $slack [path_levels $path] $start $end]
    set fails($unit) 0
    set pairs($unit) {}
  }
  if { $slack < 0 } {
    incr fails($unit)
  }
  set key "[bus_name $start] [bus_name $end]"
  if { ![info exists pair_ends($unit,$key)] } {
    if { [llength $pairs($unit)] >= $group_count } {
      continue
    }
    set pair_ends($unit,$key) 0
    lappend pairs($unit) $key
    set pair_worst($unit,$key) [list $slack [path_levels $path] $start $end]
  }
  incr pair_ends($unit,$key)
}

# ============================================================================
# Report
# ============================================================================

set out [open $report_file w]
puts $out "design          $design"
puts $out "clock period ps [format %.0f [get_property [get_clocks core_clk] period]]"
puts $out "setup WNS ps    [format %.1f $setup_wns] (WC)"
puts $out "setup TNS ps    [format %.1f $setup_tns] (WC)"
puts $out "hold WNS ps     [format %.1f $hold_wns] (BC)"
puts $out "failing ends    $setup_fails (WC)"

puts $out "\nSize and worst setup path per unit (slack in ps at WC, fails among the worst $ends ends)"
puts $out [format "%-18s %8s %7s %6s %8s %6s %4s  %s" unit cells flops macros slack fails lvl \
  "start -> end"]
foreach unit $units {
  set slack -
  set levels -
  set fail_count 0
  set text -
  if { [info exists worst($unit)] } {
    lassign $worst($unit) slack levels start end
    set slack [format %.1f $slack]
    set fail_count $fails($unit)
    set text "$start -> $end"
  }
  puts $out [format "%-18s %8d %7d %6d %8s %6d %4s  %s" $unit $cells($unit) $flops($unit) \
    $macros($unit) $slack $fail_count $levels $text]
}

foreach unit $units {
  if { ![info exists pairs($unit)] || [llength $pairs($unit)] == 0 } {
    continue
  }
  puts $out "\nWorst paths ending in $unit, one per register pair"
  puts $out [format "%8s %4s %6s  %-60s  %s" slack lvl ends start end]
  foreach key $pairs($unit) {
    lassign $pair_worst($unit,$key) slack levels start end
    puts $out [format "%8.1f %4d %6d  %-60s  %s" $slack $levels $pair_ends($unit,$key) \
      $start $end]
  }
}
close $out

# Detail of the worst path of every unit and of the worst hold path
set out [open $paths_file w]
close $out
foreach unit $units {
  if { [info exists worst($unit)] } {
    report_checks -path_delay max -corner WC -to [lindex $worst($unit) 3] \
      -fields {fanout cap slew} -digits 1 >> $paths_file
  }
}
report_checks -path_delay min -corner BC -fields {fanout cap slew} -digits 1 >> $paths_file
