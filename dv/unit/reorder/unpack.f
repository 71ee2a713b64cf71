+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
../../../rtl/abx_unpack_pkg.sv
../../../rtl/abx_unpack_lane.sv
../../../rtl/abx_unpack_merge.sv
../../../rtl/abx_unpack_intake.sv
../../../rtl/abx_unpack_rows.sv
../../../rtl/abx_unpack.sv
