# Lena-PMC timing constraints

# Core clock, 360 MHz in ps
set clk_period 2778
set clk_port [get_ports clk]
create_clock -name core_clk -period $clk_period $clk_port

# Clock uncertainty
# Setup keeps 50 ps for PLL jitter. Hold keeps 20 ps for skew that the
# ideal clock before placement does not show.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Reference pin of the port delays
# Every port delay is taken from the clock pin of one register of the block
# rather than from the clock port. The neighbours that launch and capture at
# the ports hang on the same balanced clock tree, so after CTS their clock
# arrives with the latency of the block's own registers. Before CTS the pin
# sees the ideal clock, and the delays are those of the clock edge.
set reference_names {}
foreach pin [all_registers -clock_pins] {
  lappend reference_names [get_full_name $pin]
}
if {[llength $reference_names] == 0} {
  error "the block has no register to take the port delays from"
}
set reference_pin [get_pins [lindex [lsort $reference_names] 0]]

# Ports by name and direction
proc lpc_ports {pattern direction} {
  set result {}
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] == $direction} {
      lappend result $port
    }
  }
  return $result
}

# Set a maximum delay on a port group, keeping the minimum delays below.
# A unit synthesized alone may have no port of a group.
proc lpc_port_delays {inputs outputs max_delay} {
  global reference_pin
  if {[llength $inputs] > 0} {
    set_input_delay -max $max_delay -clock core_clk -reference_pin $reference_pin $inputs
    set_input_delay -min 20 -clock core_clk -reference_pin $reference_pin $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $max_delay -clock core_clk -reference_pin $reference_pin $outputs
    set_output_delay -min -10 -clock core_clk -reference_pin $reference_pin $outputs
  }
}

# Host channels and every other port
# The link layer launches and captures every host channel (valid, payload
# and credit) in flops beside the block, so 30% of the cycle (833 ps) is
# left for its clock-to-q, setup and the route on either side. A unit
# synthesized alone gets the same budget on its own ports, because its
# neighbours register what they send and receive.
set_input_delay -max 833 -clock core_clk -reference_pin $reference_pin [all_inputs -no_clocks]
set_output_delay -max 833 -clock core_clk -reference_pin $reference_pin [all_outputs]
# The fastest launch is an ASAP7 flop clock-to-q at the fast corner with no
# wire (about 20 ps). The capture flop hold time is about 10 ps, which a
# negative minimum output delay expresses.
set_input_delay -min 20 -clock core_clk -reference_pin $reference_pin [all_inputs -no_clocks]
set_output_delay -min -10 -clock core_clk -reference_pin $reference_pin [all_outputs]

# Media AXI ports
# A DDR5 subchannel controller sits on the far side of the floorplan and
# may drive READY from a queue-full compare, so 40% of the cycle (1111 ps)
# goes to the controller and the route.
lpc_port_delays [lpc_ports media_* input] [lpc_ports media_* output] 1111

# APB and interrupt
# The APB interconnect decodes PSEL and muxes PRDATA combinationally, so
# half the cycle (1389 ps) is kept outside the block. The interrupt goes
# to a synchronizer in the interrupt controller and gets the same budget.
lpc_port_delays [lpc_ports apb_* input] [concat [lpc_ports apb_* output] [lpc_ports irq output]] 1389

# Reset
# At lpc_top, rst_n asserts asynchronously and only reaches lpc_reset_sync,
# whose flops take it on their asynchronous pins, so the path from the port
# is false there. Every other unit gets the synchronized reset on its rst_n
# port, launched by a synchronizer flop, so the port keeps the default
# budget above and the recovery and removal checks of the unit's reset tree
# are timed in its layout.
if {$::env(DESIGN_NAME) in {lpc_top lpc_reset_sync}} {
  set_false_path -from [get_ports rst_n]
}

# Drive and load
# A BUFx2 drives every input, and every output sees about four gate inputs
# of wire and pin load (4 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
