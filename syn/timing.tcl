# Pre-placement timing at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only, because the reset tree is not buffered yet
sta::set_recovery_removal_checks_enabled 0

# Leave out the paths that start at the reset synchronizer of the full build.
# Its output is one net of about 90,000 pins, which placement buffers, and
# before placement it puts a transition of over 100 ns on every data pin that
# the reset reaches (apb_pready and the register access). Those paths are timed
# after placement. The synchronizer is a kept module, so its flops are found
# by their full names.
if {$::env(DESIGN_NAME) == "lpc_top"} {
  set reset_flops {}
  foreach flop [all_registers -cells] {
    if {[regexp {^u_reset_sync(\.|\\?/)sync_q} [get_full_name $flop]]} {
      lappend reset_flops $flop
    }
  }
  if {[llength $reset_flops] == 0} {
    error "the reset synchronizer flops of lpc_top are not found"
  }
  set_false_path -from $reset_flops
}

set report [open $::env(LPC_TIMING_REPORT) w]

# Count cells and macros
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts $report "cells: $cells"
puts $report "macros: $macros"

# Worst and total slack
puts $report "worst setup slack (ps): [format %.1f [sta::worst_slack -max -scene WC]]"
puts $report "total negative setup slack (ps): [format %.1f [sta::total_negative_slack -max -scene WC]]"

# Worst paths
proc list_paths {report label paths} {
  puts $report "$label"
  foreach path_end $paths {
    # The pin list runs from the endpoint back to the clock port or input
    set pins [lreverse [[$path_end path] pins]]
    if {[llength $pins] > 1 && [get_full_name [lindex $pins 0]] == "clk"} {
      set pins [lrange $pins 1 end]
    }
    set start [get_full_name [lindex $pins 0]]
    set end [get_full_name [lindex $pins end]]
    puts $report "path: [sta::format_time [$path_end slack] 1] $start $end"
  }
}

list_paths $report "worst paths:" [find_timing_paths -scenes WC -path_delay max \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
list_paths $report "worst register paths:" [find_timing_paths -scenes WC -path_delay max \
  -from [all_registers] -to [all_registers] -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack]

# High-fanout nets
set fanout_limit 1000
set_max_fanout $fanout_limit [current_design]
with_output_to_variable fanout_text {
  report_check_types -max_fanout -violators
}
set fanout_lines {}
foreach line [split $fanout_text "\n"] {
  if {[regexp {^(\S+)\s+([0-9]+)\s+([0-9]+)\s} $line -> pin limit fanout] && $limit == $fanout_limit} {
    lappend fanout_lines "fanout: $fanout $pin"
  } elseif {[string match "*VIOLATED*" $line]} {
    lappend fanout_lines "unparsed fanout line: $line"
  }
}
puts $report "high fanout nets (above $fanout_limit pins): [sta::max_fanout_violation_count]"
foreach line $fanout_lines {
  puts $report $line
}
puts $report "end of report"
close $report

# Three worst paths in full
report_checks -scenes WC -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0 > $::env(LPC_TIMING_REPORT).paths
report_checks -scenes WC -path_delay max -from [all_registers] -to [all_registers] \
  -group_path_count 3 -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 \
  >> $::env(LPC_TIMING_REPORT).paths
