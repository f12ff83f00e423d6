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

# Insertion delay of the clock tree at each corner, rising edge, over all
# register clock pins
foreach corner $::env(CORNERS) {
  set latency_file $::env(REPORTS_DIR)/6_clock_latency_$corner.rpt
  report_clock_latency -clock clk -corner $corner > $latency_file
  set handle [open $latency_file r]
  set figures {}
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> least most]} {
      set figures [list $least $most]
      break
    }
  }
  close $handle
  if {[llength $figures] == 2} {
    puts $report [format "corner %s insertion_delay min %.2f max %.2f" $corner {*}$figures]
  }
}

# Arrival at the register that the ports count from, which the top-level
# tree is built to. A missing figure leaves its line out, so the check fails.
source $::env(KN_FLOW_FOLDER)/kn_reference.tcl
if {[catch {timed_reference_pin} reference]} {
  puts "port reference: $reference"
} else {
  foreach corner $::env(CORNERS) {
    set arrival [clock_arrival $reference $corner \
      $::env(REPORTS_DIR)/6_reference_arrival_$corner.rpt]
    if {$arrival ne ""} {
      puts $report [format "corner %s reference_arrival %.2f pin %s" \
        $corner $arrival [get_full_name $reference]]
    }
  }
}

# Hold buffers that the flow added
set hold_buffers 0
foreach instance [[ord::get_db_block] getInsts] {
  if {[string match hold* [$instance getName]]} {
    incr hold_buffers
  }
}
puts $report "hold_buffers $hold_buffers"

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
