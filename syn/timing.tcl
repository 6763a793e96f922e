# The summary holds one "name value" line per figure and ends with
# "complete 1". The make rules read only the summary, so one cut short by an
# error fails them.
set stage $::env(NTW_STAGE)
# the block and a split bank are timed in OpenSTA alone, which has no database
# and no flow scripts
set sta_only [expr {$stage in {block bank}}]

# OpenSTA links an instance whose cell is in no library and no netlist as an
# empty black box, with a warning only, so a unit whose timing model is
# missing or misnamed would drop out of the block's paths and figures
proc check_linked {} {
  foreach inst [get_cells -hierarchical *] {
    if {[get_property $inst is_hierarchical]} {
      continue
    }
    set ref [get_property $inst ref_name]
    if {![info exists found($ref)]} {
      set found($ref) [llength [get_lib_cells -quiet */$ref]]
    }
    if {!$found($ref)} {
      error "no library cell or module $ref for [get_full_name $inst]"
    }
  }
}
if {!$sta_only} {
  source $::env(SCRIPTS_DIR)/load.tcl
}
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  # the reset net is not buffered yet, so only data pins are timed
  set sta_recovery_removal_checks_enabled 0
  # abc leaves nets that end at macros and flops unsized, so a driver of
  # a 96-macro address net is a minimum-size gate; the drivers are sized
  # as the floorplan step would, without placement or wires
  set mapped_wns [sta::worst_slack -max -corner [lindex $::env(CORNERS) 0]]
  repair_design
  # a sized flop can drive a macro data pin faster than the macro's hold
  # time with ideal clocks, so hold is repaired here as after clock tree
  # synthesis, with delay cells on those pins only
  repair_timing -hold -skip_pin_swap -skip_gate_cloning
} elseif {$stage eq "route"} {
  load_design 5_route.odb 5_route.sdc
  set_propagated_clock [all_clocks]
  # the reset net is buffered now, so its release is timed to every clear
  set sta_recovery_removal_checks_enabled 1
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
} elseif {$stage eq "block"} {
  # glue netlist with every unit as its timing model
  define_corners {*}$::env(CORNERS)
  foreach corner $::env(CORNERS) {
    foreach lib [concat $::env(${corner}_LIB_FILES) $::env(NTW_UNIT_MODELS_$corner)] {
      read_liberty -corner $corner $lib
    }
  }
  read_verilog $::env(NTW_GLUE_NETLIST)
  link_design $::env(DESIGN_NAME)
  check_linked
  read_sdc $::env(SDC_FILE)
  set sta_recovery_removal_checks_enabled 0
} elseif {$stage eq "bank"} {
  # glue netlist with every part as its sized netlist
  define_corners {*}$::env(CORNERS)
  foreach corner $::env(CORNERS) {
    foreach lib $::env(${corner}_LIB_FILES) {
      read_liberty -corner $corner $lib
    }
  }
  foreach netlist $::env(NTW_PART_NETLISTS) {
    read_verilog $netlist
  }
  read_verilog $::env(NTW_GLUE_NETLIST)
  link_design $::env(DESIGN_NAME)
  check_linked
  read_sdc $::env(SDC_FILE)
  set sta_recovery_removal_checks_enabled 0
} else {
  error "unknown NTW_STAGE $stage"
}

set report_stem [expr {$stage eq "route" ? "route" : "synth"}]
set summary [open $::env(REPORTS_DIR)/ntw_$report_stem.rpt w]
set paths [open $::env(REPORTS_DIR)/ntw_${report_stem}_paths.rpt w]

proc figure {name value} {
  puts $::summary "$name $value"
  puts "ntw $name $value"
}

# size
#
# A macro is a cell of the macro libraries. It has clock arcs, so it is among
# the registers, but it is not counted as a flop.
set cells 0
set macros 0
foreach lib $::env(ADDITIONAL_LIBS) {
  set macro_cell([file rootname [file tail $lib]]) 1
}
if {$stage eq "block"} {
  # each unit instance adds the figures of its unit run
  foreach entry $::env(NTW_UNIT_SUMMARIES) {
    lassign [split $entry =] unit_cell unit_summary
    set unit_file [open $unit_summary]
    while {[gets $unit_file line] >= 0} {
      set unit_figures($unit_cell,[lindex $line 0]) [lindex $line 1]
    }
    close $unit_file
  }
  # a unit model has clock arcs, so it is among the registers too
  set flops 0
  foreach inst [all_registers -edge_triggered -cells] {
    if {![info exists unit_figures([get_property $inst ref_name],flops)]} {
      incr flops
    }
  }
  foreach inst [get_cells -hierarchical *] {
    set ref [get_property $inst ref_name]
    if {[info exists unit_figures($ref,cells)]} {
      incr cells $unit_figures($ref,cells)
      incr macros $unit_figures($ref,macros)
      incr flops $unit_figures($ref,flops)
    } elseif {![get_property $inst is_hierarchical]} {
      incr cells
    }
  }
} elseif {$stage eq "bank"} {
  set flops 0
  foreach inst [all_registers -edge_triggered -cells] {
    if {![info exists macro_cell([get_property $inst ref_name])]} {
      incr flops
    }
  }
  foreach inst [get_cells -hierarchical *] {
    if {[get_property $inst is_hierarchical]} {
      continue
    }
    if {[info exists macro_cell([get_property $inst ref_name])]} {
      incr macros
    } else {
      incr cells
    }
  }
} else {
  set block [ord::get_db_block]
  set flops 0
  foreach inst [all_registers -edge_triggered -cells] {
    if {![info exists macro_cell([get_property $inst ref_name])]} {
      incr flops
    }
  }
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock]} {
      incr macros
    } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"
        && ![string match ENDCAP* [$master getType]]} {
      incr cells
    }
  }
}
figure cells $cells
figure macros $macros
figure flops $flops
if {$stage eq "synth"} {
  figure unsized_worst_[lindex $::env(CORNERS) 0] [format %.1f $mapped_wns]
}

