+incdir+../../../rtl/prim
../../../rtl/abx_pkg.sv
-F ../../../rtl/abx_prim.f
../../../rtl/abx_gather_issue_pkg.sv
../../../rtl/abx_gather_issue_addr.sv
../../../rtl/abx_gather_issue_lanes.sv
../../../rtl/abx_gather_issue_list.sv
../../../rtl/abx_gather_issue_walk.sv
../../../rtl/abx_gather_issue_port.sv
../../../rtl/abx_gather_issue.sv
tb_abx_gather_issue.sv
