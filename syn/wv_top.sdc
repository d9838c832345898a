# times in ps
set clk_period 2353
set io_max_delay [expr {0.2 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay -max $io_max_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# rst_n asserts asynchronously and is released through the reset synchronizer, so
# no path from the pin is timed
set_false_path -from [get_ports rst_n]
