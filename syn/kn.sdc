# Kennet-FMI constraints for synthesis and layout of one unit
source [file join [file dirname [info script]] kn_budget.sdc]
if {![info exists design]} {
  set design [get_property [current_design] name]
}

create_clock -name clk -period $clock_period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set other_inputs [delete_from_list $data_inputs [get_ports rst_n]]

# Port delays count from the clock at the unit's own registers, as the
# engine's one balanced tree gives every unit the same arrival. Synthesis
# has no tree, so a virtual clock of the same period stands for that edge.
# The layout sets port_reference to a register clock pin and times the ports
# from the clock's arrival there, which follows the tree at each corner.
if {[info exists port_reference]} {
  set port_clock [list -clock clk -reference_pin $port_reference]
} else {
  create_clock -name clk_ports -period $clock_period
  set port_clock [list -clock clk_ports]
}
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

set_input_delay {*}$port_clock -max $input_max $other_inputs
set_input_delay {*}$port_clock -min $input_min $data_inputs
set_output_delay {*}$port_clock -max $output_max [all_outputs]
set_output_delay {*}$port_clock -min $output_min [all_outputs]
if {$design eq "kn_top"} {
  set_input_delay {*}$port_clock -max $engine_reset_max [get_ports rst_n]
} else {
  set_input_delay {*}$port_clock -max $unit_reset_max [get_ports rst_n]
}

set_load $output_load [all_outputs]
set_driving_cell -lib_cell $input_driver -pin $input_driver_pin $data_inputs

# The synchronous reset has no buffer tree before layout, so synthesis does
# not time it into registers. Its paths to the outputs are timed. The layout
# builds the tree and times it like any input.
if {![info exists port_reference]} {
  set_false_path -from [get_ports rst_n] -to [all_registers]
}

source [file join [file dirname [info script]] kn_paths.sdc]
