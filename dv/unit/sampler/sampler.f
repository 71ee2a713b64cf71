+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_sampler_pkg.sv
../../../rtl/abx_sampler_threefry.sv
../../../rtl/abx_sampler_gen.sv
../../../rtl/abx_sampler_lookup.sv
../../../rtl/abx_sampler_beat.sv
../../../rtl/abx_sampler.sv
../../formal/abx_sampler_gen_sva.sv
../../formal/abx_sampler_sva.sv
tb_abx_sampler.sv
