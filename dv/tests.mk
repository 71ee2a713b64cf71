# cocotb test runs, one call each:
# $(eval $(call cocotb_test,NAME,TOPLEVEL,FILE LISTS,TEST MODULES,PYTHON PATH,PARAMETERS[,SIMULATORS[,ASSERTION[,FILTER[,GROUPS]]]]))
# The macro models are added to every file list. Without SIMULATORS a run
# goes on both simulators. A run given an ASSERTION passes only if that
# assertion fires and no other HDL error is logged. FILTER and GROUPS pick
# tests by name and split the run, as dv/cocotb.mk describes.

$(eval $(call cocotb_test,prim_rst_sync,abx_rst_sync,rtl/abx_prim.f,test_abx_rst_sync,dv/unit/prim,))
$(eval $(call cocotb_test,prim_fifo_flops,abx_fifo,rtl/abx_prim.f,test_abx_fifo,dv/unit/prim,-GWidth=8 -GDepth=5))
$(eval $(call cocotb_test,prim_fifo_pair,abx_fifo,rtl/abx_prim.f,test_abx_fifo,dv/unit/prim,-GWidth=9 -GDepth=2))
$(eval $(call cocotb_test,prim_fifo_ram,abx_fifo,rtl/abx_prim.f,test_abx_fifo,dv/unit/prim,-GWidth=100 -GDepth=48))
$(eval $(call cocotb_test,prim_ram_1r1w_flops,abx_ram_1r1w,rtl/abx_prim.f,test_abx_ram_1r1w,dv/unit/prim,-GDepth=24 -GWidth=16))
$(eval $(call cocotb_test,prim_ram_1r1w_macro,abx_ram_1r1w,rtl/abx_prim.f,test_abx_ram_1r1w,dv/unit/prim,-GDepth=200 -GWidth=50))
$(eval $(call cocotb_test,prim_ram_1p_flops,abx_ram_1p,rtl/abx_prim.f,test_abx_ram_1p,dv/unit/prim,-GDepth=24 -GWidth=16))
$(eval $(call cocotb_test,prim_ram_1p_macro,abx_ram_1p,rtl/abx_prim.f,test_abx_ram_1p,dv/unit/prim,-GDepth=300 -GWidth=40))
$(eval $(call cocotb_test,unit_csr_walker,abx_csr_walker,dv/unit/walker/walker.f,test_abx_csr_walker,dv/unit/walker dv/unit/common,))
$(eval $(call cocotb_test,unit_csr_walker_small,abx_csr_walker,dv/unit/walker/walker.f,test_abx_csr_walker,dv/unit/walker dv/unit/common,-GDestSlots=16,,,sample_job))
$(eval $(call cocotb_test,unit_cmd,abx_cmd,dv/unit/cmd/cmd.f,test_abx_cmd,dv/unit/cmd dv/unit/common,))
$(eval $(call cocotb_test,unit_writeback,abx_writeback,dv/unit/writeback/writeback.f,test_abx_writeback,dv/unit/writeback dv/unit/common,))
$(eval $(call cocotb_test,unit_index_streamer,tb_abx_index_streamer,dv/unit/index_streamer/index_streamer.f,test_abx_index_streamer,dv/unit/index_streamer,))
$(eval $(call cocotb_test,unit_gather_issue,tb_abx_gather_issue,dv/unit/gather_issue/gather_issue.f,test_abx_gather_issue,dv/unit/gather_issue,))
$(eval $(call cocotb_test,unit_gather_issue_one_port,tb_abx_gather_issue,dv/unit/gather_issue/gather_issue.f,test_abx_gather_issue_one_port,dv/unit/gather_issue,-GFeatPorts=1))
$(eval $(call cocotb_test,unit_reorder_small,abx_neighbor_reorder,dv/unit/reorder/reorder.f,test_abx_neighbor_reorder,dv/unit/reorder,-GRobEntries=64 -GDestSlots=16 -GFeatPorts=2))
$(eval $(call cocotb_test,unit_reorder,abx_neighbor_reorder,dv/unit/reorder/reorder.f,test_abx_neighbor_reorder,dv/unit/reorder,-GRobEntries=1024 -GDestSlots=64 -GFeatPorts=2))
$(eval $(call cocotb_test,unit_reorder_one_port,abx_neighbor_reorder,dv/unit/reorder/reorder.f,test_abx_neighbor_reorder,dv/unit/reorder,-GRobEntries=256 -GDestSlots=128 -GFeatPorts=1))
$(eval $(call cocotb_test,unit_unpack,abx_unpack,dv/unit/reorder/unpack.f,test_abx_unpack,dv/unit/reorder dv/unit/common,))
$(eval $(call cocotb_test,unit_rd_mgr_desc,abx_axi_rd_mgr,dv/unit/reorder/axi_rd_mgr.f,test_abx_axi_rd_mgr,dv/unit/reorder,-GDataW=256 -GIdW=6 -GNumIds=64 -GNumClients=5 -GDestW=8 -GBeatsPerReq=2))
$(eval $(call cocotb_test,unit_rd_mgr_feat32,abx_axi_rd_mgr,dv/unit/reorder/axi_rd_mgr.f,test_abx_axi_rd_mgr,dv/unit/reorder,-GDataW=512 -GIdW=8 -GNumIds=32 -GNumClients=2 -GDestW=11 -GBeatsPerReq=1))
$(eval $(call cocotb_test,unit_rd_mgr_feat192,abx_axi_rd_mgr,dv/unit/reorder/axi_rd_mgr.f,test_abx_axi_rd_mgr,dv/unit/reorder,-GDataW=512 -GIdW=8 -GNumIds=192 -GNumClients=2 -GDestW=11 -GBeatsPerReq=1))
$(eval $(call cocotb_test,unit_rd_mgr_stray_return,abx_axi_rd_mgr,dv/unit/reorder/axi_rd_mgr.f,test_abx_axi_rd_mgr_stray,dv/unit/reorder,-GDataW=512 -GIdW=8 -GNumIds=32 -GNumClients=2 -GDestW=11 -GBeatsPerReq=1,,ReturnWasOutstanding AnswerToReserved))
$(eval $(call cocotb_test,unit_feature_cache,tb_abx_feature_cache,dv/unit/feature_cache/feature_cache.f,test_abx_feature_cache,dv/unit/feature_cache,))
$(eval $(call cocotb_test,unit_feature_cache_32k,tb_abx_feature_cache,dv/unit/feature_cache/feature_cache.f,test_abx_feature_cache,dv/unit/feature_cache,-GCacheKb=32))
$(eval $(call cocotb_test,unit_feature_cache_one_port,tb_abx_feature_cache,dv/unit/feature_cache/feature_cache.f,test_abx_feature_cache,dv/unit/feature_cache,-GFeatPorts=1))
$(eval $(call cocotb_test,arith_fp32_add,abx_fp32_add,dv/unit/arith/arith.f,test_abx_fp32_add,dv/unit/arith,))
$(eval $(call cocotb_test,arith_fp32_mul,abx_fp32_mul,dv/unit/arith/arith.f,test_abx_fp32_mul,dv/unit/arith,))
$(eval $(call cocotb_test,arith_fp32_maxmin,abx_fp32_maxmin,dv/unit/arith/arith.f,test_abx_fp32_maxmin,dv/unit/arith,))
$(eval $(call cocotb_test,arith_bf16_to_fp32,abx_bf16_to_fp32,dv/unit/arith/arith.f,test_abx_bf16_to_fp32,dv/unit/arith,))
$(eval $(call cocotb_test,arith_fp32_to_bf16,abx_fp32_to_bf16,dv/unit/arith/arith.f,test_abx_fp32_to_bf16,dv/unit/arith,))
$(eval $(call cocotb_test,arith_fp32_scale,abx_fp32_scale,dv/unit/arith/arith.f,test_abx_fp32_scale,dv/unit/arith,))
$(eval $(call cocotb_test,arith_degree_recip,abx_degree_recip,dv/unit/arith/arith.f,test_abx_degree_recip,dv/unit/arith,))
$(eval $(call cocotb_test,unit_reduce_norm,abx_reduce_harness,dv/unit/reduce/reduce.f,test_abx_reduce,dv/unit/reduce dv/unit/arith,))
$(eval $(call cocotb_test,unit_norm,abx_norm_harness,dv/unit/norm/norm.f,test_abx_norm,dv/unit/norm dv/unit/reduce dv/unit/arith,))

