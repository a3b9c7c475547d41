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

# asynchronous pins to the first flop of their synchronizers
set async_file [file join $::env(REPORTS_DIR) 6_async_pins.rpt]
set handle [open $async_file w]
foreach corner $::env(CORNERS) {
  foreach port {rst_n time_mark} {
    foreach check {max min} {
      set paths [find_timing_paths -path_delay $check -scenes $corner -from [get_ports $port] \
        -group_path_count 1000 -endpoint_path_count 1]
      foreach path $paths {
        set endpoint [get_full_name [$path pin]]
        set arrival [sta::format_time [$path data_arrival_time] 2]
        set required [sta::format_time [$path data_required_time] 2]
        set slack [sta::format_time [$path slack] 2]
        puts $handle "$corner $port $check endpoint $endpoint arrival $arrival required $required slack $slack"
      }
    }
  }
}
close $handle
