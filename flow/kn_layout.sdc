# Kennet-FMI layout constraints: one clock at 480 MHz, in the PDK's picoseconds
set clock_period 2083
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Every port but the clock, reset included
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
