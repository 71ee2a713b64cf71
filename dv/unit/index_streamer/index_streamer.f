+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_index_streamer_pkg.sv
../../../rtl/abx_index_streamer_stream.sv
../../../rtl/abx_index_streamer_distance.sv
../../../rtl/abx_index_streamer_beat.sv
../../../rtl/abx_index_streamer_lines.sv
../../../rtl/abx_index_streamer_lookup.sv
../../../rtl/abx_index_streamer.sv
tb_abx_index_streamer.sv
