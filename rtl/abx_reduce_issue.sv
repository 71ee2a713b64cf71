`include "abx_assert.svh"

module abx_reduce_issue
  import abx_pkg::*;
  import abx_reduce_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  job_ctx_t     [        NumJobs-1:0]            job_ctx_i,
    input  logic                                          grp_valid_i,
    output logic                                          grp_ready_o,
    input  lane_group_t                                   grp_i,
    input  logic         [NodeQueueCountW-1:0]            queue_free_i,
    output logic         [       ResultsW-1:0]            push_count_o,
    output node_result_t [        Results-1:0]            push_data_o,
    input  logic                                          pool_release_valid_i,
    input  logic         [                6:0]            pool_release_words_i,
    input  logic                                          sum_lands_i,
    input  logic                                          fill_lands_i,
    output acc_meta_t                                     op_meta_o,
    output logic         [          Lanes-1:0][LaneW-1:0] op_lanes_o,
    output logic         [MaxRowsPerGroup-1:0]            op_rows_o,
    output logic         [MaxRowsPerGroup-1:0]            op_ends_o,
    output logic         [MaxRowsPerGroup-1:0][     31:0] op_block_weight_o,
    output logic         [                3:0]            op_wfrac_o,
    output logic                                          path_weighted_o,
    output logic         [                1:0]            path_levels_o,
    output logic                                          path_fill_o,
    output logic                                          busy_o
);

  logic accept;

  assign grp_ready_o = accept;

  // a context is written well before the first group of its job arrives, so the
  // decode is registered to keep it off the path from the group input
  job_info_t [NumJobs-1:0] job_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_info_q <= '0;
    end else begin
      for (int tag = 0; tag < NumJobs; tag++) begin
        job_info_q[tag] <= job_info_of(job_ctx_i[tag]);
      end
    end
  end

  // incoming piece and its job
  job_info_t ctx;
  logic in_data;
  logic [1:0] in_levels;
  logic in_weighted;
  logic [2:0] in_kind;
  logic [4:0] in_chunks;
  logic [3:0] in_partials;
  logic [3:0] in_used;
  logic [6:0] in_words;
  logic [Lanes-1:0] in_expected;
  logic in_reserves;
  logic in_fill;
  logic in_pack;
  slot_info_t lead_info;
  first_err_t lead_err;
  err_e in_err;
  edge_idx_t in_err_edge;

  assign ctx = job_info_q[grp_i.info.tag];
  assign in_data = grp_i.kind != GRP_MARKER;
  assign in_levels = ctx.levels;
  assign in_weighted = ctx.weighted;
  assign in_kind = ctx.kind;
  assign in_fill = ctx.fill;
  assign in_pack = ctx.pack && grp_i.kind == GRP_SHORT;
  // a short group that also closes a marker holds the marker's facts in info. the
  // select leaves out the job lookup to keep it off the accept path, as a filled
  // group reserves nothing whatever it picks
  assign lead_info = (grp_i.kind == GRP_SHORT && grp_i.marker_tail) ? grp_i.row_info[0]
                                                                     : grp_i.info;
  assign in_err = in_pack ? lead_err.err : grp_i.err;
  assign in_err_edge = in_pack ? lead_err.edge_num : grp_i.err_edge;
  assign in_chunks = ctx.chunks;
  assign in_partials = ctx.partials;
  assign in_expected = (in_levels != 2'd0) ? '1 : chunk_mask(ctx.row_len, grp_i.chunk);

  // partials in use, min(P, G) with G the node's group count
  always_comb begin
    logic [31:0] groups;
    unique case (in_levels)
      2'd1: groups = (lead_info.degree >> 1) + 32'(lead_info.degree[0]);
      2'd2: groups = (lead_info.degree >> 2) + 32'(lead_info.degree[1:0] != '0);
      2'd3: groups = (lead_info.degree >> 3) + 32'(lead_info.degree[2:0] != '0);
      default: groups = lead_info.degree;
    endcase
    in_used = (groups >= 32'(in_partials)) ? in_partials : groups[3:0];
  end

  assign in_words = 7'(in_used) * 7'(in_chunks);
  assign in_reserves = !in_fill && lead_info.kind == ITEM_NODE && lead_info.degree != '0
      && !(grp_i.kind == GRP_MARKER && grp_i.node_last);

  // open node
  logic node_open_q;
  logic [PoolAddrW-1:0] node_base_q;
  logic [3:0] node_used_q;
  err_e node_err_q;
  edge_idx_t node_err_edge_q;

  // piece waiting for the rest of its chunk
  logic pend_valid_q;
  // waiver: the held piece is a whole group, of which the slot facts are not used
  /* verilator lint_off UNUSEDSIGNAL */
  lane_group_t pend_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Lanes-1:0] pend_mask_q;

  // pool space
  logic [PoolAddrW-1:0] alloc_q;
  logic [6:0] free_q;

  // issue stage
  logic starting;
  logic [PoolAddrW-1:0] eff_base;
  logic [3:0] eff_used;
  err_e eff_err;
  edge_idx_t eff_err_edge;
  logic same_chunk;
  logic [Lanes-1:0] merged_mask;
  logic merged_complete;
  logic alone_complete;
  logic room;

  assign starting = !node_open_q;
  assign eff_base = starting ? alloc_q : node_base_q;
  assign eff_used = starting ? (in_reserves ? in_used : 4'd0) : node_used_q;
  // the first error of the node is kept
  assign eff_err = (!starting && node_err_q != ERR_NONE) ? node_err_q : in_err;
  assign eff_err_edge = (!starting && node_err_q != ERR_NONE) ? node_err_edge_q : in_err_edge;
  assign room = !starting || !in_reserves || (free_q >= in_words);

  assign same_chunk = grp_i.kind == GRP_LONG && pend_q.group == grp_i.group
      && pend_q.chunk == grp_i.chunk;
  assign merged_mask = pend_mask_q | grp_i.lane_valid;
  assign merged_complete = (merged_mask & in_expected) == in_expected;
  assign alone_complete = (grp_i.lane_valid & in_expected) == in_expected;

  // path of the ops between issue and the accumulator
  logic path_weighted_q;
  logic [1:0] path_levels_q;
  logic path_fill_q;
  logic [4:0] pending_ops_q;
  logic in_path_ok;
  logic pend_path_ok;

  assign in_path_ok = !in_data || pending_ops_q == '0
      || (in_weighted == path_weighted_q && in_levels == path_levels_q && in_fill == path_fill_q);
  assign pend_path_ok = pending_ops_q == '0
      || (in_weighted == path_weighted_q && in_levels == path_levels_q && !path_fill_q);

  // node results of the group
  logic queue_ready;
  first_err_t node_first_err;
  logic [MaxRowsPerGroup-1:0] fill_rows;
  logic [MaxRowsPerGroup-1:0] fill_ends;
  logic fill_word;
  logic fill_open;
  logic [ResultsW-1:0] fill_count;
  logic fill_room;
  logic [ResultsW-1:0] pack_count;
  logic [ResultsW-1:0] pack_followers;
  logic [MaxRowsPerGroup-1:0][1:0] pack_blocks;
  logic results_fit;
  logic [PoolAddrW-1:0] op_word;
  logic [PoolAddrW-1:0] group_word;
  logic op_fill;
  logic op_last;

  assign queue_ready = queue_free_i != '0;
  assign node_first_err = '{err: eff_err, edge_num: eff_err_edge};

  abx_reduce_results u_results (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grp_i           (grp_i),
      .row_slot_i      (ctx.row_slot),
      .levels_i        (in_levels),
      .fill_i          (in_fill),
      .pack_i          (in_pack),
      .alloc_i         (alloc_q),
      .lead_info_i     (lead_info),
      .lead_base_i     (eff_base),
      .lead_used_i     (eff_used),
      .lead_err_i      (node_first_err),
      .chunks_i        (in_chunks),
      .shared_word_i   (group_word),
      .fill_issue_i    (op_fill),
      .last_issue_i    (op_last),
      .fill_rows_o     (fill_rows),
      .fill_ends_o     (fill_ends),
      .fill_word_o     (fill_word),
      .fill_open_o     (fill_open),
      .fill_count_o    (fill_count),
      .pack_count_o    (pack_count),
      .pack_followers_o(pack_followers),
      .pack_blocks_o   (pack_blocks),
      .pack_lead_err_o (lead_err),
      .push_count_o    (push_count_o),
      .push_data_o     (push_data_o)
  );

  assign fill_room = (!fill_word || free_q != '0) && 32'(fill_count) <= 32'(queue_free_i);

  assign results_fit = in_pack ? 32'(pack_count) <= 32'(queue_free_i)
                               : (!grp_i.node_last || queue_ready);

  // decision
  typedef enum logic [1:0] {
    ACT_NONE,
    ACT_HOLD,
    ACT_ISSUE,
    ACT_FLUSH
  } action_e;

  action_e action;

  always_comb begin
    action = ACT_NONE;
    if (pend_valid_q) begin
      if (grp_valid_i && same_chunk) begin
        if (merged_complete || grp_i.node_last) begin
          action = (in_path_ok && results_fit) ? ACT_ISSUE : ACT_NONE;
        end else begin
          action = ACT_HOLD;
        end
      end else if (grp_valid_i) begin
        action = pend_path_ok ? ACT_FLUSH : ACT_NONE;
      end
    end else if (grp_valid_i && in_fill) begin
      action = (fill_room && in_path_ok) ? ACT_ISSUE : ACT_NONE;
    end else if (grp_valid_i && room) begin
      if (grp_i.kind == GRP_LONG && !alone_complete && !grp_i.node_last) begin
        action = ACT_HOLD;
      end else if (grp_i.kind == GRP_MARKER && !grp_i.node_last) begin
        action = ACT_HOLD;
      end else begin
        action = (in_path_ok && results_fit) ? ACT_ISSUE : ACT_NONE;
      end
    end
  end

  assign accept = action == ACT_HOLD || action == ACT_ISSUE;

  // op being issued
  grp_kind_e op_src_kind;
  logic [31:0] op_src_group;
  logic [MaxRowsPerGroup-1:0] op_src_rows;
  logic [MaxRowsPerGroup-1:0][31:0] op_src_weight;
  logic [Lanes-1:0][LaneW-1:0] op_lanes;
  logic op_first;
  logic op_data;

  assign op_src_kind = (action == ACT_FLUSH) ? pend_q.kind : grp_i.kind;
  assign op_src_group = (action == ACT_FLUSH) ? pend_q.group : grp_i.group;
  assign op_src_rows = (action == ACT_FLUSH) ? pend_q.row_valid : grp_i.row_valid;
  assign op_src_weight = (action == ACT_FLUSH) ? pend_q.weight : grp_i.weight;
  assign op_fill = action == ACT_ISSUE && in_fill;
  assign op_data = op_fill ? fill_rows != '0 : op_src_kind != GRP_MARKER && eff_used != '0;
  assign op_last = action == ACT_ISSUE && !in_fill && grp_i.node_last;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_merge
    always_comb begin
      if (action == ACT_FLUSH || (pend_valid_q && !grp_i.lane_valid[lane])) begin
        op_lanes[lane] = pend_q.lanes[lane];
      end else begin
        op_lanes[lane] = grp_i.lanes[lane];
      end
    end
  end

  // the word of the group itself is formed apart from the decision, so that the
  // results of a shared group do not wait for it
  assign group_word = word_of(eff_base, grp_i.group, grp_i.chunk, in_partials, in_chunks);
  assign op_word = (action == ACT_FLUSH) ? word_of(
      node_base_q, pend_q.group, pend_q.chunk, in_partials, in_chunks
  ) : group_word;
  assign op_first = op_src_group < 32'(in_partials);

  logic issue;
  assign issue = action == ACT_ISSUE || action == ACT_FLUSH;

  // op register at the head of the path
  acc_meta_t op_meta_q;
  logic [Lanes-1:0][LaneW-1:0] op_lanes_q;
  logic [MaxRowsPerGroup-1:0] op_rows_q;
  logic [MaxRowsPerGroup-1:0][31:0] op_block_weight_q;
  logic [MaxRowsPerGroup-1:0][31:0] op_block_weight;

  // weight of each 8-lane block, picked here so that the multipliers see no row select
  always_comb begin
    for (int block = 0; block < MaxRowsPerGroup; block++) begin
      unique case (in_levels)
        2'd1: op_block_weight[block] = op_src_weight[block/4];
        2'd2: op_block_weight[block] = op_src_weight[block/2];
        2'd3: op_block_weight[block] = op_src_weight[block];
        default: op_block_weight[block] = op_src_weight[0];
      endcase
    end
  end
  logic [3:0] op_wfrac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_meta_q <= '0;
      path_weighted_q <= 1'b0;
      path_levels_q <= '0;
      path_fill_q <= 1'b0;
    end else begin
      op_meta_q.valid <= issue;
      op_meta_q.has_data <= issue && op_data;
      op_meta_q.first <= op_first && !op_fill;
      op_meta_q.fill <= (issue && op_data) ? op_fill : path_fill_q;
      op_meta_q.joins <= op_fill && fill_open && fill_rows[0];
      op_meta_q.write <= op_fill && fill_word;
      op_meta_q.rows <= op_fill ? fill_rows : '0;
      op_meta_q.ends <= op_fill ? fill_ends : '0;
      op_meta_q.results <= issue ? push_count_o : '0;
      op_meta_q.word <= op_fill ? alloc_q : op_word;
      op_meta_q.kind <= in_kind;
      op_meta_q.pack <= issue && in_pack;
      op_meta_q.blocks <= pack_blocks;
      if (issue && op_data) begin
        path_weighted_q <= in_weighted;
        path_levels_q   <= in_levels;
        path_fill_q     <= op_fill;
      end
    end
  end

  logic [MaxRowsPerGroup-1:0] op_ends_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_lanes_q <= op_lanes;
      op_ends_q <= fill_ends;
      op_rows_q <= (in_levels != 2'd0) ? op_src_rows : 8'h01;
      op_block_weight_q <= op_block_weight;
      op_wfrac_q <= ctx.wfrac;
    end
  end

  // node and pool bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_open_q <= 1'b0;
      node_base_q <= '0;
      node_used_q <= '0;
      node_err_q <= ERR_NONE;
      node_err_edge_q <= '0;
      pend_valid_q <= 1'b0;
      pend_mask_q <= '0;
      alloc_q <= '0;
      free_q <= 7'(PoolWords);
    end else begin
      if (accept && !in_fill) begin
        node_open_q <= !grp_i.node_last;
        node_base_q <= eff_base;
        node_used_q <= eff_used;
        node_err_q <= eff_err;
        node_err_edge_q <= eff_err_edge;
      end

      if (action == ACT_HOLD && grp_i.kind == GRP_LONG) begin
        pend_valid_q <= 1'b1;
        pend_mask_q  <= pend_valid_q ? merged_mask : grp_i.lane_valid;
      end else if (action == ACT_ISSUE || action == ACT_FLUSH) begin
        pend_valid_q <= 1'b0;
        pend_mask_q  <= '0;
      end

      if (accept && starting && in_reserves) begin
        alloc_q <= alloc_q + PoolAddrW'(in_words);
      end else if (op_fill && fill_word) begin
        alloc_q <= alloc_q + 1'b1;
      end
      free_q <= free_q - ((accept && starting && in_reserves) ? in_words : 7'd0)
          - 7'(op_fill && fill_word) + (pool_release_valid_i ? pool_release_words_i : 7'd0);
    end
  end

  // lanes kept while a chunk is still being assembled
  logic [Lanes-1:0][LaneW-1:0] op_lanes_merge_hold;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_hold
    assign op_lanes_merge_hold[lane] = grp_i.lane_valid[lane] ? grp_i.lanes[lane]
                                                              : pend_q.lanes[lane];
  end

  // the held group is written whenever a hold could take it, without waiting
  // for room: with no group pending the copy is unused until a hold marks it
  // valid, and a pending one is only overwritten by a hold
  logic pend_write;

  assign pend_write = grp_valid_i && grp_i.kind == GRP_LONG && !grp_i.node_last
      && (pend_valid_q ? same_chunk && !merged_complete : !alone_complete);

  always_ff @(posedge clk_i) begin
    if (pend_write) begin
      pend_q <= grp_i;
      if (pend_valid_q) begin
        pend_q.lanes <= op_lanes_merge_hold;
      end
    end
  end

  // ops stay pending until they land, so the sum and scan landing points never meet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_ops_q <= '0;
    end else begin
      pending_ops_q <= pending_ops_q + 5'(issue) - 5'(sum_lands_i) - 5'(fill_lands_i);
    end
  end

  assign op_meta_o = op_meta_q;
  assign op_lanes_o = op_lanes_q;
  assign op_rows_o = op_rows_q;
  assign op_ends_o = op_ends_q;
  assign op_block_weight_o = op_block_weight_q;
  assign op_wfrac_o = op_wfrac_q;
  assign path_weighted_o = path_weighted_q;
  assign path_levels_o = path_levels_q;
  assign path_fill_o = path_fill_q;
  assign busy_o = grp_valid_i && accept && in_data;

  `ABX_ASSERT_IMPLIES(PendWriteOnHold, action == ACT_HOLD && grp_i.kind == GRP_LONG, pend_write)
  `ABX_ASSERT_KNOWN(GroupValidKnown, grp_valid_i)
  `ABX_ASSERT_IMPLIES(JobInfoCurrent, grp_valid_i, ctx == job_info_of(job_ctx_i[grp_i.info.tag]))
  `ABX_ASSERT_HANDSHAKE(GroupStable, grp_valid_i, grp_ready_o, grp_i)
  `ABX_ASSERT_IMPLIES(FlushOnlyOnError, action == ACT_FLUSH,
                      pend_q.err != ERR_NONE || grp_i.err != ERR_NONE || node_err_q != ERR_NONE)
  `ABX_ASSERT_IMPLIES(ChunkInRange, grp_valid_i && grp_i.kind == GRP_LONG,
                      5'(grp_i.chunk) < in_chunks || in_chunks == 5'd16)
  `ABX_ASSERT_IMPLIES(LanesWithinRow, grp_valid_i && grp_i.kind == GRP_LONG,
                      (grp_i.lane_valid & ~in_expected) == '0)
  `ABX_ASSERT_IMPLIES(GroupWithinPartials, issue && !op_fill && op_data && eff_err == ERR_NONE,
                      (op_src_group < 32'(in_partials)) == op_first)
  `ABX_ASSERT_IMPLIES(DataHasWords,
                      issue && !op_fill && op_src_kind != GRP_MARKER && eff_err == ERR_NONE,
                      eff_used != '0)
  `ABX_ASSERT_NEVER(PoolOverflow, free_q > 7'(PoolWords))
  `ABX_ASSERT_IMPLIES(ReleaseFits, pool_release_valid_i,
                      free_q + pool_release_words_i <= 7'(PoolWords))
  `ABX_ASSERT_IMPLIES(
      PathDrained, issue && op_data && pending_ops_q != '0,
      in_weighted == path_weighted_q && in_levels == path_levels_q && op_fill == path_fill_q)
  `ABX_ASSERT_IMPLIES(QueueRoom, issue, 32'(push_count_o) <= 32'(queue_free_i))
  `ABX_ASSERT_IMPLIES(FillWordRoom, op_fill && fill_word, free_q != '0)
  `ABX_ASSERT_IMPLIES(SharedWordFirstWrite, action == ACT_ISSUE && in_pack && pack_followers != '0,
                      op_first && op_word == eff_base + PoolAddrW'(eff_used) - 1'b1)
  `ABX_ASSERT_IMPLIES(FollowersAfterEnd, action == ACT_ISSUE && in_pack && pack_followers != '0,
                      grp_i.node_last)
  `ABX_COVER(HalfChunkMerged, action == ACT_ISSUE && pend_valid_q)
  `ABX_COVER(PackedFollowers, action == ACT_ISSUE && in_pack && pack_followers > ResultsW'(1))
  `ABX_COVER(PackedMarkerTail, action == ACT_ISSUE && in_pack && grp_i.marker_tail)

endmodule
