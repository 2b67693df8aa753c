# Port delays referred to the unit clock tree

# Wrap the tree build, so the delays are referred before the CTS step
# repairs timing. The step's POST hook runs only after that repair.
rename clock_tree_synthesis aly_stock_clock_tree_synthesis

# The CTS step erases SDC_FILE from its environment, so the SDC is found
# beside this script.
set ::aly_sdc_file [file join [file dirname [file normalize [info script]]] constraint.sdc]

proc clock_tree_synthesis { args } {
  aly_stock_clock_tree_synthesis {*}$args
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement

  # take the register whose slow-corner insertion delay is the median
  set sinks {}
  foreach pin [get_pins [all_registers -clock_pins]] {
    lappend sinks [list [get_property $pin arrival_max_rise] [get_property $pin arrival_min_rise] \
      [get_full_name $pin]]
  }
  if { [llength $sinks] == 0 } {
    error "clock_reference: no register clock pin in [current_design]"
  }
  set sinks [lsort -real -index 0 $sinks]
  lassign [lindex $sinks [expr { [llength $sinks] / 2 }]] slow fast reference
  puts [format "clock_reference: %d sinks, slow-corner insertion %.1f to %.1f ps" \
    [llength $sinks] [lindex $sinks 0 0] [lindex $sinks end 0]]
  puts [format "clock_reference: %s, %.1f ps slow, %.1f ps fast" $reference $slow $fast]

  # replace the ideal-edge delays with the same ones at the reference
  unset_input_delay -clock clk [all_inputs]
  unset_output_delay -clock clk [all_outputs]
  set ::aly_clock_reference $reference
  read_sdc $::aly_sdc_file
  set_propagated_clock [all_clocks]
}
