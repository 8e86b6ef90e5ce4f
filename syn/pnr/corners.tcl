# Per-corner slack and unrouted nets of the final design, run after the flow's final report
set report $::env(REPORTS_DIR)/6_corners.rpt
set file [open $report w]
close $file

proc append_line { report text } {
  set file [open $report a]
  puts $file $text
  close $file
}

# Worst path of each check at each corner
foreach corner $::env(CORNERS) {
  append_line $report "corner $corner setup"
  report_checks -path_delay max -scenes $corner -format slack_only -digits 2 >> $report
  append_line $report "corner $corner hold"
  report_checks -path_delay min -scenes $corner -format slack_only -digits 2 >> $report
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
append_line $report "unrouted nets $unrouted"
