+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_writeback_combine.sv
../../../rtl/abx_writeback_burst.sv
../../../rtl/abx_writeback_counters.sv
../../../rtl/abx_writeback_jobs.sv
../../../rtl/abx_writeback_rows.sv
../../../rtl/abx_writeback.sv
