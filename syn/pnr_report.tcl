# Figures of a finished unit layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Final parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "the extracted parasitics $spef are missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [open $::env(LPC_PNR_REPORT) w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count cells and macros
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
  }
}
puts $report "cells: $cells"
puts $report "macros: $macros"

# Core area
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $report "core area (um2): [format %.1f $core_area]"

# Worst setup and hold slack
puts $report "worst setup slack WC (ps): [format %.1f [sta::worst_slack -max -scene WC]]"
puts $report "worst hold slack BC (ps): [format %.1f [sta::worst_slack -min -scene BC]]"

# Name the worst endpoints of each check
# The pin list of a path runs back through the clock tree, so the start is
# the first register clock pin or input port on it.
set start_pins [dict create]
foreach pin [concat [all_registers -clock_pins] [all_inputs]] {
  dict set start_pins [get_full_name $pin] 1
}
proc list_paths {report label paths} {
  global start_pins
  puts $report "$label"
  foreach path_end $paths {
    set pins {}
    foreach pin [lreverse [[$path_end path] pins]] {
      lappend pins [get_full_name $pin]
    }
    set start [lindex $pins 0]
    foreach pin [lrange $pins 1 end] {
      if {[dict exists $start_pins $pin]} {
        set start $pin
        break
      }
    }
    set end [lindex $pins end]
    puts $report "path: [sta::format_time [$path_end slack] 1] $start $end"
  }
}
list_paths $report "worst setup paths WC:" [find_timing_paths -scenes WC -path_delay max \
  -group_path_count 5 -endpoint_path_count 1 -sort_by_slack]
list_paths $report "worst hold paths BC:" [find_timing_paths -scenes BC -path_delay min \
  -group_path_count 5 -endpoint_path_count 1 -sort_by_slack]

# Count routed nets
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
puts $report "routed nets: $routed"
puts $report "unrouted nets: [llength $unrouted]"
foreach name [lrange $unrouted 0 9] {
  puts $report "unrouted: $name"
}
puts $report "end of report"
close $report
