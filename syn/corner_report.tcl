# worst setup and hold slack at each corner, read by syn/check_pnr.sh
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $path]} {
      puts $report [format "%s %s %.1f" $corner $check [get_property $path slack]]
    } else {
      puts $report "$corner $check none"
    }
  }
}
close $report
