# random short-row mixes on the simulator
$(eval $(call cocotb_test,top_short_rows,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_short_rows,dv/tests dv/tb dv/model,,$(SIM_MAIN)))
