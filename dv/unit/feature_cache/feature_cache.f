+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_feature_cache_queue.sv
../../../rtl/abx_feature_cache_mshr.sv
../../../rtl/abx_feature_cache_switch.sv
../../../rtl/abx_feature_cache_bank.sv
../../../rtl/abx_feature_cache_core.sv
../../../rtl/abx_feature_cache.sv
../../formal/abx_feature_cache_bank_sva.sv
tb_abx_feature_cache.sv
