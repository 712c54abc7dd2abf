# 480 MHz, in picoseconds as the ASAP7 libraries are
set period 2083
create_clock -name clk -period $period [get_ports clk]

# A bank takes clk through its clock gate and clk_free straight from the clock of bt_l2. Where a
# unit has the port, clk_free is a clock of the same period and edges, and the paths between the
# two clocks are timed.
if {[llength [get_ports -quiet clk_free]] > 0} {
  create_clock -name clk_free -period $period [get_ports clk_free]
}

# BOUNDARY BUDGETS
# A path between two units is split at the port. Where one side has only a register behind the
# port, the other side may take 70% of the period, and where both sides have logic each takes
# half. Inputs and outputs on a path that crosses the unit through logic alone share 60% of the
# period between the two neighbours, so the unit keeps 40% for its own part.
set register_side [expr {0.7 * $period}]
set logic_side [expr {0.5 * $period}]
set through_side [expr {0.3 * $period}]

# The minimum delays give no credit for the neighbour's clock-to-output time or clock skew, so
# hold is met at every port with the launching register placed right at the boundary.
set input_min 0
set output_min 0

# REFERENCE LEAF
# Port delays count from the clock at one leaf register of the unit, not from the clock port.
# The neighbours' registers sit at the leaves of the same balanced tree, and timed from the
# port a 0 ps minimum delay charged the whole insertion delay of the unit's own tree (about
# 300 ps at WC) to every input as hold, which bt_axi could not repair. Before clock tree
# synthesis the leaf clock is ideal, so the budgets are the same as from the port.
# The reference is taken from a register that reaches an output through logic alone, because
# the floorplan removes registers that drive nothing, and a removed reference pin crashed STA.
set leaf_clocks [all_registers -clock clk -clock_pins -edge_triggered]
set reference {}
if {[llength $leaf_clocks] > 0} {
  set live [dict create]
  foreach cell [get_fanin -to [all_outputs] -flat -only_cells] {
    dict set live [get_full_name $cell] 1
  }
  set reference [list -reference_pin [lindex $leaf_clocks 0]]
  foreach pin $leaf_clocks {
    if {[dict exists $live [get_full_name [get_cells -of_objects $pin]]]} {
      set reference [list -reference_pin $pin]
      break
    }
  }
}

# PORT CLASSES
# The class file is written from the elaborated RTL by syn/pnr/boundary.py for this run. The
# flow reads copies of this file from its results folder, so the path comes from config.mk.
set classes [dict create]
set through_ports [dict create]
set handle [open $::env(PNR_BOUNDARY)]
while {[gets $handle line] >= 0} {
  set words [split $line " "]
  switch [lindex $words 0] {
    input -
    output { dict set classes [lindex $words 2] [lindex $words 1] }
    through {
      foreach name [lrange $words 1 end] { dict set through_ports $name 1 }
    }
  }
}
close $handle

proc port_base {name} {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

set input_ports [all_inputs -no_clocks]
foreach port $input_ports {
  set base [port_base [get_full_name $port]]
  if {![dict exists $classes $base]} {
    error "constraints.sdc: input $base has no class in boundary.txt"
  }
  if {[dict exists $through_ports $base]} {
    set delay $through_side
  } elseif {[dict get $classes $base] eq "register"} {
    set delay $register_side
  } else {
    set delay $logic_side
  }
  set_input_delay -clock clk {*}$reference -max $delay $port
  set_input_delay -clock clk {*}$reference -min $input_min $port
}

# A gated bank clock leaves the glue of bt_l2 as the clock of its bank, and the bank's own run
# times it as its clock, so it takes no output delay here.
foreach port [all_outputs] {
  set base [port_base [get_full_name $port]]
  if {![dict exists $classes $base]} {
    error "constraints.sdc: output $base has no class in boundary.txt"
  }
  if {[dict get $classes $base] eq "clock"} {
    continue
  }
  if {[dict exists $through_ports $base]} {
    set delay $through_side
  } elseif {[dict get $classes $base] eq "register"} {
    set delay $register_side
  } else {
    set delay $logic_side
  }
  set_output_delay -clock clk {*}$reference -max $delay $port
  set_output_delay -clock clk {*}$reference -min $output_min $port
}

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 3.898 [all_outputs]
