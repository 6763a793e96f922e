# asap7 libraries are in picoseconds
set clock_period 3125.0

# port budgets as fractions of the period
#
# inputs arrive 30% into the cycle at the latest, which covers the driving
# flop and the top-level wire, and 5% at the earliest (a flop with no logic)
# outputs must be ready 30% before the edge for the receiver's wire and setup;
# the receiving flop's hold is taken by its own clock tree, so the minimum is 0
set input_max_fraction 0.30
set input_min_fraction 0.05
set output_max_fraction 0.30
set output_min_fraction 0.0

if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clock_period [get_ports clk]
} else {
  # combinational units are timed against a virtual clock of the same period
  create_clock -name clk -period $clock_period
}

set reset_ports [get_ports -quiet rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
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
if {[llength $launch_pin] > 0} {
  set_input_delay -clock clk -max [expr {$clock_period * $input_max_fraction}] \
    -reference_pin $launch_pin $data_inputs
  set_input_delay -clock clk -min [expr {$clock_period * $input_min_fraction}] \
    -reference_pin $launch_pin $data_inputs
} else {
  set_input_delay -clock clk -max [expr {$clock_period * $input_max_fraction}] $data_inputs
  set_input_delay -clock clk -min [expr {$clock_period * $input_min_fraction}] $data_inputs
}
set_output_delay -clock clk -max [expr {$clock_period * $output_max_fraction}] [all_outputs]
set_output_delay -clock clk -min [expr {$clock_period * $output_min_fraction}] [all_outputs]

# reset
#
# rst_n asserts asynchronously and is released through a reset synchronizer,
# so paths from the port are not timed. Recovery and removal from the
# synchronizer flop are timed once the reset net has been buffered, which is
# after placement.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
