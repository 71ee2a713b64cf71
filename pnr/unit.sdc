# times in ps, as in the standard-cell Liberty
set clk_period 2500

# port budgets shared with syn/abx_unit.sdc: a unit's output may use 900 ps
# after the clock, the wire to the neighbouring unit 200 ps, and the
# neighbour's input logic the rest of the period, its setup included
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

# the ports are launched and captured by neighbouring units on the same clock
# tree, so every port delay counts from the clock's arrival at one of this
# unit's own flops, which follows the tree at each corner. a single latency
# figure would be wrong at one of the two corners, since the tree is about
# half as slow at the fast one. before the tree is built the arrival there is
# PNR_CLOCK_LATENCY, set as the clock's ideal latency, but input delays then
# count from the clock edge, so input paths are timed that much more loosely
# until the tree exists.
set insertion $::env(PNR_CLOCK_LATENCY)
set_clock_latency $insertion [get_clocks clk]

set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference $pin
    break
  }
}
if {$reference eq {}} {
  error "no flop clock pin to time the ports from"
}

# every port but the clock, the reset included, so that recovery and removal
# at the asynchronous clears are timed through the reset's buffer tree
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference $inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]
