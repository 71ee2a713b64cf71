# counters read from the cycle in which a job's completion record is answered, on the
# default build on both simulators and on the cache-less build on the simulator
$(eval $(call cocotb_test,top_counters_at_completion,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_counters_at_completion,dv/tests dv/tb dv/model,))
$(eval $(call cocotb_test,top_counters_at_completion_nocache,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_counters_at_completion,dv/tests dv/tb dv/model,-GCACHE_KB=0,$(SIM_MAIN)))
