# corner figures for syn/check_pnr.sh
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# the ports refer to the ends of the final tree
source [file join $::env(DRN_ROOT) syn port_clock.tcl]
drn_port_constraints
set clear_pins [llength [all_registers -async_pins]]

# the worst path of each path group, sorted by the check at its end
proc worst_by_check {corner delay} {
  set worst [dict create]
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1] {
    set check [lindex [$path check_role] end]
    set slack [get_property $path slack]
    if {![dict exists $worst $check] || $slack < [dict get $worst $check]} {
      dict set worst $check $slack
    }
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  set worst [dict merge [worst_by_check $corner max] [worst_by_check $corner min]]
  # with no constrained path of a kind the figure is written as none, so that
  # syn/check_pnr.sh fails on it
  foreach check {setup hold recovery removal} {
    if {$check in {recovery removal} && $clear_pins == 0} {
      puts $report "$corner $check no_clear_pins"
    } elseif {[dict exists $worst $check]} {
      puts $report [format "%s %s %.1f" $corner $check [dict get $worst $check]]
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

# latency and skew of the tree at each corner, which the ports refer to
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner > $::env(REPORTS_DIR)/6_clock_latency_$corner.rpt
}
