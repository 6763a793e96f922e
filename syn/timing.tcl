# The summary holds one "name value" line per figure and ends with
# "complete 1". The make rules read only the summary, so one cut short by an
# error fails them.
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(NTW_STAGE)
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  # the reset net is not buffered yet, so only data pins are timed
  set sta_recovery_removal_checks_enabled 0
} elseif {$stage eq "route"} {
  load_design 5_route.odb 5_route.sdc
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
} else {
  error "unknown NTW_STAGE $stage"
}

set summary [open $::env(REPORTS_DIR)/ntw_$stage.rpt w]
set paths [open $::env(REPORTS_DIR)/ntw_${stage}_paths.rpt w]

proc figure {name value} {
  puts $::summary "$name $value"
  puts "ntw $name $value"
}

# size
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"
      && ![string match ENDCAP* [$master getType]]} {
    incr cells
  }
}
figure cells $cells
figure macros $macros
figure flops [llength [all_registers -edge_triggered]]

# slack per corner, in ps
foreach corner $::env(CORNERS) {
  figure "setup_slack_$corner" [format %.1f [sta::worst_slack -max -corner $corner]]
  figure "hold_slack_$corner" [format %.1f [sta::worst_slack -min -corner $corner]]
}

# worst setup paths at the slow corner, with their depth in cells
puts $paths "slack_ps levels startpoint endpoint"
set path_ends [find_timing_paths -path_delay max -corner [lindex $::env(CORNERS) 0] \
  -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
set top [sta::top_instance]
foreach path_end $path_ends {
  # pins run from the endpoint back to the clock source or input port
  set pins [[$path_end path] pins]
  set start_pin [lindex $pins end]
  if {[$start_pin instance] eq $top && [llength $pins] > 1
      && [get_full_name $start_pin] eq "clk"} {
    set start_pin [lindex $pins end-1]
  }
  set end_pin [$path_end pin]
  set excluded [list $top [$start_pin instance] [$end_pin instance]]
  set instances {}
  foreach pin $pins {
    set instance [$pin instance]
    if {$instance ni $excluded && $instance ni $instances} {
      lappend instances $instance
    }
  }
  puts $paths [format "%.1f %d %s %s" [expr {[$path_end slack] * 1e12}] [llength $instances] \
    [get_full_name $start_pin] [get_full_name $end_pin]]
}
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1 > \
  $::env(REPORTS_DIR)/ntw_${stage}_worst.rpt

# routing
if {$stage eq "route"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  figure unrouted_nets $unrouted
}

figure complete 1
close $summary
close $paths
