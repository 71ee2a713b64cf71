# times in ps, as in the standard-cell Liberty
set clk_period 2500
set io_max 600
set io_min 100

create_clock -name clk -period $clk_period [get_ports clk_i]

# margin for the skew and jitter of a clock tree that is not built yet
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# design rules as layout repairs them, so that wide nets get their buffer
# trees in synthesis and the path reports include them
set_max_transition 320 [current_design]

# ports
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_ni is asserted asynchronously and released through the two-flop
# synchronizer, so no path from the port is timed.
set_false_path -from [get_ports rst_ni]

# the synchronized reset reaches every flop's asynchronous clear over one net
# that has no buffer tree before placement, so recovery and removal are not
# timed here and only data pins are. Layout must drop this exception once the
# reset net is buffered.
set_false_path -to [all_registers -async_pins]
