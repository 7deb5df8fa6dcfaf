set clk_period 2353

create_clock -name clk -period $clk_period [get_ports clk]

# The flops beyond a unit's ports sit on the same clock tree as its own, so
# every port delay is measured from the clock as it arrives at a reference
# pin: the clock pin of the unit's flop whose WC insertion delay is the
# unit's median after clock tree synthesis (make latency finds it and writes
# it into clock_reference.txt). The timer takes the reference's arrival at
# each corner, so the fast corner's hold checks see the fast corner's clock.
# Before the tree is built the clock is ideal and the reference arrives at
# zero like every flop. A unit without a reference yet (its first
# make latency) uses the clock pin of its first flop by name.
source [file join $::env(SYW_PNR_DIR) insertion.tcl]
set reference [clock_reference_pin]

# boundary budgets, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -max [expr {0.3 * $clk_period}] $data_inputs
set_input_delay -clock clk -reference_pin $reference -min 20 $data_inputs
set_output_delay -clock clk -reference_pin $reference -max [expr {0.3 * $clk_period}] [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min -15 [all_outputs]
