# times in ps, as in the standard-cell Liberty
set clk_period 2500

# port budgets shared with syn/abx_unit.sdc: a unit's output may use 900 ps
# after the clock, the wire to the neighbouring unit 200 ps, and the
# neighbour's input logic the rest of the period, its setup included
set output_budget 900
set wire_budget 200
set input_max [expr {$output_budget + $wire_budget}]
set output_max [expr {$clk_period - $output_budget}]
set input_min 20
set output_min 0

create_clock -name clk -period $clk_period [get_ports clk_i]

# the ports are launched and captured by neighbouring units on the same clock
# tree, so they are timed from a virtual clock whose source latency is this
# unit's own insertion delay (PNR_CLOCK_LATENCY). before the tree is built clk
# carries the same figure as ideal latency, which the propagated tree then
# replaces. a virtual clock's latency must be given as source latency, or it
# is dropped once the tree is built.
set insertion $::env(PNR_CLOCK_LATENCY)
create_clock -name ports -period $clk_period
set_clock_latency -source $insertion [get_clocks ports]
set_clock_latency $insertion [get_clocks clk]

# every port but the clock, the reset included, so that recovery and removal
# at the asynchronous clears are timed through the reset's buffer tree
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock ports $inputs
set_input_delay -min $input_min -clock ports $inputs
set_output_delay -max $output_max -clock ports [all_outputs]
set_output_delay -min $output_min -clock ports [all_outputs]