# slack per corner, in ps
foreach corner $::env(CORNERS) {
  figure "setup_slack_$corner" [format %.1f [sta::worst_slack -max -corner $corner]]
  figure "hold_slack_$corner" [format %.1f [sta::worst_slack -min -corner $corner]]
}

# worst paths, with their depth in cells
#
# The setup section lists the slow corner's worst paths, and the hold section
# follows with the worst paths of each corner, so that a hold failure names
# its path.
set top [sta::top_instance]
proc path_line {path_end} {
  # pins run from the endpoint back to the clock source or input port
  set pins [[$path_end path] pins]
  set start_pin [lindex $pins end]
  if {[$start_pin instance] eq $::top && [llength $pins] > 1
      && [get_full_name $start_pin] eq "clk"} {
    set start_pin [lindex $pins end-1]
  }
  set end_pin [$path_end pin]
  set excluded [list $::top [$start_pin instance] [$end_pin instance]]
  set instances {}
  foreach pin $pins {
    set instance [$pin instance]
    if {$instance ni $excluded && $instance ni $instances} {
      lappend instances $instance
    }
  }
  return [format "%.1f %d %s %s" [expr {[$path_end slack] * 1e12}] [llength $instances] \
    [get_full_name $start_pin] [get_full_name $end_pin]]
}

puts $paths "slack_ps levels startpoint endpoint"
foreach path_end [find_timing_paths -path_delay max -corner [lindex $::env(CORNERS) 0] \
    -group_path_count 20 -endpoint_path_count 1 -sort_by_slack] {
  puts $paths [path_line $path_end]
}
puts $paths "corner hold_slack_ps levels startpoint endpoint"
foreach corner $::env(CORNERS) {
  foreach path_end [find_timing_paths -path_delay min -corner $corner \
      -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
    puts $paths "$corner [path_line $path_end]"
  }
}
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1 > \
  $::env(REPORTS_DIR)/ntw_${report_stem}_worst.rpt
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -corner $corner -group_path_count 1 -fields {fanout} -digits 1 >> \
    $::env(REPORTS_DIR)/ntw_${report_stem}_worst.rpt
}

# port budgets of a bank part
#
# A part's input to output path is timed against both 30% port budgets, which
# leaves it 40% of the period, although inside the bank it runs between flops
# of two other parts. The part gives the worst setup slack of every path that
# starts or ends at a register or macro, and lists its failing input to output
# paths, so that the split run can time those paths inside the bank instead.
set part_run [expr {$stage eq "synth" && [info exists ::env(NTW_PART)] && $::env(NTW_PART) ne ""}]
if {$part_run} {
  set budget [open $::env(REPORTS_DIR)/ntw_synth_budget.rpt w]
  puts $budget "corner slack_ps startpoint endpoint"
  foreach corner $::env(CORNERS) {
    foreach path_end [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
        -corner $corner -slack_max 0 -group_path_count 100000 -endpoint_path_count 1] {
      set pins [[$path_end path] pins]
      puts $budget [format "%s %.1f %s %s" $corner [expr {[$path_end slack] * 1e12}] \
        [get_full_name [lindex $pins end]] [get_full_name [$path_end pin]]]
    }
  }
  close $budget

  # The input to output paths are cut for the register figure. A search from
  # every register's clock pin took minutes on the larger parts, where the
  # exception is one timing update. Nothing after this point in a part's run
  # times a path.
  set has_registers [expr {[llength [all_registers -edge_triggered -data_pins]] > 0}]
  if {$has_registers} {
    set_false_path -from [all_inputs -no_clocks] -to [all_outputs]
  }
  foreach corner $::env(CORNERS) {
    figure "register_setup_slack_$corner" [format %.1f [sta::worst_slack -max -corner $corner]]
  }
}

