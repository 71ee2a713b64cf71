+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_neighbor_reorder_select.sv
../../../rtl/abx_neighbor_reorder_retire.sv
../../../rtl/abx_neighbor_reorder.sv
../../formal/abx_neighbor_reorder_sva.sv
