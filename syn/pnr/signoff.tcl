# Slack per corner and routing

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach scene [sta::scenes] {
  foreach {check min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    puts $report [format "%s %s %.2f" $scene $check $slack]
  }
}

# Count signal nets that join two or more pins and have no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
