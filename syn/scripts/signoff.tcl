# ============================================================================
# signoff.tcl  Slack per corner and routed nets after layout
# ============================================================================

# The flow's own reports give the worst slack over both corners together, so
# this hook of its final report writes each corner apart.
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ---- Slack per corner ----
foreach corner {WC BC} {
  foreach {check delay} {setup -max hold -min} {
    puts $report [format "%-8s %-4s %.1f" $check $corner [sta::worst_slack $delay -corner $corner]]
  }
}

# ---- Signal nets ----
# A net of two or more pins with no wire is unrouted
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
puts $report [format "%-8s %d" nets $nets]
puts $report [format "%-8s %d" unrouted $unrouted]
close $report
