# Both corners on the routed design, and the nets left without wires.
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
