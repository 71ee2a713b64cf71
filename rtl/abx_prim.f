+incdir+prim
prim/abx_ram_pkg.sv
prim/abx_rst_sync.sv
prim/abx_ram_1p.sv
prim/abx_ram_1r1w.sv
prim/abx_fifo.sv
prim/abx_handshake_check.sv
