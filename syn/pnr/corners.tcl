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

# count signal nets left without a wire
set block [ord::get_db_block]
set connected 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr connected
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets connected $connected unrouted $unrouted"

# list ports without an external delay and endpoints without a check
sta::redirect_string_begin
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints
set unconstrained [string trim [sta::redirect_string_end]]
foreach line [split $unconstrained \n] {
  if {[string trim $line] ne ""} {
    puts $report "unconstrained [string trim $line]"
  }
}
puts $report "check_setup done"
close $report
