+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/arith/abx_fp32_add.sv
../../../rtl/arith/abx_fp32_mul.sv
../../../rtl/arith/abx_fp32_maxmin.sv
../../../rtl/arith/abx_fp32_to_bf16.sv
../../../rtl/arith/abx_lane_op.sv
../../../rtl/arith/abx_mul_split.sv
../../../rtl/arith/abx_fp32_scale.sv
../../../rtl/abx_degree_recip.sv
../../../rtl/abx_reduce_pkg.sv
../../../rtl/abx_reduce_scan.sv
../../../rtl/abx_reduce_tree.sv
../../../rtl/abx_reduce_blocks.sv
../../../rtl/abx_reduce_queue.sv
../../../rtl/abx_reduce_skid.sv
../../../rtl/abx_reduce_results.sv
../../../rtl/abx_reduce_issue.sv
../../../rtl/abx_reduce_accum.sv
../../../rtl/abx_reduce_core.sv
../../../rtl/abx_reduce.sv
../../../rtl/abx_norm_pack_intake.sv
../../../rtl/abx_norm_pack_combine.sv
../../../rtl/abx_norm_pack_out.sv
../../../rtl/abx_norm_scale.sv
../../../rtl/abx_norm_pack.sv
abx_reduce_harness.sv
