# random short-row mixes, on the default build on both simulators and at 16 slots on
# the simulator; the short-row rate run goes on Verilator in CI
$(eval $(call cocotb_test,top_short_rows,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_short_rows,dv/tests dv/tb dv/model,))
$(eval $(call cocotb_test,top_short_rows_slots16,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_short_rows,dv/tests dv/tb dv/model,-GDEST_SLOTS=16,$(SIM_MAIN)))
# rows per cycle of degree-1 nodes on short rows, reported without a target
$(eval $(call cocotb_test,top_short_row_rate,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_short_row_rate,dv/tests dv/tb dv/model,,ci-verilator,,,test_degree_one_fp32_rows|test_degree_one_fp32_rows_sum_mean))
# degree-1 node rate with destination slot use, missing and hitting in the cache, reported
# without a target. It stays on the simulator, because it follows internal slot nets of
# the top that the Verilator builds do not make public.
$(eval $(call cocotb_test,top_node_rate,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_node_rate,dv/tests dv/tb dv/model,,$(SIM_MAIN)))
