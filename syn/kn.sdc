# Kennet-FMI constraints: one clock at 480 MHz, in the PDK's picoseconds
set clock_period 2083
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Ports
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The synchronous reset reaches every control register with no buffer tree
# until layout builds one, so it is not timed here. Its layout run times it.
set_false_path -from [get_ports rst_n]
