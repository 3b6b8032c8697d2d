# Worst slack per corner

set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach scene [sta::scenes] {
  foreach {check min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    puts $report [format "%s %s %.2f" $scene $check $slack]
  }
}
close $report
