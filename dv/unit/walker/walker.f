+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_csr_walker_open.sv
../../../rtl/abx_csr_walker_request.sv
../../../rtl/abx_csr_walker_items.sv
../../../rtl/abx_csr_walker.sv
