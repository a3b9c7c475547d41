# routed slack of the path groups that the full build misses most before placement
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set groups {
  {u_acq.u_ncoh.g_lane*.y_re_reg* u_acq.u_ncoh.g_lane*.re_upper_reg*}
  {u_acq.u_ncoh.g_lane*.y_im_reg* u_acq.u_ncoh.g_lane*.im_upper_reg*}
  {u_acq.u_ncoh.g_lane*.y_im_reg* u_acq.u_mul.g_code*u_macro}
  {u_acq.u_ncoh.g_lane*.y_re_reg* u_acq.u_mul.g_code*u_macro}
}

set handle [open [file join $::env(REPORTS_DIR) 6_paths.rpt] w]
foreach group $groups {
  lassign $group from to
  foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay max -scenes $corner \
      -from [get_cells $from] -to [get_cells $to]]
    if {[llength $paths] == 0} {
      puts $handle "$from $to $corner none"
      continue
    }
    set path [lindex $paths 0]
    set slack [sta::format_time [$path slack] 2]
    set arrival [sta::format_time [$path arrival] 2]
    puts $handle "$from $to $corner slack $slack arrival $arrival"
  }
}
close $handle
