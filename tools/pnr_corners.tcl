# ============================================================================
# pnr_corners.tcl : setup and hold slack at each corner
# ============================================================================

# The flow's own metrics take the worst over all corners, so each corner is
# reported here on its own, after extraction.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set path_report   $::env(REPORTS_DIR)/6_corners_paths.rpt
set handle [open $corner_report w]
foreach corner $::env(CORNERS) {
  foreach {check minmax} {setup -max hold -min} {
    set worst [worst_slack $minmax -corner $corner]
    set total [total_negative_slack $minmax -corner $corner]
    puts $handle [format "slack %s %s worst %.3f total %.3f" $corner $check $worst $total]
  }
}
close $handle

file delete $path_report
foreach corner $::env(CORNERS) {
  foreach minmax {max min} {
    report_checks -corner $corner -path_delay $minmax -group_path_count 3 \
      -fields {slew cap fanout} -digits 1 >> $path_report
  }
}
