# times in ps, as in the standard-cell Liberty
set clk_period 2500

# port budgets shared with pnr/unit.sdc: a unit's output may use 900 ps after
# the clock, the wire to the neighbouring unit 200 ps, and the neighbour's
# input logic the rest of the period, its setup included
set output_budget 900
set wire_budget 200
set input_max [expr {$output_budget + $wire_budget}]
set output_max [expr {$clk_period - $output_budget}]

# outputs hold 40 ps past this unit's clock and inputs are assumed stable for
# 20 ps past it, which leaves 20 ps of skew between the trees of neighbouring
# units that the top's clock tree must meet
set input_min 20
set output_min -40

create_clock -name clk -period $clk_period [get_ports clk_i]

# margin for the skew and jitter of a clock tree that is not built yet
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set_max_transition 320 [current_design]

# ports, timed from the unit's own clock, since both sides of a unit boundary
# sit on the same tree
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# the reset is released through the top's synchronizer, and its net has no
# buffer tree before placement, so only data pins are timed here, as in
# syn/abx_top.sdc. layout times the reset like any other input.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
