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
