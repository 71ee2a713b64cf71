# Keep the macros 10 um inside the core on every side. Pins line all four
# edges, and their port buffers need rows behind them.
set core [[ord::get_db_block] getCoreArea]
set inset [ord::microns_to_dbu 10]
set ::env(RTLMP_FENCE_LX) [ord::dbu_to_microns [expr {[$core xMin] + $inset}]]
set ::env(RTLMP_FENCE_LY) [ord::dbu_to_microns [expr {[$core yMin] + $inset}]]
set ::env(RTLMP_FENCE_UX) [ord::dbu_to_microns [expr {[$core xMax] - $inset}]]
set ::env(RTLMP_FENCE_UY) [ord::dbu_to_microns [expr {[$core yMax] - $inset}]]
