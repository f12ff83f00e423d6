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
