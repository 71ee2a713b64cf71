+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_gather_issue_addr.sv
../../../rtl/abx_gather_issue.sv
tb_abx_gather_issue.sv
