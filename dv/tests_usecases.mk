# requirement use cases at the top level, one run per use case on Verilator in CI
# (each holds a 20,000-cycle window) unless the third argument names the
# simulators; a run picks its tests by name, and the fourth argument holds its
# build parameters
usecase_run = $(eval $(call cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_usecases,dv/tests dv/tb dv/model,$(4),$(or $(3),ci-verilator)))$(foreach sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export COCOTB_TEST_FILTER := $(2)))

$(call usecase_run,top_usecase_1_bypass,test_use_case_1_bf16_bypass)
$(call usecase_run,top_usecase_1_cached,test_use_case_1_bf16_cached)
$(call usecase_run,top_usecase_2,test_use_case_2_max_pooling)
# use case 2 at degree 5 and at Poisson degree 8, over a 64 KB table read into the cache first
$(call usecase_run,top_usecase_2_degree_5,test_max_pooling_degree_5)
$(call usecase_run,top_usecase_2_degree_8,test_max_pooling_degree_8)
# use case 2 on the other build that holds a cache, whose 32 KB take the hot set, on
# the simulator, as the other parameter ends are
$(call usecase_run,top_usecase_2_cache32,test_use_case_2_max_pooling,$(SIM_MAIN),-GCACHE_KB=32)
$(call usecase_run,top_usecase_3,test_use_case_3_rmat_one_port)
$(call usecase_run,top_usecase_3_cached,test_use_case_3_rmat_cached)
$(call usecase_run,top_usecase_6,test_use_case_6_counters)
# use case 4 sets no rate and needs no window
$(call usecase_run,top_usecase_4,test_use_case_4_gcn_int8)
# use case 2's traffic at lower degrees, edge rates reported without a target
$(call usecase_run,top_max_pooling_low_degrees,test_max_pooling_low_degrees)
