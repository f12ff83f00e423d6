# Kennet-FMI port budgets: one clock at 480 MHz, in the PDK's picoseconds
set clock_period 2083

# Shares of the period at a boundary between two units. The driving unit may
# spend output_share after its last register, the wire takes wire_share, and
# the receiving unit may spend input_share before its first register. The
# three add up to the period.
set output_share 0.40
set wire_share 0.10
set input_share 0.50
set input_max [expr {($output_share + $wire_share) * $clock_period}]
set output_max [expr {($wire_share + $input_share) * $clock_period}]

# Every output holds until hold_time after the edge, and every input counts
# on that less the clock skew between two units
set hold_time 40
set skew_allowance 25
set input_min [expr {$hold_time - $skew_allowance}]
set output_min [expr {-$hold_time}]

# rst_n comes from a reset register next to the engine and reaches the
# engine's pin within reset_share of the period. It passes through gates to
# the VALID and READY outputs, so that they are low in the cycle in which it
# falls, and those outputs keep the usual output budget. The top spreads it
# to the units within the wire share, so a unit may spend 20 % of the period
# from its rst_n pin to an output, and the engine 30 % from its own pin.
set reset_share 0.10
set engine_reset_max [expr {$reset_share * $clock_period}]
set unit_reset_max [expr {($reset_share + $wire_share) * $clock_period}]

# Clock jitter, which no layout of a unit sees, is about 1 % of the period
# from edge to edge. Hold is checked on one edge, where jitter cancels, so its
# uncertainty stands for the variation between the launching and capturing
# branches of the tree that one corner's cells do not show.
set setup_uncertainty 20
set hold_uncertainty 10

# Every output drives up to 50 um of wire to the first repeater that the top
# level places (about 0.17 fF/um on M4 to M7) and that repeater's input, about
# 10 fF in all. Every input is driven by such a repeater, taken as the PDK's
# two-fold buffer.
set output_load 10
set input_driver BUFx2_ASAP7_75t_R
set input_driver_pin Y
