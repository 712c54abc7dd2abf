# Both corners on the routed design, the registers and endpoints left untimed, and the nets left
# without wires.
set results $::env(PNR_RESULTS)

define_corners WC BC
foreach file $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $file
}
foreach file $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $file
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef -corner WC $results/6_final.spef
read_spef -corner BC $results/6_final.spef
set_propagated_clock [all_clocks]

# SLACK
# The scene slacks come in seconds. A check with no path at all prints none, which fails the run.
foreach {name check corner} {setup_wc max WC hold_bc min BC setup_bc max BC hold_wc min WC} {
  set slack [sta::worst_slack_scene [sta::find_scene $corner] $check]
  if {abs($slack) > 1} {
    puts "$name none"
  } else {
    puts "$name [format %.1f [expr {1e12 * $slack}]]"
  }
}

# CONSTRAINTS
# Every register must have a clock and every endpoint a requirement. A gated bank clock output
# takes no output delay because the bank's own run times it as its clock, so the outputs of the
# clock class in boundary.txt are left out of the endpoint count and listed apart.
set clock_outputs [dict create]
set handle [open $::env(PNR_BOUNDARY)]
while {[gets $handle line] >= 0} {
  if {[lindex $line 0] eq "output" && [lindex $line 1] eq "clock"} {
    dict set clock_outputs [lindex $line 2] 1
  }
}
close $handle
foreach {name flags} {unclocked {0 0 0 1 0 0 0} unconstrained {0 0 0 0 1 0 0}} {
  set count 0
  set parsed 1
  foreach error [sta::check_timing_cmd {*}$flags] {
    set objects [lrange $error 1 end]
    if {![regexp {There (?:is|are) ([0-9]+) } [lindex $error 0] -> stated] || $stated != [llength $objects]} {
      set parsed 0
    }
    foreach object $objects {
      regsub {\[[0-9]+\]$} $object {} base
      if {$name eq "unconstrained" && [dict exists $clock_outputs $base]} {
        puts "clock_output $object"
        continue
      }
      incr count
      puts "${name}_pin $object"
    }
  }
  puts "$name [expr {$parsed ? $count : "none"}]"
}

report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay min -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout cap slew}
report_checks -path_delay min

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted_net [$net getName]"
  }
}
puts "unrouted $unrouted"
