# unaligned output rows, a burst of node results behind a held write port and the index
# streamer's records with four jobs in flight, one run per case on both simulators
review_out_run = $(eval $(call cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_review_out,dv/tests dv/tb dv/model,,$(3)))$(foreach sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export COCOTB_TEST_FILTER := $(2)))

$(call review_out_run,top_unaligned_rows,test_unaligned_rows)
$(call review_out_run,top_unaligned_write_error,test_unaligned_write_error)
$(call review_out_run,top_unaligned_abort,test_unaligned_abort)
$(call review_out_run,top_node_result_burst,test_node_result_burst)
$(call review_out_run,top_stream_records_busy,test_stream_records_busy)
