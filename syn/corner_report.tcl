# Corner and routing report

set corner_report $::env(REPORTS_DIR)/6_corners.rpt
puts "corner_report: writing $corner_report"

proc corner_report_line {file text} {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

close [open $corner_report w]

# Write the worst slack of each path group at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    corner_report_line $corner_report "corner $corner $check"
    report_checks -scenes $corner -path_delay $delay -format slack_only -digits 3 \
      >> $corner_report
  }
}

# Count the signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
corner_report_line $corner_report "unrouted nets $unrouted"
