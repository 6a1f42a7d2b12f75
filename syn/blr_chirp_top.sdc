# Chirped ranging engine timing constraints, ASAP7 (times in ps)

set clock_period 2222
set clock_setup_uncertainty 50
set clock_hold_uncertainty 10
set io_max 600
set io_min 40

create_clock -name clk -period $clock_period [get_ports i_clk]

# Setup uncertainty covers the jitter between consecutive edges. Hold compares
# launch and capture on the same edge, where jitter cancels and the clock tree
# skew is timed once the tree is built, so hold keeps only a small margin for
# the difference between the extraction and the router's estimate.
set_clock_uncertainty -setup $clock_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $clock_hold_uncertainty [get_clocks clk]

# Inputs and outputs with separate minimum and maximum delays
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
