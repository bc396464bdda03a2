# Unrouted nets and the worst slack at each corner, after the flow's final
# report, for syn/pnr_report.py
set report $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $report w]

# A net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "nets $nets unrouted $unrouted"
close $handle

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $report a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }
}
