# Port delays counted from a register at the tree's mean insertion delay

# The flow's own repair of this step is switched off in config.mk, because it
# would run before the ports have their reference. It runs at the end of this
# hook instead, with the same options.
set clock_pins [all_registers -clock [get_clocks clk] -clock_pins]

if {[llength $clock_pins] == 0} {
  puts "port reference: no register on clk, the ports keep the ideal edge"
} else {
  # slow corner arrival, the register nearest the mean
  set total 0.0
  foreach pin $clock_pins {
    set total [expr {$total + [get_property $pin arrival_max_rise]}]
  }
  set mean [expr {$total / [llength $clock_pins]}]
  set port_reference ""
  set distance ""
  foreach pin $clock_pins {
    set offset [expr {abs([get_property $pin arrival_max_rise] - $mean)}]
    if {$distance eq "" || $offset < $distance} {
      set port_reference $pin
      set distance $offset
    }
  }
  puts [format "port reference: %s, %.1f ps at WC against a mean of %.1f ps over %d registers" \
    [get_full_name $port_reference] [get_property $port_reference arrival_max_rise] $mean \
    [llength $clock_pins]]
  set record [open $::env(REPORTS_DIR)/4_port_reference.rpt w]
  puts $record [get_full_name $port_reference]
  close $record

  # Reading the constraints again defines the clock anew, which leaves it
  # ideal until it is propagated once more.
  source [file join [file dirname [info script]] .. gha.sdc]
  set_propagated_clock [get_clocks clk]
}

# repair and legalize, as the step would have
repair_timing_helper
detailed_placement
check_placement -verbose
