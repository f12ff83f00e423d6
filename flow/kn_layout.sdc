# Layout constraints: the synthesis budgets, timed from the unit's own clock tree

# OpenSTA's clock latency takes no corner, so a virtual clock could carry the
# tree's insertion delay of only one corner. The ports are timed instead from
# the clock's arrival at one register of the unit, at each corner, and that
# arrival is what the top-level tree is built to.
source $::env(KN_FLOW_FOLDER)/kn_reference.tcl
set port_reference [port_reference_pin]

set design $::env(DESIGN_NAME)
source $::env(KN_SYNTH_SDC)