# part paths that missed their port budgets, timed inside the split bank
#
# NTW_PART_BUDGETS pairs each part with its budget list, and the split's
# listing gives the part's module, whose name ends in the instance. Every
# output named in a list must be found and must have a timed path in the bank.
if {$stage eq "bank"} {
  set listing [open $::env(NTW_SPLIT_LISTING)]
  while {[gets $listing line] >= 0} {
    set instance_of([lindex $line 0]) [regsub {^.*\.} [lindex $line 1] {}]
  }
  close $listing
  set budget_worst $::env(REPORTS_DIR)/ntw_synth_budget_worst.rpt
  file delete $budget_worst
  foreach entry $::env(NTW_PART_BUDGETS) {
    lassign [split $entry =] part budget_file
    if {![info exists instance_of($part)]} {
      error "part $part is not in the split listing"
    }
    set instance $instance_of($part)
    set budget [open $budget_file]
    if {[gets $budget line] < 0 || $line ne "corner slack_ps startpoint endpoint"} {
      error "unparsed budget header in $budget_file"
    }
    set outputs {}
    while {[gets $budget line] >= 0} {
      if {[llength $line] != 4 || ![string is double -strict [lindex $line 1]]} {
        error "unparsed budget line in $budget_file: $line"
      }
      set output $instance/[lindex $line 3]
      if {$output ni $outputs} {
        lappend outputs $output
      }
    }
    close $budget
    if {[llength $outputs] == 0} {
      continue
    }
    set pins [get_pins $outputs]
    if {[llength $pins] != [llength $outputs]} {
      error "budget outputs of $instance not found in the bank"
    }
    foreach corner $::env(CORNERS) {
      set path_ends [find_timing_paths -through $pins -path_delay max -corner $corner \
        -group_path_count 1 -endpoint_path_count 1]
      if {[llength $path_ends] == 0} {
        error "no path through the budget outputs of $instance at $corner"
      }
      figure "budget_slack_${part}_$corner" [format %.1f [expr {[[lindex $path_ends 0] slack] * 1e12}]]
      report_checks -through $pins -path_delay max -corner $corner -fields {fanout} -digits 1 \
        >> $budget_worst
    }
  }
}

# sized netlist, which the model and a split bank's glue run read
if {$stage eq "synth"} {
  write_verilog $::env(RESULTS_DIR)/ntw_sized.v
}

# timing model of the unit for the block run, one library per corner
#
# With both corners loaded, write_timing_model -scene BC gives the BC slews but
# delays close to WC (415 ps in place of 197 ps for a flop to port arc), so
# each model is written by an OpenSTA run that loads only its own corner. A
# glue timed from its parts' netlists (a split bank) writes a model when it is
# given a model cell. This step only writes the scripts of those runs. The
# make rule starts them one at a time once this run has exited, because a
# large bank takes 4.7 GB in each OpenSTA run, and three copies side by side
# took the machine to its last 0.7 GB.
foreach corner $::env(CORNERS) {
  file delete $::env(RESULTS_DIR)/ntw_model_$corner.tcl $::env(RESULTS_DIR)/ntw_model_$corner.lib
}
set write_model [expr {$stage eq "synth" || ($sta_only && [info exists ::env(NTW_MODEL_CELL)])}]
if {[info exists ::env(NTW_WRITE_MODEL)] && !$::env(NTW_WRITE_MODEL)} {
  set write_model 0
}
if {$write_model} {
  set model_cell $::env(DESIGN_NAME)
  if {[info exists ::env(NTW_MODEL_CELL)]} {
    set model_cell $::env(NTW_MODEL_CELL)
  }
  if {$stage eq "synth"} {
    set model_netlist $::env(RESULTS_DIR)/ntw_sized.v
    set model_sdc $::env(RESULTS_DIR)/1_synth.sdc
  } elseif {$stage eq "bank"} {
    set model_netlist [concat $::env(NTW_PART_NETLISTS) $::env(NTW_GLUE_NETLIST)]
    set model_sdc $::env(SDC_FILE)
  } else {
    set model_netlist $::env(NTW_GLUE_NETLIST)
    set model_sdc $::env(SDC_FILE)
  }
  foreach corner $::env(CORNERS) {
    set model_script $::env(RESULTS_DIR)/ntw_model_$corner.tcl
    set script [open $model_script w]
    puts $script "define_corners $corner"
    set model_libs $::env(${corner}_LIB_FILES)
    if {$stage eq "block"} {
      lappend model_libs {*}$::env(NTW_UNIT_MODELS_$corner)
    }
    foreach lib $model_libs {
      puts $script "read_liberty -corner $corner $lib"
    }
    foreach netlist $model_netlist {
      puts $script "read_verilog $netlist"
    }
    puts $script "link_design $::env(DESIGN_NAME)"
    puts $script "read_sdc $model_sdc"
    # A unit's reset net is not buffered before layout, so its model, like
    # the unit run, times only data pins. With recovery checks on, rst_n took
    # the unbuffered net's delay to every clear as a setup time of 3.7 ns.
    puts $script "set sta_recovery_removal_checks_enabled 0"
    puts $script "write_timing_model -library_name ${model_cell}_$corner\
      -cell_name $model_cell $::env(RESULTS_DIR)/ntw_model_$corner.lib"
    close $script
  }
}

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
