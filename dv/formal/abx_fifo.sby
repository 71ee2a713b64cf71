[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I prim abx_ram_pkg.sv abx_pkg.sv abx_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv abx_ram_1r1w.sv abx_fifo.sv abx_sampler_pkg.sv abx_fifo_formal.sv --top abx_fifo_formal
prep -top abx_fifo_formal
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
dv/formal/abx_fifo_formal.sv
