# STATUS.idle over slot reads, the flags of INVALID descriptors and the ring registers
# of an enabled ring, on the default build and without the cache
$(eval $(call cocotb_test,top_ring_rules,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_ring_rules,dv/tests dv/tb dv/model,))
$(eval $(call cocotb_test,top_ring_rules_nocache,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_ring_rules,dv/tests dv/tb dv/model,-GCACHE_KB=0,$(SIM_MAIN)))
