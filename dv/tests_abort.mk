# abort of a job whose pointer or prefetched index lines are held in memory
$(eval $(call cocotb_test,top_abort_reads,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_abort_reads,dv/tests dv/tb dv/model,))
