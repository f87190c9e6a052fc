# The flow's own metrics give the worst slack over all corners together, so
# setup and hold are written here once per corner for syn/pnr_check.py.
set report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "%s %s worst %.2f tns %.2f" $corner $check $worst $tns]
  }
}

# unrouted signal nets
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

close $report
