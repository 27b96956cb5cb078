current_design $::env(DESIGN_NAME)

# CLOCK
set clock_period 2353
set tree_latency 150
create_clock -name clk -period $clock_period [get_ports clk]

# The ideal latency stands in for the clock tree until it is built, after which the flow propagates
# the real one.
set_clock_latency $tree_latency [get_clocks clk]

# Port delays refer to a virtual copy of clk, because the logic on the far side of every port is
# clocked from the same tree. Its latency is a typical insertion delay of the trees the flow builds,
# and the route report checks hold at the ports again against the fastest and slowest clock pins.
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# PORT DELAYS
# A neighbour is budgeted a quarter of the cycle on its side of every port (max), and its
# clock-to-output and wire take at least 5% of the cycle (min).
set port_delay_max [expr {0.25 * $clock_period}]
set port_delay_min [expr {0.05 * $clock_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $port_delay_max $data_inputs
set_input_delay -clock clk_ports -min $port_delay_min $data_inputs
set_output_delay -clock clk_ports -max $port_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $port_delay_min [all_outputs]

# RESET
# Until placement the reset net has no buffer tree, so its recovery and removal checks see one pin
# driving every flop. The synthesis report sets MM_UNTIMED_RESET to time data pins only.
if {[info exists ::env(MM_UNTIMED_RESET)] && $::env(MM_UNTIMED_RESET)} {
  set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
}
