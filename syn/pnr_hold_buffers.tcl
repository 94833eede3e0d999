# Hold buffers for lpc_data_buf

# Free the platform's hold buffers (HB1xp67 to HB4xp67) for the hold repair
# of CTS and global routing. Every RAM write-data pin that a port feeds
# starts about 60 to 75 ps short of hold at the fast corner, because the
# macros need 50 ps, and with BUFx2 alone the CTS repair stopped at its
# buffer limit. The platform shuts these cells out only through its pattern
# for fractional-drive cells, so the list is expanded to names without them.
set dont_use {}
foreach pattern $::env(DONT_USE_CELLS) {
  foreach cell [get_lib_cells -quiet $pattern] {
    set name [get_name $cell]
    if {![string match HB*xp67_ASAP7_* $name]} {
      lappend dont_use $name
    }
  }
}
if {[llength $dont_use] == 0} {
  error "lpc hold buffers: no cell matches DONT_USE_CELLS ($::env(DONT_USE_CELLS))"
}
set ::env(DONT_USE_CELLS) [lsort -unique $dont_use]
puts "lpc hold buffers: [llength $::env(DONT_USE_CELLS)] cells kept out, hold buffers HB*xp67 allowed"
