# Layout constraints: the synthesis budgets, with the reset untimed at first

source [file join [file dirname $::env(SDC_FILE)] .. gha.sdc]

# The reset has one driver and every register as load until placement builds
# its buffer tree, so we drop its budget here to keep floorplan and placement
# repair off that net. reset_budget.tcl puts it back before the clock tree.
set layout_reset [get_ports -quiet rst_n]
if {[llength $layout_reset] > 0} {
  unset_input_delay -clock clk $layout_reset
}
