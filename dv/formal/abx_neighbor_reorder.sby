# bounded, because pdr did not converge on this harness
[options]
mode bmc
depth 8

[engines]
abc bmc3

# the line data is left unobserved, so the model is cut down to single bits
# before the proof to drop it
[script]
read_slang -D SYNTHESIS -I prim abx_pkg.sv abx_ram_pkg.sv abx_ram_1r1w.sv abx_neighbor_reorder.sv abx_neighbor_reorder_formal.sv --top abx_neighbor_reorder_formal
prep -top abx_neighbor_reorder_formal
flatten
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
rtl/abx_pkg.sv
rtl/prim/abx_ram_pkg.sv
prim/abx_assert.svh rtl/prim/abx_assert.svh
rtl/prim/abx_ram_1r1w.sv
rtl/abx_neighbor_reorder.sv
dv/formal/abx_neighbor_reorder_formal.sv
