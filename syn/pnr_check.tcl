# ============================================================================
# pnr_check.tcl : sign-off checks of one routed block
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set design      $::env(DESIGN_NAME)
set report_file $::env(REPORTS_DIR)/pnr_check.rpt
set drc_file    $::env(REPORTS_DIR)/5_route_drc.rpt
set spef_file   $::env(RESULTS_DIR)/6_final.spef

set failed {}

# ============================================================================
# Parasitics and clocks
# ============================================================================

if { [file exists $spef_file] } {
  read_spef $spef_file
  set parasitics "extracted (6_final.spef)"
} else {
  lappend failed "no extracted parasitics"
  set parasitics "missing"
}
set_propagated_clock [all_clocks]

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is open
set open_nets 0
set open_names {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr open_nets
    if { [llength $open_names] < 10 } {
      lappend open_names [$net getName]
    }
  }
}
if { $open_nets > 0 } {
  lappend failed "$open_nets nets not routed"
}

# The router writes one violation record per line starting with "violation"
if { [file exists $drc_file] } {
  set drc_count 0
  set in [open $drc_file r]
  while { [gets $in line] >= 0 } {
    if { [string match "violation type:*" [string trim $line]] } {
      incr drc_count
    }
  }
  close $in
  if { $drc_count > 0 } {
    lappend failed "$drc_count router DRC violations"
  }
} else {
  set drc_count missing
  lappend failed "no router DRC report"
}

# ============================================================================
# Constraints
# ============================================================================

# Every data port must carry a minimum and a maximum delay in the
# constraints that the flow carried to the routed design
set delays {}
set in [open $::env(RESULTS_DIR)/6_final.sdc r]
while { [gets $in line] >= 0 } {
  if { [regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports (\{[^\}]+\}|\S+)\]} \
      $line -> direction min_max port] } {
    dict set delays "[string trim $port "{} "] $min_max" 1
  }
}
close $in
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set bare_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if { $name in $clock_ports } {
    continue
  }
  foreach min_max {min max} {
    if { ![dict exists $delays "$name $min_max"] } {
      lappend bare_ports "$name ($min_max)"
    }
  }
}
set clock_period [get_property [get_clocks core_clk] period]

# ============================================================================
# Timing at both corners
# ============================================================================

# Setup and recovery are checked as max paths, hold and removal as min paths
foreach corner {WC BC} {
  set setup($corner) [sta::worst_slack -max -corner $corner]
  set hold($corner)  [sta::worst_slack -min -corner $corner]
  if { $setup($corner) < 0 } {
    lappend failed "setup slack [format %.1f $setup($corner)] ps at $corner"
  }
  if { $hold($corner) < 0 } {
    lappend failed "hold slack [format %.1f $hold($corner)] ps at $corner"
  }
}
if { [llength $bare_ports] > 0 } {
  lappend failed "[llength $bare_ports] port delays missing"
}

# ============================================================================
# Report
# ============================================================================

set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    incr macros
  } elseif { ![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}
set die [$block getDieArea]
set die_um [format "%.1f x %.1f" [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]

set out [open $report_file w]
puts $out "design             $design"
puts $out "clock period ps    [format %.0f $clock_period]"
puts $out "cells              $cells"
puts $out "macros             $macros"
puts $out "die um             $die_um"
puts $out "parasitics         $parasitics"
puts $out "unrouted nets      $open_nets"
puts $out "router DRC         $drc_count"
puts $out "ports without delay [llength $bare_ports]"
foreach corner {WC BC} {
  puts $out "setup WNS ps $corner    [format %.1f $setup($corner)]"
  puts $out "hold WNS ps $corner     [format %.1f $hold($corner)]"
}
if { [llength $open_names] > 0 } {
  puts $out "open nets, first   [join $open_names { }]"
}
if { [llength $bare_ports] > 0 } {
  puts $out "bare ports, first  [join [lrange $bare_ports 0 9] { }]"
}
if { [llength $failed] == 0 } {
  puts $out "result             pass"
} else {
  puts $out "result             FAIL: [join $failed {, }]"
}
close $out

report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1 \
  > $::env(REPORTS_DIR)/pnr_paths.rpt
report_checks -path_delay min -corner BC -fields {fanout cap slew} -digits 1 \
  >> $::env(REPORTS_DIR)/pnr_paths.rpt
