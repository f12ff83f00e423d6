# Port-to-port limits again, now that the tree gives the ports' clock a time
source $::env(KN_FLOW_FOLDER)/kn_reference.tcl
set synth_folder [file dirname $::env(KN_SYNTH_SDC)]
source $synth_folder/kn_budget.sdc
set design $::env(DESIGN_NAME)

# A maximum delay takes no corner, so the limits carry the WC arrival at the
# reference register, the later one, where these paths are tight
set reference [timed_reference_pin]
set through_latency [clock_arrival $reference WC $::env(REPORTS_DIR)/4_reference_arrival_WC.rpt]
if {$through_latency eq ""} {
  error "no WC clock arrival at [get_full_name $reference]"
}
puts "port clock arrival at WC for the port-to-port limits: $through_latency ([get_full_name $reference])"
source $synth_folder/kn_paths.sdc
