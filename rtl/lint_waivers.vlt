`verilator_config

// disable iff (!rst_ni) in the assertion macros counts as a synchronous use of
// the asynchronous reset, so every module with assertions would trip it
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// the job context is one record that every unit indexes by job tag, and each
// unit reads only the fields of its own step
lint_off -rule UNUSEDSIGNAL -file "*/abx_csr_walker.sv" -match "*Bits of * not used: 'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_csr_walker_request.sv" -match "*Bits of * not used: 'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue.sv" -match "*Bits of * not used: 'formed_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue.sv" -match "*Bits of * not used: 'edge_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue.sv" -match "*Bits of * not used: 'smp_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue_list.sv" -match "*Bits of * not used: 'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_norm_pack.sv" -match "*Bits of * not used: 'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_norm_scale.sv" -match "*Bits of * not used: 'job'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_sampler_gen.sv" -match "*Bits of * not used: 'item_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_sampler_lookup.sv" -match "*Bits of * not used: 'a_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_writeback_jobs.sv" -match "*Bits of * not used: 'ctx'*"

// records passed between units (walker items, edge beats, line and feature
// requests, retired entries, lane groups, node results) are taken whole, and
// the receiving stage reads only the fields that it acts on
lint_off -rule UNUSEDSIGNAL -file "*/abx_sampler_gen.sv" -match "*Bits of * not used: 'it_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue.sv" -match "*Bits of * not used: 'in_beat'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_feature_cache_bank.sv" -match "*Bits of * not used: 's3_req_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_feature_cache_core.sv" -match "*Bits of * not used: 'read'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_unpack_intake.sv" -match "*Bits of * not used: 'entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_unpack_intake.sv" -match "*Bits of * not used: 'meta'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_results.sv" -match "*Bits of * not used: 'grp_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_norm_pack_intake.sv" -match "*Bits of * not used: 'prior'*"

// the same holds for the records of a unit's own package (gather heads,
// reorder pieces, accumulator meta), which pass whole from stage to stage
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue_pkg.sv" -match "*Bits of * not used: 'head'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_unpack_intake.sv" -match "*Bits of * not used: 'piece'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_accum.sv" -match "*Bits of * not used: 'fill_meta_q'*"

// the walk reads each lane's range check as lane_active_i, which the lane
// decision forms from the in_range bits of the same queue head
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue_walk.sv" -match "*Bits of * not used: 'queue_head_i'*"

// the held head's edge_num, pick_edge, sampled and listed bits are not read,
// because the lane edges are taken from the queue head as it loads (s_edge_q)
lint_off -rule UNUSEDSIGNAL -file "*/abx_gather_issue_walk.sv" -match "*Bits of * not used: 's_head_q'*"

// a 512-bit extension slot arrives as two 256-bit beats, and rsp_ext lays beat 0
// over its low half. its fields lie in bits 127:0, the reserved rest of beat 0 is
// checked on rsp_data_i, and bits 511:256 are beat 1, checked as it arrives
lint_off -rule UNUSEDSIGNAL -file "*/abx_cmd_ring.sv" -match "*Bits of * not used: 'rsp_ext'*"

// only the carry out of the 16-word line is wanted from the word sum
lint_off -rule UNUSEDSIGNAL -file "*/abx_csr_walker.sv" -match "*Bits of * not used: 'words'*"

// first_word_of and final_word_of return the 32-bit word of a row pointer
// within its 64-byte line
lint_off -rule UNUSEDSIGNAL -file "*/abx_csr_walker.sv" -match "*Bits of * not used: 'a'*"

// bits 1:0 of both sums are the byte within a 32-bit row pointer, which is zero
// in every table that passes BAD_STREAM_ALIGN, so only word and line positions
// are used
lint_off -rule UNUSEDSIGNAL -file "*/abx_csr_walker_request.sv" -match "*Bits of * not used: 'accept_low_final'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_csr_walker_request.sv" -match "*Bits of * not used: 'start_check_final'*"

// each Newton step keeps the product's upper bits at the precision of the next
// step, and the remainder stage corrects the truncated estimate, so the low 31
// bits of both products are dropped
lint_off -rule UNUSEDSIGNAL -file "*/abx_degree_recip.sv" -match "*Bits of * not used: 'zy1_difference'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_degree_recip.sv" -match "*Bits of * not used: 'y2_less_one'*"

// set_of, tag_of and line_of each return one field of a byte address
lint_off -rule UNUSEDSIGNAL -file "*/abx_feature_cache_bank.sv" -match "*Bits of * not used: 'addr'*"

// a bank fills only its own lines, so the low three bits of a fill's line
// address are the bank number
lint_off -rule UNUSEDSIGNAL -file "*/abx_feature_cache_bank.sv" -match "*Bits of * not used: 'fill_line'*"

// a beat's edge limit is at most EdgesPerBeat (4), so it is compared in its
// low three bits
lint_off -rule UNUSEDSIGNAL -file "*/abx_index_streamer_beat.sv" -match "*Bits of * not used: 'bg_limit'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_index_streamer_beat.sv" -match "*Bits of * not used: 'held_limit'*"

// a loaded beat's lines are placed by their position in the 64-line window,
// so only the low six bits of each line number are used
lint_off -rule UNUSEDSIGNAL -file "*/abx_index_streamer_stream.sv" -match "*Bits of * not used: 'ld_first_line_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_index_streamer_stream.sv" -match "*Bits of * not used: 'ld_last_line_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_index_streamer_stream.sv" -match "*Bits of * not used: 'ld_target_i'*"

// the scaler only needs to know whether the combined lanes are integer (bit 2
// of the lane kind), not the operation that combined them
lint_off -rule UNUSEDSIGNAL -file "*/abx_norm_pack.sv" -match "*Bits of * not used: 'tree_out_kind'*"

// the scaler's tap of the meta pipeline reads kind, tag and row_last, while the
// whole record travels on to the chunk queue
lint_off -rule UNUSEDSIGNAL -file "*/abx_norm_pack.sv" -match "*Bits of * not used: 'post_meta'*"

// the half bit chooses a holding register at the next level, and the root
// level has none
lint_off -rule UNUSEDSIGNAL -file "*/abx_norm_pack_combine.sv" -match "*Bits of * not used: 'stage_half'*"

// shared short-row factors are built from the scale's significand and exponent
// alone, and the scale's sign and special cases are applied from use_scale
lint_off -rule UNUSEDSIGNAL -file "*/abx_norm_scale.sv" -match "*Bits of * not used: 'unit_scale_q'*"

// the order key and the NaN test depend only on whether the lane is integer
// (bit 2 of the lane kind), and a NaN is a NaN of either sign
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_pkg.sv" -match "*Bits of * not used: 'kind'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_pkg.sv" -match "*Bits of * not used: 'value'*"

// the partial count is a power of two held in four bits, so a group's partial
// is formed from bits 3:0 of the group number
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_pkg.sv" -match "*Bits of * not used: 'group'*"

// a row's head flag comes from the end of the row before it, so the last
// row's end is not used within the group
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_scan.sv" -match "*Bits of * not used: 'row_end_i'*"

// the last scan level feeds the output directly. its NaN flags are already
// folded into scan_canon, its head flags have no further level to feed, and the
// scan has no valid output because its result is taken at a fixed latency
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_scan.sv" -match "*Bits of * not used: 'scan_nan'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_scan.sv" -match "*Bits of * not used: 'scan_head'*"
lint_off -rule UNUSEDSIGNAL -file "*/abx_reduce_scan.sv" -match "*Bits of * not used: 'scan_valid'*"

// the row moves depend only on the rows case and the fill and pack flags, and
// the row length, format and slot are read from the registered copy (stage_ctx_q)
lint_off -rule UNUSEDSIGNAL -file "*/abx_unpack_intake.sv" -match "*Bits of * not used: 'ctx'*"

// the carry out of rounding is taken into the exponent by the shift, so bit 24
// of the shifted significand is never read
lint_off -rule UNUSEDSIGNAL -file "*/abx_fp32_scale.sv" -match "*Bits of * not used: 'mant'*"

// a shape index selects one of at most nine macro shapes, so only bits 3:0 of
// it are read
lint_off -rule UNUSEDSIGNAL -file "*/abx_ram_pkg.sv" -match "*Bits of * not used: 'shape'*"

// the package also holds constants that only software, the specification and
// the testbench use
lint_off -rule UNUSEDPARAM -file "*abx_pkg.sv"

// the synchronizer's last stage is the block's asynchronous reset and also
// feeds the assertion macros' disable condition
lint_off -rule SYNCASYNCNET -file "*abx_rst_sync.sv"
