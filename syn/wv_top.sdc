# times in ps, capacitances in fF
set clk_period 2353
set io_max_delay [expr {0.2 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay -max $io_max_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# port drive and load
# The neighbouring blocks are laid out by the same flow, which puts a BUFx2 on each
# of their ports. So every input is driven by a BUFx2, and every output drives 2 fF,
# the receiving port buffer (0.51 fF) and a short wire to it, about four BUFx2 inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# rst_n asserts asynchronously and is released through the reset synchronizer, so
# no path from the pin is timed
set_false_path -from [get_ports rst_n]
