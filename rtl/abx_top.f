+incdir+prim
abx_pkg.sv
-F abx_prim.f
arith/abx_fp32_add.sv
arith/abx_fp32_mul.sv
arith/abx_fp32_maxmin.sv
abx_cmd.sv
abx_csr_walker.sv
abx_index_streamer.sv
abx_gather_issue.sv
abx_axi_rd_mgr.sv
abx_neighbor_reorder.sv
abx_unpack.sv
abx_reduce.sv
abx_norm_pack.sv
abx_writeback.sv
abx_top.sv
