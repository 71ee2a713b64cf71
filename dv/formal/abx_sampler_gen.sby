[options]
mode prove
depth 9

[engines]
smtbmc bitwuzla

# the Threefry words are cut: the stand-in leaves them undriven and the
# script makes them free in every cycle
[script]
read_slang -D SYNTHESIS -I prim abx_pkg.sv abx_ram_pkg.sv abx_regfile_model.sv fakeregfile_64x64.sv abx_ram_1r1w.sv abx_fifo.sv abx_sampler_pkg.sv abx_sampler_threefry_cut.sv abx_sampler_gen.sv abx_sampler_gen_formal.sv --top abx_sampler_gen_formal
prep -top abx_sampler_gen_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
rtl/abx_pkg.sv
rtl/prim/abx_ram_pkg.sv
prim/abx_assert.svh rtl/prim/abx_assert.svh
rtl/macros/abx_regfile_model.sv
rtl/macros/fakeregfile_64x64.sv
rtl/prim/abx_ram_1r1w.sv
rtl/prim/abx_fifo.sv
rtl/abx_sampler_pkg.sv
dv/formal/abx_sampler_threefry_cut.sv
rtl/abx_sampler_gen.sv
dv/formal/abx_sampler_gen_formal.sv
