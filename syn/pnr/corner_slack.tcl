# Worst setup and hold slack of every corner after the final report, for the
# make pnr check. Each line holds the corner, setup or hold, and the slack in ps.
set slack_file [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $slack_file [format "%s setup %.1f" $corner [worst_slack -corner $corner -max]]
  puts $slack_file [format "%s hold %.1f" $corner [worst_slack -corner $corner -min]]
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
