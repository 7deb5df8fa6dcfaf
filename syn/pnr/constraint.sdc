set clk_period 2353

create_clock -name clk -period $clk_period [get_ports clk]

# The flops beyond a unit's ports sit on the same clock tree as its own, so
# every port delay is measured from a virtual clock that arrives at the
# unit's median insertion delay (CLOCK_LATENCY, set in floorplan.mk). It is
# a source latency because the flow drops the network latency of a virtual
# clock once the tree is built, and it serves min and max alike.
create_clock -name clk_virtual -period $clk_period
set_clock_latency -source $::env(CLOCK_LATENCY) [get_clocks clk_virtual]

# boundary budgets, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_virtual -max [expr {0.3 * $clk_period}] $data_inputs
set_input_delay -clock clk_virtual -min 20 $data_inputs
set_output_delay -clock clk_virtual -max [expr {0.3 * $clk_period}] [all_outputs]
set_output_delay -clock clk_virtual -min -15 [all_outputs]
