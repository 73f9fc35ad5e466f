# after the final report: slack by corner, constraint gaps and unrouted nets,
# written to 6_finish_checks.rpt for check_layout.py
set report_file $::env(REPORTS_DIR)/6_finish_checks.rpt

proc append_line {path text} {
  set channel [open $path a]
  puts $channel $text
  close $channel
}

close [open $report_file w]

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    append_line $report_file "== slack $corner $delay"
    report_checks -path_delay $delay -corner $corner -format slack_only >> $report_file
    report_checks -path_delay $delay -corner $corner -format end >> $report_file
  }
}

# a clean check_setup prints nothing
append_line $report_file "== check_setup"
check_setup -verbose >> $report_file
append_line $report_file "== end check_setup"

# A net with two or more pins and no wire is unrouted. The router's own
# report counts rule violations only.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] in {NULL {}}} {
    incr unrouted_nets
    append_line $report_file "unrouted [$net getName]"
  }
}
append_line $report_file "== wiring"
append_line $report_file "signal nets $signal_nets"
append_line $report_file "unrouted nets $unrouted_nets"
