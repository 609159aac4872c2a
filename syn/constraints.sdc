# plm_core at 425 MHz. ASAP7 library units are picoseconds.
set clk_period 2353
set io_delay [expr {$clk_period * 0.3}]

create_clock -name clk -period $clk_period [get_ports clk]

# Ports are registered on both sides inside the block, so 30% of the period is
# left to the logic outside. rst_n is synchronous and enters flop data pins.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_delay $inputs
set_input_delay -clock clk -min 0 $inputs
set_output_delay -clock clk -max $io_delay [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
