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

source [file join [file dirname [info script]] corner_slack.tcl]

set rpt [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $rpt "#SECTION corners"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $rpt "$corner $check [join [corner_slack $corner $delay]]"
  }
}
puts $rpt "#END"
close $rpt
