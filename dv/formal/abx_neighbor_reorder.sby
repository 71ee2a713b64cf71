[tasks]
prove
facts
cover

[options]
prove: mode bmc
prove: depth 8
facts: mode bmc
facts: depth 7
cover: mode cover
cover: depth 16

[engines]
prove: abc bmc3
facts: abc bmc3
cover: smtbmc yices

# the harness observes only the low bits of each line and of the slot facts,
# so the model is cut down to single bits before the proof to drop the rest
[script]
prove: read_slang -D SYNTHESIS -I prim abx_pkg.sv abx_ram_pkg.sv abx_ram_1r1w.sv abx_neighbor_reorder_select.sv abx_neighbor_reorder_retire.sv abx_neighbor_reorder.sv abx_neighbor_reorder_formal.sv --top abx_neighbor_reorder_formal
facts: read_slang -D SYNTHESIS -D FORMAL_FACTS -I prim abx_pkg.sv abx_ram_pkg.sv abx_ram_1r1w.sv abx_neighbor_reorder_select.sv abx_neighbor_reorder_retire.sv abx_neighbor_reorder.sv abx_neighbor_reorder_formal.sv --top abx_neighbor_reorder_formal
cover: read_slang -D SYNTHESIS -D FORMAL_COVER -I prim abx_pkg.sv abx_ram_pkg.sv abx_ram_1r1w.sv abx_neighbor_reorder_select.sv abx_neighbor_reorder_retire.sv abx_neighbor_reorder.sv abx_neighbor_reorder_formal.sv --top abx_neighbor_reorder_formal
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
rtl/abx_neighbor_reorder_select.sv
rtl/abx_neighbor_reorder_retire.sv
rtl/abx_neighbor_reorder.sv
dv/formal/abx_neighbor_reorder_formal.sv
