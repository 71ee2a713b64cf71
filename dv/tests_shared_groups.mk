# short rows of several nodes: shared lane groups of sums, errors inside them and rows
# combined into output lines on both simulators, rates on Verilator in CI; a run picks its
# tests by name
shared_run = $(eval $(call cocotb_test,$(1),abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_shared_groups,dv/tests dv/tb dv/model,,$(3)))$(foreach sim,$($(1).sims),$(eval build/test/$(1)/$(sim): export COCOTB_TEST_FILTER := $(2)))

$(call shared_run,top_shared_blocks_slot8,test_shared_blocks_slot8)
$(call shared_run,top_shared_blocks_slot16,test_shared_blocks_slot16)
$(call shared_run,top_shared_blocks_slot32,test_shared_blocks_slot32)
$(call shared_run,top_shared_group_errors,test_(index_range|feature_slverr)_in_shared_group|test_abort_during_small_node_run)
$(call shared_run,top_rows_per_line,test_(rows_per_line_strides|jobs_meet_inside_output_lines|write_error_on_shared_line))
# the two rate tests, of about nine minutes each, in parts of their own
$(eval $(call cocotb_test,top_short_row_rates,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_shared_groups,dv/tests dv/tb dv/model,,ci-verilator,,test_rate_,test_rate_degree_one_fp32_rows))
