# =============================================================================
# corner_report.tcl
# Per-corner slacks and routing state after layout
# =============================================================================

# Run by the layout flow after its final report, with the routed design and
# its parasitics loaded. Writes 6_corners.rpt beside the flow's reports.

set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set channel [open $report_file w]

# ==============================================================================
# Slack per corner
# ==============================================================================

foreach corner $::env(CORNERS) {
  foreach {kind option} {setup -max hold -min} {
    set slack [sta::worst_slack $option -corner $corner]
    set tns   [sta::total_negative_slack $option -corner $corner]
    puts $channel [format "slack %-2s %-5s worst %12.2f total %12.2f" $corner $kind $slack $tns]
  }
}

# ==============================================================================
# Routing
# ==============================================================================

# A signal net with two or more pins must carry a routed wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted    0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $channel "unrouted [$net getName]"
    }
  }
}
puts $channel "nets signal $signal_nets unrouted $unrouted"

close $channel
