abx_tb_top.sv
