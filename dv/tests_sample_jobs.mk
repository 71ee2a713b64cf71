# SAMPLE jobs (op 5) at the top level: the rows and descriptor-check tests on both
# simulators, the longer tests in parts that go side by side, and jobs without nodes in
# a run of their own, these two on Verilator in CI
SAMPLE_JOB_LISTS := rtl/abx_top.f dv/tb/abx_tb.f
SAMPLE_JOB_PATH := dv/tests dv/tb dv/model
SAMPLE_JOB_SHORT := test_sample_rows|test_sample_descriptor_check
SAMPLE_JOB_GROUPS := test_sample_then_aggregate|test_sample_errors test_sample_abort
$(eval $(call cocotb_test,top_sample_jobs,abx_tb_top,$(SAMPLE_JOB_LISTS),test_abx_sample_jobs,$(SAMPLE_JOB_PATH),,,,$(SAMPLE_JOB_SHORT)))
$(eval $(call cocotb_test,top_sample_jobs_long,abx_tb_top,$(SAMPLE_JOB_LISTS),test_abx_sample_jobs,$(SAMPLE_JOB_PATH),,ci-verilator,,test_sample_(?!rows\b|descriptor_check\b|empty_jobs\b),$(SAMPLE_JOB_GROUPS)))
$(eval $(call cocotb_test,top_sample_jobs_empty,abx_tb_top,$(SAMPLE_JOB_LISTS),test_abx_sample_jobs,$(SAMPLE_JOB_PATH),,ci-verilator,,test_sample_empty_jobs))
