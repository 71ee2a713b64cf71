[tasks]
feature
descriptor
five_clients

# the harness states invariants that hold from every reachable state, so
# induction closes after one step
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
feature: read_slang -D SYNTHESIS -I prim abx_pkg.sv abx_ram_pkg.sv abx_fifo.sv abx_ram_1r1w.sv abx_axi_rd_mgr.sv abx_axi_rd_mgr_formal.sv --top abx_axi_rd_mgr_formal -G BeatsPerReq=1 -G NumIds=8 -G IdW=3
descriptor: read_slang -D SYNTHESIS -I prim abx_pkg.sv abx_ram_pkg.sv abx_fifo.sv abx_ram_1r1w.sv abx_axi_rd_mgr.sv abx_axi_rd_mgr_formal.sv --top abx_axi_rd_mgr_formal -G BeatsPerReq=2 -G NumIds=8 -G IdW=3
five_clients: read_slang -D SYNTHESIS -I prim abx_pkg.sv abx_ram_pkg.sv abx_fifo.sv abx_ram_1r1w.sv abx_axi_rd_mgr.sv abx_axi_rd_mgr_formal.sv --top abx_axi_rd_mgr_formal -G BeatsPerReq=2 -G NumIds=8 -G IdW=3 -G NumClients=5
prep -top abx_axi_rd_mgr_formal

[files]
rtl/abx_pkg.sv
rtl/prim/abx_ram_pkg.sv
prim/abx_assert.svh rtl/prim/abx_assert.svh
rtl/prim/abx_fifo.sv
rtl/prim/abx_ram_1r1w.sv
rtl/abx_axi_rd_mgr.sv
dv/formal/abx_axi_rd_mgr_formal.sv
