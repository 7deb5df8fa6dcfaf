set clk_period 2353

create_clock -name clk -period $clk_period [get_ports clk]

# boundary budgets, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.3 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.3 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min -15 [all_outputs]
