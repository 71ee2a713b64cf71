abx_tb_hold_check.sv
abx_tb_top.sv
abx_cover_top.sv
abx_cover_walker.sv
abx_cover_reorder.sv
abx_cover_cache.sv
abx_cover_writeback.sv
../formal/abx_neighbor_reorder_sva.sv
../formal/abx_feature_cache_bank_sva.sv
../formal/abx_sampler_gen_sva.sv
../formal/abx_sampler_sva.sv
