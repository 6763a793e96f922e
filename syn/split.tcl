# Splits an elaborated design at the instances of its top into one design per
# instance and a glue design with every instance as a black box.
#
# The elaborated design has one module per instance, named
# module$top.path, so each part keeps the parameters its parent gives it,
# type parameters included. A part is named after its module, or after its
# module and instance where the parent has more than one instance of the
# module (ntw_fifo_snoop_defer). The parts found must be exactly those of
# NTW_SPLIT_PARTS.
yosys -import

set top $::env(NTW_SPLIT_TOP)
set out_dir $::env(NTW_SPLIT_DIR)
read_rtlil $::env(NTW_SPLIT_INPUT)
design -save elaborated

# instances of the top
#
# Every instance below the top is named module$top.path. An instance inside a
# generate block of the top has a path of more than one name too, so a child
# is told from a grandchild by whether some leading part of its path is itself
# an instance.
set paths {}
foreach module [tee -q -s result.string select -list-mod =*] {
  if {[regexp "^(\\w+)\\\$$top\\.(\[\\w.\\\[\\\]\]+)\$" $module -> source path]} {
    lappend paths [list $module $source $path]
    set is_instance($path) 1
  }
}
set children {}
foreach entry $paths {
  lassign $entry module source path
  set scopes [split $path .]
  set nested 0
  for {set depth 1} {$depth < [llength $scopes]} {incr depth} {
    if {[info exists is_instance([join [lrange $scopes 0 [expr {$depth - 1}]] .])]} {
      set nested 1
    }
  }
  if {!$nested} {
    lappend children [list $module $source [lindex $scopes end]]
  }
}
foreach child $children {
  lassign $child module source instance
  incr source_count($source)
}
set parts {}
foreach child $children {
  lassign $child module source instance
  if {$source_count($source) > 1} {
    set part ${source}_[regsub {^u_} $instance {}]
  } else {
    set part $source
  }
  set part_of($module) $part
  lappend parts $part
}

set expected [lsort $::env(NTW_SPLIT_PARTS)]
if {[lsort $parts] ne $expected} {
  error "parts of $top are [lsort $parts], expected $expected"
}

# one design per part
foreach module [array names part_of] {
  design -load elaborated
  hierarchy -top $module
  yosys rename $module $part_of($module)
  write_rtlil $out_dir/$part_of($module).rtlil
}

# glue, with each part a black box of its own name
design -load elaborated
foreach module [array names part_of] {
  blackbox $module
  yosys rename $module $part_of($module)
  chtype -map $module $part_of($module) $top
}
hierarchy -top $top
write_rtlil $out_dir/glue.rtlil

set listing [open $out_dir/parts.txt w]
foreach module [lsort [array names part_of]] {
  puts $listing "$part_of($module) $module"
}
close $listing
