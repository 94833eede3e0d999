# Module names for the kept hierarchy

# Rename each module that slang names after its first instance back to its
# source name, where that name is unique, so that SYNTH_KEEP_MODULES and the
# area table can use plain names
set lpc_modules [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]
set lpc_counts [dict create]
foreach module $lpc_modules {
  dict incr lpc_counts [lindex [split $module "\$"] 0]
}
foreach module $lpc_modules {
  set base [lindex [split $module "\$"] 0]
  if { $base ne $module && [dict get $lpc_counts $base] == 1 &&
       ![rtlil::has_attr -mod $module blackbox] } {
    yosys rename $module $base
    yosys chtype -map $module $base
  }
}

# Keep each parameter set of a module that has several
# slang names every set after its first instance, so each one is renamed to
# its source name and a number, in the order of those names, and kept.
if {[info exists ::env(LPC_KEEP_VARIANTS)]} {
  foreach base $::env(LPC_KEEP_VARIANTS) {
    set number 0
    foreach module [lsort $lpc_modules] {
      if {[lindex [split $module "\$"] 0] ne $base} {
        continue
      }
      if {$module eq $base || [dict get $lpc_counts $base] == 1} {
        yosys setattr -mod -set keep_hierarchy 1 $base
        continue
      }
      incr number
      yosys rename $module ${base}_$number
      yosys chtype -map $module ${base}_$number
      yosys setattr -mod -set keep_hierarchy 1 ${base}_$number
    }
  }
}

# Strip the parameters of the black boxes
# A unit that is laid out alone and placed as a macro is read from its
# abstract, which has no parameters, so the instances of its black box must
# not carry any.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach block $::env(SYNTH_BLACKBOXES) {
    set cells [tee -q -s result.string dump t:$block]
    foreach {match name} [regexp -all -inline {parameter \\(\S+)} $cells] {
      yosys setparam -unset $name t:$block
    }
  }
}
