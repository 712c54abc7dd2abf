# Timing of the synthesized netlist after high-fanout buffering, as the flow repairs it before
# placement. make synth runs it once, after the unbuffered OpenSTA step.
# TOP, NETLIST, SDC_FILE, LEFS, WC_LIBS, BC_LIBS, DONT_USE, RC_FILE and REPORT_DIR come from make synth.
set report_dir $::env(REPORT_DIR)

# LIBRARIES AND DESIGN
foreach lef $::env(LEFS) {
  read_lef $lef
}
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)
source $::env(RC_FILE)
set_dont_use $::env(DONT_USE)

# CELLS BY HIERARCHY
# Cells and area summed by the first three levels of their instance path, before buffering. Names
# joined by dots come from flattened hierarchy and names joined by slashes from kept modules.
proc write_hierarchy {path} {
  set block [ord::get_db_block]
  set scale [expr {double([$block getDbUnitsPerMicron]) ** 2}]
  array set cells {}
  array set area {}
  foreach inst [$block getInsts] {
    set parts [split [$inst getName] "/."]
    set parent [join [lrange $parts 0 [expr {min([llength $parts] - 2, 2)}]] "/"]
    set master [$inst getMaster]
    set size [expr {[$master getWidth] * [$master getHeight] / $scale}]
    if {[info exists cells($parent)]} {
      incr cells($parent)
      set area($parent) [expr {$area($parent) + $size}]
    } else {
      set cells($parent) 1
      set area($parent) $size
    }
  }
  set out [open $path w]
  foreach parent [lsort [array names cells]] {
    puts $out [format "%s %d %.3f" [expr {$parent eq "" ? "." : $parent}] $cells($parent) $area($parent)]
  }
  close $out
}
write_hierarchy $report_dir/hierarchy.txt

# REPAIR
# ASAP7 sets no fanout limit, so the Liberty slew and capacitance limits decide where buffers go.
# Wires have no length before placement, so only pin loads count.
set before [sta::network_leaf_instance_count]
repair_design
set after [sta::network_leaf_instance_count]
set out [open $report_dir/buffered_cells.txt w]
puts $out "cells before $before"
puts $out "cells after $after"
close $out

# REPORTS
# Worst and total slack are taken over both corners, which for setup is the slow one and for hold
# the fast one.
set fields {fanout slew cap}
report_checks -path_delay max -scenes WC -group_path_count 400 -endpoint_path_count 1 -fields $fields \
  -no_line_splits -digits 1 > $report_dir/buffered_setup_paths.txt
report_checks -path_delay max -scenes WC -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 \
  -format end -digits 1 > $report_dir/buffered_setup_endpoints.txt
report_worst_slack -max -digits 1 > $report_dir/buffered_setup_wns.txt
report_tns -max -digits 1 > $report_dir/buffered_setup_tns.txt
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 -fields $fields \
  -no_line_splits -digits 1 > $report_dir/buffered_hold_paths.txt
report_worst_slack -min -digits 1 > $report_dir/buffered_hold_wns.txt
report_tns -min -digits 1 > $report_dir/buffered_hold_tns.txt

# MACRO INPUTS
# Every data and control input of a macro with less setup slack than the margin, so that a RAM
# input driven through a long path, or by one gate for all its tiles, shows before it fails.
set macro_margin 300
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set macro_pins [get_pins -of_objects $macros -filter "direction == input"]
set macro_inputs {}
foreach pin $macro_pins {
  if {![string match "*clk*" [get_property $pin lib_pin_name]]} {
    lappend macro_inputs $pin
  }
}
set out [open $report_dir/buffered_macro_pins.txt w]
puts $out "macros [llength $macros]"
puts $out "macro input pins [llength $macro_inputs]"
puts $out "margin $macro_margin"
close $out
report_checks -path_delay max -scenes WC -to $macro_inputs -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max $macro_margin -format end -digits 1 > $report_dir/buffered_macro_endpoints.txt
