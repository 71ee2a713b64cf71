# design review cases without a top-level test of their own before: lines named again while
# in flight, an invalidate with cache jobs queued and an abort inside a hub of more segments
# than slots on both simulators, the 16-slot long-row hub on the simulator, as the other
# parameter ends are, and the cold-cache R-MAT run on Verilator in CI
review_case_run = $(eval $(call cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_review_cases,dv/tests dv/tb dv/model,$(3),$(4)))$(foreach sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export COCOTB_TEST_FILTER := $(2)))

$(call review_case_run,top_review_repeated_in_flight,test_repeated_line_in_flight)
$(call review_case_run,top_review_invalidate_queued,test_invalidate_with_cache_jobs_queued)
$(call review_case_run,top_review_abort_hub,test_abort_hub_past_slot_count)
$(call review_case_run,top_review_long_row_hub_slots16,test_long_row_hub_more_segments_than_slots,-GDEST_SLOTS=16,$(SIM_MAIN))
$(call review_case_run,top_review_rmat_cold,test_rmat_cold_cache,,ci-verilator)
