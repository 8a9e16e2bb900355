# Unrouted nets and antenna violations after detailed route

# A signal net with two or more pins and no wire is counted as unrouted. The
# counts are written before the flow's own routed check, which stops at the
# first fault, so that the report still has them.
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set antenna [check_antennas]

set report [open $::env(REPORTS_DIR)/5_route_checks.rpt w]
puts $report "unrouted nets $unrouted"
puts $report "antenna violations $antenna"
close $report
