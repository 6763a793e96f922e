# asap7 libraries are in picoseconds
set clock_period 3125.0

# port budgets as fractions of the period
#
# inputs arrive 30% into the cycle at the latest, which covers the driving
# flop and the top-level wire, and outputs must be ready 30% before the edge
# for the receiver's wire and setup
#
# The minimum of both is the reference edge itself. A driving unit then holds
# its outputs at least as long as a receiving unit assumes of its inputs, so
# the two hold budgets of a path between units add up.
set input_max_fraction 0.30
set input_min_fraction 0.0
set output_max_fraction 0.30
set output_min_fraction 0.0

if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clock_period [get_ports clk]
} else {
  # combinational units are timed against a virtual clock of the same period
  create_clock -name clk -period $clock_period
}

# Only a block's rst_n, which enters the reset synchronizer, is asynchronous.
# A unit's rst_n is its own copy of the synchronized reset, driven by a flop
# in ntw_top, so it is timed as any other input.
set block_tops {ntw_top ntw_large ntw_small ntw_netlist_top}
set block_reset [expr {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) in $block_tops}]
set reset_ports {}
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {$block_reset && [get_full_name $port] eq "rst_n"} {
    lappend reset_ports $port
  } else {
    lappend data_inputs $port
  }
}

# a unit without flops gets the whole period between the flops around it
if {[llength [all_registers]] == 0} {
  set input_max_fraction 0.0
  set input_min_fraction 0.0
  set output_max_fraction 0.0
  set output_min_fraction 0.0
}

# In layout the capturing flops sit behind the clock tree, and an input delay
# from the ideal edge made nearly every input path miss hold there. The pnr
# rule sets NTW_LAUNCH_LATENCY, and once the tree is built syn/pnr_hold.tcl
# names its earliest sink in NTW_LAUNCH_PIN and reads this file again. The
# input delays then start at that pin's clock arrival, which stands for the
# launching unit's insertion delay at each corner. Synthesis keeps the ideal
# edge.
set launch_pin {}
if {[info exists ::env(NTW_LAUNCH_LATENCY)] && $::env(NTW_LAUNCH_LATENCY) eq "1"
    && [info exists ::env(NTW_LAUNCH_PIN)]} {
  set launch_pin [get_pins -quiet $::env(NTW_LAUNCH_PIN)]
  if {[llength $launch_pin] != 1} {
    error "launch pin $::env(NTW_LAUNCH_PIN) is not exactly one pin"
  }
}
# Both sides of a path between units take the unit's own earliest sink as the
# other unit's insertion delay, so the output delays share the reference.
set reference_args {}
if {[llength $launch_pin] > 0} {
  set reference_args [list -reference_pin $launch_pin]
}
set_input_delay -clock clk -max [expr {$clock_period * $input_max_fraction}] \
  {*}$reference_args $data_inputs
set_input_delay -clock clk -min [expr {$clock_period * $input_min_fraction}] \
  {*}$reference_args $data_inputs
set_output_delay -clock clk -max [expr {$clock_period * $output_max_fraction}] \
  {*}$reference_args [all_outputs]
set_output_delay -clock clk -min [expr {$clock_period * $output_min_fraction}] \
  {*}$reference_args [all_outputs]

# port drive and load
#
# Every input is driven by a mid-size buffer. Every output drives four buffer
# inputs (2.3 fF) and about 40 um of top-level wire (7.7 fF).
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 10.0 [all_outputs]

# reset
#
# The block's rst_n asserts asynchronously and is released by the reset
# synchronizer, so paths from that port are not timed. The release from each
# copy flop reaches its unit's clears through the unit's rst_n input, and
# routed timing checks it by recovery and removal.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
