# Worst setup and hold slack of each corner on the extracted final layout
set reports $::env(REPORTS_DIR)
close [open $reports/6_corner_paths.rpt w]
set summary [open $reports/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::format_time [sta::worst_slack_scene $scene $min_max] 2]
    puts $summary "$corner $check $slack"
    report_checks -path_delay $min_max -scenes $corner -fields {fanout} \
      -format full_clock_expanded >> $reports/6_corner_paths.rpt
  }
}
puts $summary "routed [expr {[design_is_routed] ? 1 : 0}]"
close $summary
