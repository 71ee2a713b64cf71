[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# the generator is cut: the stand-in leaves its outputs undriven and the
# script makes them free in every cycle. the model stays at word level,
# where the induction step takes a third of the time it takes on gates.
[script]
prove: read_slang -D SYNTHESIS -I prim abx_pkg.sv abx_ram_pkg.sv abx_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv abx_ram_1r1w.sv abx_fifo.sv abx_sampler_pkg.sv abx_sampler_gen_cut.sv abx_sampler_lookup.sv abx_sampler_beat.sv abx_sampler.sv abx_sampler_formal.sv --top abx_sampler_formal
cover: read_slang -D SYNTHESIS -D FORMAL_COVER -I prim abx_pkg.sv abx_ram_pkg.sv abx_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv abx_ram_1r1w.sv abx_fifo.sv abx_sampler_pkg.sv abx_sampler_gen_cut.sv abx_sampler_lookup.sv abx_sampler_beat.sv abx_sampler.sv abx_sampler_formal.sv --top abx_sampler_formal
prep -top abx_sampler_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
rtl/abx_pkg.sv
rtl/prim/abx_ram_pkg.sv
prim/abx_assert.svh rtl/prim/abx_assert.svh
rtl/macros/abx_regfile_model.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/prim/abx_ram_1r1w.sv
rtl/prim/abx_fifo.sv
rtl/abx_sampler_pkg.sv
dv/formal/abx_sampler_gen_cut.sv
rtl/abx_sampler_lookup.sv
rtl/abx_sampler_beat.sv
rtl/abx_sampler.sv
dv/formal/abx_sampler_formal.sv
