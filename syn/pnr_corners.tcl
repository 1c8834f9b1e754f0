# Timing of a finished layout per corner, run by the OpenROAD flow after its final report
# (POST_FINAL_REPORT_TCL in syn/config.mk) on the routed design with the final report's
# parasitics. The flow's own report gives the worst setup and hold path over all corners only;
# this one gives, for each corner of CORNERS (slow WC, fast BC), the worst setup and the worst
# hold path (hold includes the removal checks of the asynchronous resets) and the number of
# violating endpoints of each, for syn/pnr_report.py:
#   #SECTION corners
#   <corner> <setup|hold> <worst slack ps|none> <violating endpoints> <start point> <end point>
#   #END
# written to REPORTS_DIR/6_corners.rpt.

set rpt [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $rpt "#SECTION corners"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # The worst path of each path group, then the smallest slack of them. (A search's path
    # objects last only until the next search, so their figures are taken at once.)
    set slack ""
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
                    -endpoint_path_count 1 -sort_by_slack] {
      set path_slack [get_property $path slack]
      if {$slack eq "" || $path_slack < $slack} {
        set slack $path_slack
        set start [get_full_name [get_property $path startpoint]]
        set end [get_full_name [get_property $path endpoint]]
      }
    }
    if {$slack eq ""} {
      puts $rpt "$corner $check none 0 - -"
      continue
    }
    set violating 0
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
      if {[get_property $path slack] < 0} {
        incr violating
      }
    }
    puts $rpt [format "%s %s %.1f %d %s %s" $corner $check $slack $violating $start $end]
  }
}
puts $rpt "#END"
close $rpt
