+incdir+prim
abx_pkg.sv
-F abx_prim.f
arith/abx_fp32_add.sv
arith/abx_fp32_mul.sv
arith/abx_fp32_maxmin.sv
arith/abx_bf16_to_fp32.sv
arith/abx_fp32_to_bf16.sv
arith/abx_lane_op.sv
arith/abx_mul_split.sv
arith/abx_fp32_scale.sv
abx_degree_recip.sv
abx_cmd_lite.sv
abx_cmd_regs.sv
abx_cmd_ring.sv
abx_cmd_check.sv
abx_cmd.sv
abx_csr_walker_open.sv
abx_csr_walker_request.sv
abx_csr_walker_items.sv
abx_csr_walker.sv
abx_index_streamer_pkg.sv
abx_index_streamer_stream.sv
abx_index_streamer_distance.sv
abx_index_streamer_beat.sv
abx_index_streamer_lines.sv
abx_index_streamer_lookup.sv
abx_index_streamer.sv
abx_sampler_pkg.sv
abx_sampler_threefry.sv
abx_sampler_gen.sv
abx_sampler_lookup.sv
abx_sampler_beat.sv
abx_sampler.sv
abx_gather_issue_pkg.sv
abx_gather_issue_addr.sv
abx_gather_issue_lanes.sv
abx_gather_issue_list.sv
abx_gather_issue_walk.sv
abx_gather_issue_port.sv
abx_gather_issue.sv
abx_axi_rd_mgr.sv
abx_feature_cache_queue.sv
abx_feature_cache_mshr.sv
abx_feature_cache_switch.sv
abx_feature_cache_bank.sv
abx_feature_cache_core.sv
abx_feature_cache.sv
abx_neighbor_reorder_select.sv
abx_neighbor_reorder_retire.sv
abx_neighbor_reorder.sv
abx_unpack_pkg.sv
abx_unpack_lane.sv
abx_unpack_merge.sv
abx_unpack_intake.sv
abx_unpack_rows.sv
abx_unpack.sv
abx_reduce_pkg.sv
abx_reduce_scan.sv
abx_reduce_tree.sv
abx_reduce_blocks.sv
abx_reduce_queue.sv
abx_reduce_skid.sv
abx_reduce_results.sv
abx_reduce_issue.sv
abx_reduce_accum.sv
abx_reduce_core.sv
abx_reduce.sv
abx_norm_pack_intake.sv
abx_norm_pack_combine.sv
abx_norm_pack_out.sv
abx_norm_scale.sv
abx_norm_pack.sv
abx_writeback_combine.sv
abx_writeback_burst.sv
abx_writeback_counters.sv
abx_writeback_jobs.sv
abx_writeback_rows.sv
abx_writeback.sv
abx_top.sv
