# clock pin at the middle of the left edge, nearest the core's center
set die [[ord::get_db_block] getDieArea]
set middle [ord::dbu_to_microns [expr {([$die yMin] + [$die yMax]) / 2}]]
place_pin -pin_name clk_i -layer M4 -location [list 0 $middle] -force_to_die_boundary
