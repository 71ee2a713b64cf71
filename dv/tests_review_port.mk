# design review cases of the port-1 change and of weighted sums with unequal line phases,
# one run per case. The cache-less run is on the simulator only, because no other run
# builds Verilator with these parameters and a build of the top takes about a quarter of
# an hour.
review_port_run = $(eval $(call cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_review_port,dv/tests dv/tb dv/model,$(3),$(4)))$(foreach sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export COCOTB_TEST_FILTER := $(2)))

$(call review_port_run,top_review_port1_bound,test_port1_disable_bound_sweep)
$(call review_port_run,top_review_port1_bound_nocache,test_port1_disable_bound_sweep,-GCACHE_KB=0,$(SIM_MAIN))
$(call review_port_run,top_review_port1_fills,test_port1_change_with_fills_waiting)
$(call review_port_run,top_review_line_phases,test_weighted_sum_line_phases)
$(call review_port_run,top_review_line_phase_rate,test_weighted_sum_line_phase_rate)
