# Port-to-port limits again, now that the tree gives the ports' clock a time
source $::env(KN_FLOW_FOLDER)/kn_reference.tcl
set synth_folder [file dirname $::env(KN_SYNTH_SDC)]
source $synth_folder/kn_budget.sdc
set design $::env(DESIGN_NAME)
set through_latency [get_property [port_reference_pin] arrival_max_rise]
puts "port clock arrival for the port-to-port limits: $through_latency"
source $synth_folder/kn_paths.sdc
