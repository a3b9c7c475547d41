# worst and total slack at each corner, after extraction
set corner_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set handle [open $corner_file w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach check {max min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $check] 2]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $check] 2]
    puts $handle "$corner $check worst $worst total $total"
  }
}
close $handle
