# Galago-HA timing constraints, slow corner, times in ps and loads in fF

set_units -time ps -capacitance fF

# clock
# A unit without a clock port is pure logic, so it is timed between
# registers outside it through a virtual clock of the same period.
set clk_period 2083
set clk_port [get_ports -quiet clk]
if {[llength $clk_port] > 0} {
  create_clock -name clk -period $clk_period $clk_port
} else {
  create_clock -name clk -period $clk_period
}

# port groups
set data_inputs [lsearch -all -inline -not -exact [all_inputs] $clk_port]
set data_outputs [all_outputs]
set axi_inputs [get_ports -quiet {
  m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid m_axi_bresp
  m_axi_arready m_axi_rvalid m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast
}]
set axi_outputs [get_ports -quiet {
  m_axi_awvalid m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize
  m_axi_awburst m_axi_awlock m_axi_awcache m_axi_awprot m_axi_awqos
  m_axi_wvalid m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_bready
  m_axi_arvalid m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize
  m_axi_arburst m_axi_arlock m_axi_arcache m_axi_arprot m_axi_arqos
  m_axi_rready
}]
set apb_inputs [get_ports -quiet {
  s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr s_apb_pwdata
  s_apb_pstrb s_apb_pprot
}]
set apb_outputs [get_ports -quiet {s_apb_prdata s_apb_pready s_apb_pslverr irq}]
set reset_input [get_ports -quiet rst_n]

# port reference
# Every budget counts from the clock edge at the neighbour's register, which
# sits as far down a clock tree like ours as our own registers do. With an
# ideal clock that edge is the clock edge itself. Once layout has built the
# tree, it names one of our registers as port_reference, and every port delay
# then counts from the clock's arrival at that register, at each corner.
set port_clock [list -clock clk]
if {[info exists port_reference]} {
  lappend port_clock -reference_pin $port_reference
}

# mesh and unit boundary budget
# Every port not named below gets the mesh budget: 30% of the period on the
# far side for the neighbour's register and wire, 70% left for our logic.
# The fastest neighbour delivers 5% into the period, and a receiver's hold
# is covered by its own input wire. Unit runs use the same shares on their
# inner ports.
set_input_delay -max [expr {0.30 * $clk_period}] {*}$port_clock $data_inputs
set_input_delay -min [expr {0.05 * $clk_period}] {*}$port_clock $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] {*}$port_clock $data_outputs
set_output_delay -min 0 {*}$port_clock $data_outputs

# memory bus
# The AXI ports cross the system interconnect, so its side gets 40% each way.
# The minimum delays are those of the mesh ports, restated so that every
# group carries its own pair.
if {[llength $axi_inputs] > 0} {
  set_input_delay -max [expr {0.40 * $clk_period}] {*}$port_clock $axi_inputs
  set_input_delay -min [expr {0.05 * $clk_period}] {*}$port_clock $axi_inputs
}
if {[llength $axi_outputs] > 0} {
  set_output_delay -max [expr {0.40 * $clk_period}] {*}$port_clock $axi_outputs
  set_output_delay -min 0 {*}$port_clock $axi_outputs
}

# register bus and interrupt
# The APB bridge decodes its select late and the interrupt controller sits
# across the chip, so half the period goes to them. Our APB outputs are
# registered, which leaves plenty of room.
if {[llength $apb_inputs] > 0} {
  set_input_delay -max [expr {0.50 * $clk_period}] {*}$port_clock $apb_inputs
  set_input_delay -min [expr {0.05 * $clk_period}] {*}$port_clock $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max [expr {0.50 * $clk_period}] {*}$port_clock $apb_outputs
  set_output_delay -min 0 {*}$port_clock $apb_outputs
}

# reset
# The reset is synchronous, so it is timed as a data input and carries no
# false path. It comes from a synchronizer register near the block and gets
# 20% of the period, which leaves the rest for its buffer tree.
if {[llength $reset_input] > 0} {
  set_input_delay -max [expr {0.20 * $clk_period}] {*}$port_clock $reset_input
  set_input_delay -min [expr {0.05 * $clk_period}] {*}$port_clock $reset_input
}

# drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
