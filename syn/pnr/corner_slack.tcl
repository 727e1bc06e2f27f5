# Worst setup and hold slack of every corner after the final report, for the
# make pnr check. Each line holds the corner, setup or hold, and the slack in ps.
set slack_file [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $slack_file [format "%s setup %.1f" $corner [worst_slack -corner $corner -max]]
  puts $slack_file [format "%s hold %.1f" $corner [worst_slack -corner $corner -min]]
}

# CLOCK TREE
# Least insertion delay of the unit's own tree at each corner, beside the early
# latency that the SDC gave the neighbours' launch
puts $slack_file [format "all io_early %.1f" $::env(HUM_IO_EARLY)]
foreach corner $::env(CORNERS) {
  set latency_file $::env(REPORTS_DIR)/6_clock_latency_$corner.rpt
  report_clock_latency -clocks [get_clocks clk] -scenes $corner > $latency_file
  set report [read [set channel [open $latency_file]]]
  close $channel
  if {![regexp -line {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+latency$} $report -> tree_min]} {
    error "no clock latency in $latency_file"
  }
  puts $slack_file [format "%s tree_min %.1f" $corner $tree_min]
}
close $slack_file

# WORST PATHS
set paths $::env(REPORTS_DIR)/6_corner_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  puts "worst paths at corner $corner"
  report_checks -corner $corner -path_delay max -group_path_count 5 -format end >> $paths
  report_checks -corner $corner -path_delay min -group_path_count 5 -format end >> $paths
  report_checks -corner $corner -path_delay max -fields {fanout cap slew} >> $paths
  report_checks -corner $corner -path_delay min -fields {fanout cap slew} >> $paths
}
