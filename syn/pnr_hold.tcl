# Hold repair may take more than the resizer's default limit of buffers (a
# fifth of the instances) on a pin-bound unit, whose die is large for its
# cells, so the limit is raised.
rename repair_timing_helper ntw_repair_timing_helper

# the flow clears SDC_FILE before clock tree synthesis
set ::ntw_constraint_file [file join [file dirname [file normalize [info script]]] constraint.sdc]

# inputs launched behind a clock tree
#
# Once the tree is built, its earliest sink becomes the reference of the input
# delays (NTW_LAUNCH_PIN in the constraint file), before any timing repair. The
# constraint file is read again for that, which keeps the clock propagated.
proc ntw_launch_from_tree {} {
  if {![info exists ::env(NTW_LAUNCH_LATENCY)] || $::env(NTW_LAUNCH_LATENCY) ne "1"} {
    return
  }
  if {[llength [get_ports -quiet clk]] == 0 || [llength [all_registers -clock_pins]] == 0} {
    return
  }
  sta::with_output_to_variable latency_report {
    report_clock_latency -clocks [get_clocks clk]
  }
  set launch_pin {}
  foreach line [split $latency_report "\n"] {
    if {[regexp {^\s*-?[0-9.]+\s+network latency (\S+)\s*$} $line -> launch_pin]} {
      break
    }
  }
  if {$launch_pin eq ""} {
    error "no earliest clock sink in the clock latency report"
  }
  set ::env(NTW_LAUNCH_PIN) $launch_pin
  read_sdc $::ntw_constraint_file
  set_propagated_clock [all_clocks]
  puts "input delays start at the clock of $launch_pin"
  report_clock_latency -clocks [get_clocks clk]
}

proc repair_timing_helper {args} {
  ntw_launch_from_tree
  ntw_repair_timing_helper -max_buffer_percent 100 {*}$args
}
