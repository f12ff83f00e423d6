# Routed timing of each corner, and the nets left without wires
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Timing per corner
foreach corner $::env(CORNERS) {
  foreach {side label} {max setup min hold} {
    set worst [worst_slack -$side -corner $corner]
    set total [total_negative_slack -$side -corner $corner]
    puts $report [format "corner %s %s worst_slack %.2f total_negative_slack %.2f" \
      $corner $label $worst $total]
  }
}

# Wiring
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"
puts $report "end"
close $report
