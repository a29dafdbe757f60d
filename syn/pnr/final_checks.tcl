# Worst slacks at each corner and the count of unrouted nets, for syn/pnr/check.py
set report [open $::env(REPORTS_DIR)/6_unit_checks.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path_end [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack] {
      set slack [$path_end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $report "corner $corner $check none"
    } else {
      puts $report "corner $corner $check [sta::format_time $worst 1]"
    }
  }
}

# A signal net with two or more pins and no wire was left unrouted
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
