# Slack at each corner

# The flow's own reports give the worst over both corners, so write each
# corner's setup and hold slack apart after the final report.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $min_max] 4]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 4]
    puts $report "corner $corner $check worst_slack $worst total_negative_slack $total"
  }
}
close $report
