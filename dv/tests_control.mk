# fence, invalidate, fill and record errors, port-1 changes on the default build; the
# 100,000-edge hub at 16 slots; each run picks its tests by name, and the port-1 changes
# and the hub run in parts of their own
$(eval $(call cocotb_test,top_control,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_control,dv/tests dv/tb dv/model,,,,test_(fence|invalidate|fill_error|port1_toggle|completion_write_error),test_port1_toggle_cached test_port1_toggle_bypassed))
$(eval $(call cocotb_test,top_control_slots16,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_control,dv/tests dv/tb dv/model,-GDEST_SLOTS=16,$(SIM_MAIN),,test_(hub_100k_split_same_bits|abort_hub_100k_segments),test_hub_100k_split_same_bits))
# port-1 enable changed while the giving port holds ARREADY low
$(eval $(call cocotb_test,top_port1_held,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_control,dv/tests dv/tb dv/model,))
$(foreach sim,$(top_port1_held.sims),$(eval build/test/top_port1_held/$(sim): export COCOTB_TEST_FILTER := test_port1_change_with_reads_held))
# dispatch among rings whose next descriptor has arrived
$(eval $(call cocotb_test,top_dispatch,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_dispatch,dv/tests dv/tb dv/model,))
