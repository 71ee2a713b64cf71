# design review cases at the top level, one run per case on Verilator in CI
review_run = $(eval $(call cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_review,dv/tests dv/tb dv/model,,ci-verilator))$(foreach sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export COCOTB_TEST_FILTER := $(2)))

$(call review_run,top_review_partial_row,test_failing_node_writes_no_partial_row)
$(call review_run,top_review_next_stream,test_next_job_waits_for_hub_index_stream)
