# Layout constraints: the synthesis budgets, timed from the unit's own clock tree

# OpenSTA's clock latency takes no corner, so a virtual clock could carry the
# tree's insertion delay of only one corner. The ports are timed instead from
# the clock's arrival at one register of the unit, the first flip-flop by
# name, which is that insertion delay at each corner within the tree's skew.
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend register_clocks [get_full_name $pin]
  }
}
set port_reference [get_pins [lindex [lsort $register_clocks] 0]]

set design $::env(DESIGN_NAME)
source $::env(KN_SYNTH_SDC)
