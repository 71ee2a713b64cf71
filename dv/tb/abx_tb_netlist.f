../../rtl/abx_pkg.sv
abx_tb_hold_check.sv
abx_tb_top.sv
