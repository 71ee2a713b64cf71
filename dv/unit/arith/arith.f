+incdir+../../../rtl/prim
../../../rtl/arith/abx_fp32_add.sv
../../../rtl/arith/abx_fp32_mul.sv
../../../rtl/arith/abx_fp32_maxmin.sv
../../../rtl/arith/abx_bf16_to_fp32.sv
../../../rtl/arith/abx_fp32_to_bf16.sv
../../../rtl/arith/abx_mul_split.sv
../../../rtl/arith/abx_fp32_scale.sv
../../../rtl/abx_degree_recip.sv
