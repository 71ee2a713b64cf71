# neighbor sampling at the top level: the functional tests on both simulators in
# parts that go side by side, the rate tests one run each on Verilator in CI (each
# holds a measuring window), and the determinism test at both ends of every build
# parameter on the simulator
SAMPLING_LISTS := rtl/abx_top.f dv/tb/abx_tb.f
SAMPLING_PATH := dv/tests dv/tb dv/model
SAMPLING_GROUPS := test_s5_sampled_errors test_ds3_ring_pairs|test_ds4_failing_picks_out_of_order \
  test_ds5_counters|test_reset_under_sampling test_weighted_sampled|test_ds1_back_to_back
$(eval $(call cocotb_test,top_sampling,abx_tb_top,$(SAMPLING_LISTS),test_abx_sampling,$(SAMPLING_PATH),,,,,$(SAMPLING_GROUPS)))

sampling_rate = $(eval $(call cocotb_test,$(1),abx_tb_top,$(SAMPLING_LISTS),test_abx_sampling_rates,$(SAMPLING_PATH),,ci-verilator,,$(2)))
$(call sampling_rate,top_sampling_s1,test_s1_graphsage_mean)
$(call sampling_rate,top_sampling_s2,test_s2_max_pooling_replace)
$(call sampling_rate,top_sampling_s3,test_s3_hub_picks)

sampling_build = $(eval $(call cocotb_test,top_sampling_$(1),abx_tb_top,$(SAMPLING_LISTS),test_abx_sampling,$(SAMPLING_PATH),$(2),$(SIM_MAIN),,$(3)))
$(call sampling_build,s6_slots16,-GDEST_SLOTS=16,test_s6_determinism)
$(call sampling_build,s6_slots128,-GDEST_SLOTS=128,test_s6_determinism)
$(call sampling_build,s6_nocache,-GCACHE_KB=0,test_s6_determinism)
$(call sampling_build,s6_cache32,-GCACHE_KB=32,test_s6_determinism)
$(call sampling_build,s6_out32,-GFEAT_OUTSTANDING=32,test_s6_determinism)
$(call sampling_build,s6_out256,-GFEAT_OUTSTANDING=256,test_s6_determinism)
$(call sampling_build,s6_one_port,-GFEAT_PORTS=1,test_s6_determinism)
# weighted sampled sums on the cache-less build, where every job reads around the cache
$(call sampling_build,weighted_nocache,-GCACHE_KB=0,test_weighted_sampled)
# the sampling rate limits go on Verilator alone, whose default build CI makes anyway
$(eval $(call cocotb_test,top_sampling_limits,abx_tb_top,$(SAMPLING_LISTS),test_abx_sampling_limits,$(SAMPLING_PATH),,verilator))
