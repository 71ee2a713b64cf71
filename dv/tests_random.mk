# constrained-random job mixes on fixed seeds: the default build on both simulators,
# the parameter ends on the simulator
# $(call random_run,NAME,SEED,PARAMETERS,SIMULATORS[,JOBS PER BATCH,BATCHES])
random_run = $(eval $(call cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_random_mix,dv/tests dv/tb dv/model,$(3),$(4)))$(foreach sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export ABX_SEED := $(2))$(if $(5),$(eval build/test/$(1)/$(sim): export ABX_RANDOM_JOBS := $(5)))$(if $(6),$(eval build/test/$(1)/$(sim): export ABX_RANDOM_BATCHES := $(6))))

$(call random_run,top_random_mix,1,,)
$(call random_run,top_random_mix_seed2,2,,)
$(call random_run,top_random_mix_slots16,16,-GDEST_SLOTS=16,$(SIM_MAIN))
$(call random_run,top_random_mix_slots128,128,-GDEST_SLOTS=128,$(SIM_MAIN))
$(call random_run,top_random_mix_out32,32,-GFEAT_OUTSTANDING=32,$(SIM_MAIN))
$(call random_run,top_random_mix_out256,256,-GFEAT_OUTSTANDING=256,$(SIM_MAIN))
$(call random_run,top_random_mix_one_port,3,-GFEAT_PORTS=1,$(SIM_MAIN))
$(call random_run,top_random_mix_nocache,4,-GCACHE_KB=0,$(SIM_MAIN))
$(call random_run,top_random_mix_cache32,5,-GCACHE_KB=32,$(SIM_MAIN))
# seed 1 drawn as one batch of four jobs, whose third is a mean over 767-element rows
# with runs of degree-0 nodes, on Verilator in CI
$(call random_run,top_random_mix_four,1,,ci-verilator,4,1)
