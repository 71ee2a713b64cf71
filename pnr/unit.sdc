# times in ps, as in the standard-cell Liberty
set clk_period 2500
set io_max 600
set io_min 100

create_clock -name clk -period $clk_period [get_ports clk_i]

# every port but the clock, the reset included, so that recovery and removal
# at the asynchronous clears are timed through the reset's buffer tree
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
