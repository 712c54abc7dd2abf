# Timing of the synthesized netlist with OpenSTA, before placement and without wires.
# make synth runs it once per corner: setup with the slow libraries, hold with the fast ones.
# TOP, NETLIST, LIBS, SDC_FILE, CHECK (setup or hold) and REPORT_DIR come from make synth.
set check $::env(CHECK)
set report_dir $::env(REPORT_DIR)

# LIBRARIES AND DESIGN
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)

# REPORTS
# The path report holds many more paths than the summary shows, because every path inside a bank
# is found four times and the summary folds them. The endpoint list holds every violator.
set fields {fanout slew cap}
if {$check == "setup"} {
  report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 -fields $fields -no_line_splits \
    -digits 1 > $report_dir/setup_paths.txt
  report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 -format end \
    -digits 1 > $report_dir/setup_endpoints.txt
  report_worst_slack -max -digits 1 > $report_dir/setup_wns.txt
  report_tns -max -digits 1 > $report_dir/setup_tns.txt
} else {
  report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -fields $fields -no_line_splits \
    -digits 1 > $report_dir/hold_paths.txt
  report_worst_slack -min -digits 1 > $report_dir/hold_wns.txt
  report_tns -min -digits 1 > $report_dir/hold_tns.txt
}
