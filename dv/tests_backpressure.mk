# the output port held off while long rows are gathered, on both simulators
$(eval $(call cocotb_test,top_backpressure,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_backpressure,dv/tests dv/tb dv/model,))
