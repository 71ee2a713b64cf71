+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_cmd_lite.sv
../../../rtl/abx_cmd_ring.sv
../../../rtl/abx_cmd_check.sv
../../../rtl/abx_cmd_regs.sv
../../../rtl/abx_cmd.sv
