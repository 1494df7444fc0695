# worst setup and hold slack at each corner, and the nets left without
# wires, read by syn/check_pnr.sh
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    # with no constrained path the worst slack is infinite, which is written
    # as none so that syn/check_pnr.sh fails on it
    set slack [worst_slack -corner $corner $delay]
    if {abs($slack) < 1e20} {
      puts $report [format "%s %s %.1f" $corner $check $slack]
    } else {
      puts $report "$corner $check none"
    }
  }
}

# signal nets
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
puts $report "nets $nets unrouted $unrouted"
close $report
