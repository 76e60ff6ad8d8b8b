# Timing constraints of snk_top and of each unit laid out alone, ASAP7 units (picoseconds)
set clock_period 2222
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

# Synthesis keeps a setup margin for what layout adds beyond its estimate.
# make synth sets it to 111 ps (5% of the period); layout and timing add none.
set setup_margin 0
if {[info exists ::env(SNK_SETUP_MARGIN)]} {
  set setup_margin $::env(SNK_SETUP_MARGIN)
}

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]
set_clock_uncertainty -setup [expr {50 + $setup_margin}] [get_clocks clk]

# The mover laid out alone takes its gated datapath clock on a port of its own;
# at the top that clock comes out of a clock gate and needs no definition
set datapath_clock_port [get_ports -quiet clk_dp]
if {[llength $datapath_clock_port] > 0} {
  create_clock -name clk_dp -period $clock_period $datapath_clock_port
  set_clock_uncertainty 50 [get_clocks clk_dp]
  set_clock_uncertainty -setup [expr {50 + $setup_margin}] [get_clocks clk_dp]
}

# Port delays count from the clock at the registers that send and take the
# data. Those registers hang on the same balanced clock tree as our own, so the
# delays are taken from the clock pin of one of our registers, not from the
# clock port. Counted from the port, a unit laid out alone would need hold
# buffers for its whole insertion delay on every input.
set data_inputs [all_inputs -no_clocks]
set reference_pin [lindex [all_registers -clock clk -edge_triggered -clock_pins] 0]
set_input_delay -clock clk -max $input_max -reference_pin $reference_pin $data_inputs
set_input_delay -clock clk -min $input_min -reference_pin $reference_pin $data_inputs
set_output_delay -clock clk -max $output_max -reference_pin $reference_pin [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $reference_pin [all_outputs]

# The Q-channel ports exist at the top and in the power controller only, so
# the exceptions below look them up quietly.

# QREQn comes from the power manager's own domain and enters through a synchronizer
set qreq_port [get_ports -quiet qreq_n]
if {[llength $qreq_port] > 0} {
  set_false_path -from $qreq_port
}

# QACTIVE follows the register port's AWVALID and ARVALID combinationally so that
# a register access can wake a stopped clock; the path is held to one cycle
set wake_ports [get_ports -quiet {s_axil_awvalid s_axil_arvalid}]
set qactive_port [get_ports -quiet qactive]
if {[llength $wake_ports] > 0 && [llength $qactive_port] > 0} {
  set_max_delay $clock_period -from $wake_ports -to $qactive_port
}
