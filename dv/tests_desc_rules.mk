# descriptor check rules, EXOKAY write responses and the AXI attributes on the default
# build, and a feature table that ends at the top of the address space, also without cache
DESC_RULES_TESTS := test_(feat_fit_past_top|unused_format_checks|row_write_exokay|record_write_exokay|axi_attributes)
$(eval $(call cocotb_test,top_desc_rules,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_desc_rules,dv/tests dv/tb dv/model,,,,$(DESC_RULES_TESTS)))
$(eval $(call cocotb_test,top_table_end,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_desc_rules,dv/tests dv/tb dv/model,,,,test_table_end_at_top))
$(eval $(call cocotb_test,top_table_end_nocache,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_desc_rules,dv/tests dv/tb dv/model,-GCACHE_KB=0,$(SIM_MAIN),,test_table_end_at_top))
