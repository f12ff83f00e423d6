# The register whose clock the ports count from: the first flip-flop by name
proc port_reference_pin {} {
  set register_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]]} {
      lappend register_clocks [get_full_name $pin]
    }
  }
  return [get_pins [lindex [lsort $register_clocks] 0]]
}

# After the first stage the constraints come from the SDC that the flow
# wrote, so we take the reference pin back from the loaded constraints rather
# than choose it again from a netlist that repair may have changed
proc timed_reference_pin {} {
  set file [file join $::env(OBJECTS_DIR) port_reference.sdc]
  write_sdc -no_timestamp $file
  set handle [open $file r]
  set text [read $handle]
  close $handle
  set names [lsort -unique [regexp -all -inline -- {-reference_pin \[get_pins \{[^\}]+\}\]} $text]]
  if {[llength $names] != 1} {
    error "the ports are timed from [llength $names] reference pins, not one"
  }
  regexp {\{([^\}]+)\}} [lindex $names 0] -> name
  return [get_pins $name]
}

# Latest arrival of the rising clock edge at a pin at one corner, or an empty
# string when the timer gives none. get_property's arrivals span all corners.
proc clock_arrival {pin corner file} {
  report_arrival -scene $corner -digits 2 $pin > $file
  set handle [open $file r]
  set text [read $handle]
  close $handle
  if {[regexp {\(clk \^\) r -?[0-9.]+:(-?[0-9.]+)} $text -> late]} {
    return $late
  }
  return ""
}
