$(eval $(call cocotb_test,unit_sampler,tb_abx_sampler,dv/unit/sampler/sampler.f,test_abx_sampler,dv/unit/sampler,))
