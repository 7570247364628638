# Worst setup and hold slack of the finished layout at each corner, after the flow's own report.
# find_timing_paths gives the worst path of each path group, so the paths are sorted by slack
# across the groups.
set report [open $::env(REPORTS_DIR)/corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set ends [find_timing_paths -path_delay $min_max -corner $corner -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $report "$corner $check none"
    } else {
      puts $report [format "%s %s %.1f" $corner $check [expr {[[lindex $ends 0] slack] * 1e12}]]
    }
  }
}
close $report