# top level: every module on the default build on both simulators, the cache-less
# build and the parameter ends on the simulator, which builds in seconds
# the main path and operator runs are split in parts that go side by side
MAIN_GROUPS := test_long_degree_zero_run test_rmat_graph|test_mixed_short_rows
OPS_GROUPS := test_split_hub_same_bits
$(eval $(call cocotb_test,top_main,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,,,,,$(MAIN_GROUPS)))
$(eval $(call cocotb_test,top_rings,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_rings,dv/tests dv/tb dv/model,))
$(eval $(call cocotb_test,top_errors,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_errors,dv/tests dv/tb dv/model,))
$(eval $(call cocotb_test,top_ops,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_ops,dv/tests dv/tb dv/model,,,,,$(OPS_GROUPS)))
$(eval $(call cocotb_test,top_int8,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_int8,dv/tests dv/tb dv/model,))
# a rate run, on Verilator in CI as the use cases are
$(eval $(call cocotb_test,top_perf,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_perf,dv/tests dv/tb dv/model,,ci-verilator))
$(eval $(call cocotb_test,top_main_nocache,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,-GCACHE_KB=0,$(SIM_MAIN),,,$(MAIN_GROUPS)))
$(eval $(call cocotb_test,top_ops_nocache,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_ops,dv/tests dv/tb dv/model,-GCACHE_KB=0,$(SIM_MAIN),,,$(OPS_GROUPS)))
$(eval $(call cocotb_test,top_perf_nocache,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_perf,dv/tests dv/tb dv/model,-GCACHE_KB=0,$(SIM_MAIN)))
$(eval $(call cocotb_test,top_main_slots16,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,-GDEST_SLOTS=16,$(SIM_MAIN),,,$(MAIN_GROUPS)))
$(eval $(call cocotb_test,top_main_slots128,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,-GDEST_SLOTS=128,$(SIM_MAIN),,,$(MAIN_GROUPS)))
$(eval $(call cocotb_test,top_main_out32,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,-GFEAT_OUTSTANDING=32,$(SIM_MAIN),,,$(MAIN_GROUPS)))
$(eval $(call cocotb_test,top_main_out256,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,-GFEAT_OUTSTANDING=256,$(SIM_MAIN),,,$(MAIN_GROUPS)))
$(eval $(call cocotb_test,top_main_one_port,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,-GFEAT_PORTS=1,$(SIM_MAIN),,,$(MAIN_GROUPS)))
$(eval $(call cocotb_test,top_main_cache32,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,-GCACHE_KB=32,$(SIM_MAIN),,,$(MAIN_GROUPS)))
# the simulator starts every flop unknown, so the random start has a run of its own
# there; the Verilator run of top_main starts from random values already
$(eval $(call cocotb_test,top_random_start,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_main,dv/tests dv/tb dv/model,$(call sim_random_start,abx_top),$(SIM_MAIN)))
$(eval build/test/top_random_start/$(SIM_MAIN): export COCOTB_TEST_FILTER := test_random_start)

# the reference model's own tests
TEST_RUNS += build/test/model/pytest
.PHONY: build/test/model/pytest test-model
build/test/model/pytest:
	@rm -rf $@ && mkdir -p $@
	@cd $@ && PYTHONPATH=$(CURDIR)/dv/model PYTHONPYCACHEPREFIX=$(CURDIR)/build/pycache \
	  $(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=results.xml $(CURDIR)/dv/model/tests \
	  > log 2>&1; echo $$? > exit_code; times > cpu
	@$(PYTHON) dv/check_results.py --run $@
test-model: build/test/model/pytest
	@$(PYTHON) dv/check_results.py $^
