$(eval $(call cocotb_test,unit_sampler,tb_abx_sampler,dv/unit/sampler/sampler.f,test_abx_sampler,dv/unit/sampler,))
# the simulator starts every flop unknown, so a start from random flop contents runs there
$(eval $(call cocotb_test,unit_sampler_random_start,tb_abx_sampler,dv/unit/sampler/sampler.f,test_abx_sampler,dv/unit/sampler,$(call sim_random_start,abx_sampler),$(SIM_MAIN),,test_floyd_against_independent|test_random_jobs))
