`include "abx_assert.svh"

module abx_reduce
  import abx_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  job_ctx_t     [NumJobs-1:0]            job_ctx_i,
    input  logic                                  grp_valid_i,
    output logic                                  grp_ready_o,
    input  lane_group_t                           grp_i,
    output logic         [ NodesPerBeat-1:0]      node_valid_o,
    input  logic         [ NodesPerBeat-1:0]      node_ready_i,
    output node_result_t [ NodesPerBeat-1:0]      node_o,
    input  logic                                  pool_rd_en_i,
    input  logic         [        5:0]            pool_rd_addr_i,
    output logic         [  Lanes-1:0][LaneW-1:0] pool_rd_data_o,
    input  logic                                  pool_release_valid_i,
    input  logic         [        6:0]            pool_release_words_i,
    output events_t                               events_o
);

  localparam int unsigned PoolAddrW = 6;
  localparam int unsigned MulLatency = 4;
  localparam int unsigned MaxPathLatency = MulLatency + 12;
  localparam int unsigned AccLatency = 5;
  localparam int unsigned NodeQueueDepth = 32;
  localparam int unsigned NodeQueueCountW = $clog2(NodeQueueDepth + 1);
  localparam int unsigned LandedW = 6;
  localparam int unsigned Results = MaxRowsPerGroup + 1;
  localparam int unsigned ResultsW = $clog2(Results + 1);
  localparam int unsigned FillLatency = 3;
  localparam int unsigned SlotLanes = 32;

  // group input, registered both ways so that no port path enters the issue logic
  logic grp_valid;
  lane_group_t grp;
  logic accept;

  abx_reduce_skid u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grp_valid_i),
      .in_ready_o (grp_ready_o),
      .in_i       (grp_i),
      .out_valid_o(grp_valid),
      .out_ready_i(accept),
      .out_o      (grp)
  );

  typedef struct packed {
    logic valid;
    logic has_data;
    logic first;
    logic fill;
    logic joins;
    logic write;
    logic [MaxRowsPerGroup-1:0] rows;
    logic [MaxRowsPerGroup-1:0] ends;
    logic [ResultsW-1:0] results;
    logic [PoolAddrW-1:0] word;
    logic [2:0] kind;
    logic pack;
    logic [MaxRowsPerGroup-1:0][1:0] blocks;
  } acc_meta_t;

  // tree levels of a short-row job, 0 for long rows
  function automatic logic [1:0] tree_levels(input logic [5:0] row_slot);
    unique case (row_slot)
      6'd32: return 2'd1;
      6'd16: return 2'd2;
      6'd8: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // sums of 8 and 16-lane rows share groups in aligned blocks of at least two rows
  function automatic logic packs_groups(input logic [5:0] row_slot, input op_e op);
    return (row_slot == 6'd8 || row_slot == 6'd16) && (op == OP_SUM || op == OP_WSUM || op == OP_MEAN);
  endfunction

  // tree level that closes a block of r rows
  function automatic logic [1:0] block_level(input logic [3:0] rows);
    if (rows <= 4'd2) return 2'd1;
    if (rows <= 4'd4) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic [Lanes-1:0] chunk_mask(input logic [RowLenW-1:0] row_len,
                                                  input logic [3:0] chunk);
    logic [RowLenW-1:0] remaining;
    remaining = row_len - {chunk, 6'd0};
    if (remaining >= RowLenW'(Lanes)) begin
      return '1;
    end
    return (Lanes'(1) << remaining) - Lanes'(1);
  endfunction

  // job facts, decoded a cycle ahead for every tag
  typedef struct packed {
    logic [1:0] levels;
    logic weighted;
    logic [2:0] kind;
    logic fill;
    logic pack;
    logic [4:0] chunks;
    logic [3:0] partials;
    logic [RowLenW-1:0] row_len;
    logic [5:0] row_slot;
    logic [3:0] wfrac;
  } job_info_t;

  // waiver: only the row shape, the operation and the weight format of a job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_info_t job_info_of(input job_ctx_t job);
    job_info_t info;
    info.levels = tree_levels(job.row_slot);
    info.weighted = job.op == OP_WSUM;
    info.kind = lane_kind_of(job.op, job.in_fmt);
    info.fill = fills_groups(job.row_slot, job.op);
    info.pack = packs_groups(job.row_slot, job.op);
    info.chunks = (info.levels != 2'd0) ? 5'd1 : job.chunks;
    info.partials = job.partials;
    info.row_len = job.row_len;
    info.row_slot = job.row_slot;
    info.wfrac = job.wfrac;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
  err_e lead_err;
  edge_idx_t lead_err_edge;
  err_e in_err;
  edge_idx_t in_err_edge;

  assign ctx = job_info_q[grp.info.tag];
  assign in_data = grp.kind != GRP_MARKER;
  assign in_levels = ctx.levels;
  assign in_weighted = ctx.weighted;
  assign in_kind = ctx.kind;
  assign in_fill = ctx.fill;
  assign in_pack = ctx.pack && grp.kind == GRP_SHORT;
  // a short group that also closes a marker holds the marker's facts in info. the
  // select leaves out the job lookup to keep it off the ready path, as a filled
  // group reserves nothing whatever it picks
  assign lead_info = (grp.kind == GRP_SHORT && grp.marker_tail) ? grp.row_info[0]
                                                                     : grp.info;
  assign in_err = in_pack ? lead_err : grp.err;
  assign in_err_edge = in_pack ? lead_err_edge : grp.err_edge;
  assign in_chunks = ctx.chunks;
  assign in_partials = ctx.partials;
  assign in_expected = (in_levels != 2'd0) ? '1 : chunk_mask(ctx.row_len, grp.chunk);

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
      && !(grp.kind == GRP_MARKER && grp.node_last);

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

  assign same_chunk = grp.kind == GRP_LONG && pend_q.group == grp.group
      && pend_q.chunk == grp.chunk;
  assign merged_mask = pend_mask_q | grp.lane_valid;
  assign merged_complete = (merged_mask & in_expected) == in_expected;
  assign alone_complete = (grp.lane_valid & in_expected) == in_expected;

  // path of the ops between issue and the accumulator
  logic path_weighted_q;
  logic [1:0] path_levels_q;
  logic path_fill_q;
  logic [4:0] pending_ops_q;
  logic [4:0] path_latency;
  logic in_path_ok;
  logic pend_path_ok;

  assign path_latency = path_fill_q ? 5'(FillLatency)
      : (path_weighted_q ? 5'(MulLatency) : 5'd0) + 5'({path_levels_q, 2'b00});
  assign in_path_ok = !in_data || pending_ops_q == '0
      || (in_weighted == path_weighted_q && in_levels == path_levels_q && in_fill == path_fill_q);
  assign pend_path_ok = pending_ops_q == '0
      || (in_weighted == path_weighted_q && in_levels == path_levels_q && !path_fill_q);

  // node results wait here until their last write has landed
  logic queue_ready;
  logic [NodesPerBeat-1:0] queue_pop_valid;
  logic [NodesPerBeat-1:0] node_taken;
  logic [$clog2(NodesPerBeat+1)-1:0] node_take_count;
  // waiver: the queue's side bits are used by normalization only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NodesPerBeat-1:0] queue_pop_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ResultsW-1:0] queue_push_count;
  node_result_t [Results-1:0] queue_push_data;
  logic [NodeQueueCountW-1:0] queue_free;
  logic [NodeQueueCountW-1:0] queue_count;

  assign queue_ready = queue_free != '0;

  // max and min groups of several nodes
  logic fill_open_q;
  err_e fill_err_q;
  edge_idx_t fill_err_edge_q;
  logic [MaxRowsPerGroup-1:0] fill_rows;
  logic [MaxRowsPerGroup-1:0] fill_ends;
  logic fill_marker;
  logic fill_word;
  logic [ResultsW-1:0] fill_count;
  node_result_t [Results-1:0] fill_results;
  logic fill_open_next;
  err_e fill_err_next;
  edge_idx_t fill_err_edge_next;
  logic fill_room;

  always_comb begin
    logic open;
    err_e err;
    edge_idx_t err_edge;
    logic [ResultsW-1:0] last_end;
    fill_rows = (grp.kind == GRP_SHORT) ? grp.row_valid : '0;
    fill_ends = fill_rows & grp.row_end;
    fill_marker = grp.kind == GRP_MARKER || grp.marker_tail;
    fill_word = fill_ends != '0;
    open = fill_open_q;
    err = fill_err_q;
    err_edge = fill_err_edge_q;
    last_end = '0;
    fill_count = '0;
    fill_results = '0;

    // results in row order
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (fill_rows[row]) begin
        if (!open) begin
          err = ERR_NONE;
          err_edge = '0;
        end
        if (err == ERR_NONE && grp.row_err[row] != ERR_NONE) begin
          err = grp.row_err[row];
          err_edge = grp.row_err_edge[row];
        end
        open = !fill_ends[row];
        if (fill_ends[row]) begin
          fill_results[fill_count].info = grp.row_info[row];
          fill_results[fill_count].pool_base = alloc_q;
          fill_results[fill_count].lane_base = 6'(row * 32'(ctx.row_slot));
          fill_results[fill_count].partials_used = 4'd1;
          fill_results[fill_count].err = err;
          fill_results[fill_count].err_edge = (err == ERR_NONE) ? '0 : err_edge;
          last_end = fill_count;
          fill_count = fill_count + 1'b1;
        end
      end
    end
    if (fill_word) begin
      fill_results[last_end].release_words = 7'd1;
    end

    // a marker closes the open node and reports its first error
    if (fill_marker) begin
      fill_results[fill_count].info = grp.info;
      if (open && err != ERR_NONE) begin
        fill_results[fill_count].err = err;
        fill_results[fill_count].err_edge = err_edge;
      end else begin
        fill_results[fill_count].err = grp.err;
        fill_results[fill_count].err_edge = grp.err_edge;
      end
      fill_count = fill_count + 1'b1;
      open = 1'b0;
    end
    fill_open_next = open;
    fill_err_next = open ? err : ERR_NONE;
    fill_err_edge_next = open ? err_edge : '0;
  end

  assign fill_room = (!fill_word || free_q != '0) && 32'(fill_count) <= 32'(queue_free);

  // packed sums: the node on row 0 takes the usual path, and the nodes after it
  // (followers) end in the group and read its word at their own row
  logic [ResultsW-1:0] pack_count;
  logic [ResultsW-1:0] pack_followers;
  logic [MaxRowsPerGroup-1:0][1:0] pack_blocks;
  logic results_fit;

  always_comb begin
    logic lead_done;
    logic open;
    logic [3:0] start;
    lead_done = 1'b0;
    open = 1'b0;
    start = '0;
    lead_err = ERR_NONE;
    lead_err_edge = '0;
    pack_followers = '0;
    pack_blocks = '0;
    pack_blocks[0] = in_levels;
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (grp.row_valid[row]) begin
        if (!lead_done) begin
          if (lead_err == ERR_NONE && grp.row_err[row] != ERR_NONE) begin
            lead_err = grp.row_err[row];
            lead_err_edge = grp.row_err_edge[row];
          end
          if (grp.row_end[row]) begin
            lead_done = 1'b1;
            pack_blocks[0] = block_level(4'(row) + 4'd1);
          end
        end else begin
          if (!open) begin
            open = 1'b1;
            start = 4'(row);
          end
          if (grp.row_end[row]) begin
            pack_blocks[start[2:0]] = block_level(4'(row) - start + 4'd1);
            pack_followers = pack_followers + 1'b1;
            open = 1'b0;
          end
        end
      end
    end
    pack_count = pack_followers + ResultsW'(grp.node_last) + ResultsW'(grp.marker_tail);
  end

  assign results_fit = in_pack ? 32'(pack_count) <= 32'(queue_free)
                               : (!grp.node_last || queue_ready);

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
      if (grp_valid && same_chunk) begin
        if (merged_complete || grp.node_last) begin
          action = (in_path_ok && results_fit) ? ACT_ISSUE : ACT_NONE;
        end else begin
          action = ACT_HOLD;
        end
      end else if (grp_valid) begin
        action = pend_path_ok ? ACT_FLUSH : ACT_NONE;
      end
    end else if (grp_valid && in_fill) begin
      action = (fill_room && in_path_ok) ? ACT_ISSUE : ACT_NONE;
    end else if (grp_valid && room) begin
      if (grp.kind == GRP_LONG && !alone_complete && !grp.node_last) begin
        action = ACT_HOLD;
      end else if (grp.kind == GRP_MARKER && !grp.node_last) begin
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
  logic [3:0] op_src_chunk;
  logic [MaxRowsPerGroup-1:0] op_src_rows;
  logic [MaxRowsPerGroup-1:0][31:0] op_src_weight;
  logic [Lanes-1:0][LaneW-1:0] op_lanes;
  logic [PoolAddrW-1:0] op_base;
  logic [PoolAddrW-1:0] op_word;
  logic op_first;
  logic op_data;
  logic op_last;
  logic op_fill;

  assign op_src_kind = (action == ACT_FLUSH) ? pend_q.kind : grp.kind;
  assign op_src_group = (action == ACT_FLUSH) ? pend_q.group : grp.group;
  assign op_src_chunk = (action == ACT_FLUSH) ? pend_q.chunk : grp.chunk;
  assign op_src_rows = (action == ACT_FLUSH) ? pend_q.row_valid : grp.row_valid;
  assign op_src_weight = (action == ACT_FLUSH) ? pend_q.weight : grp.weight;
  assign op_base = (action == ACT_FLUSH) ? node_base_q : eff_base;
  assign op_fill = action == ACT_ISSUE && in_fill;
  assign op_data = op_fill ? fill_rows != '0 : op_src_kind != GRP_MARKER && eff_used != '0;
  assign op_last = action == ACT_ISSUE && !in_fill && grp.node_last;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_merge
    always_comb begin
      if (action == ACT_FLUSH || (pend_valid_q && !grp.lane_valid[lane])) begin
        op_lanes[lane] = pend_q.lanes[lane];
      end else begin
        op_lanes[lane] = grp.lanes[lane];
      end
    end
  end

  // partial q = g mod P, chunk c of it at q * C + c
  always_comb begin
    logic [3:0] partial;
    partial = op_src_group[3:0] & (in_partials - 4'd1);
    op_word = op_base + PoolAddrW'(partial * in_chunks[3:0] + 4'(op_src_chunk));
    if (in_chunks == 5'd16) begin
      op_word = op_base + PoolAddrW'(op_src_chunk);
    end
    op_first = op_src_group < 32'(in_partials);
  end

  logic issue;
  assign issue = action == ACT_ISSUE || action == ACT_FLUSH;

  // results of a packed group in row order, the last follower releasing the shared word
  node_result_t [Results-1:0] pack_results;

  always_comb begin
    logic open;
    logic [3:0] start;
    logic lead_done;
    err_e err;
    edge_idx_t err_edge;
    logic [ResultsW-1:0] count;
    pack_results = '0;
    pack_results[0].info = lead_info;
    pack_results[0].pool_base = eff_base;
    pack_results[0].partials_used = eff_used;
    pack_results[0].release_words = 7'(eff_used) - 7'(pack_followers != '0);
    pack_results[0].err = eff_err;
    pack_results[0].err_edge = eff_err_edge;
    count = ResultsW'(1);
    open = 1'b0;
    start = '0;
    lead_done = 1'b0;
    err = ERR_NONE;
    err_edge = '0;
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (grp.row_valid[row]) begin
        if (!lead_done) begin
          lead_done = grp.row_end[row];
          if (lead_done) begin
            pack_results[0].info = grp.row_info[row];
          end
        end else begin
          if (!open) begin
            open = 1'b1;
            start = 4'(row);
            err = ERR_NONE;
            err_edge = '0;
          end
          if (err == ERR_NONE && grp.row_err[row] != ERR_NONE) begin
            err = grp.row_err[row];
            err_edge = grp.row_err_edge[row];
          end
          if (grp.row_end[row]) begin
            pack_results[count].info = grp.row_info[row];
            pack_results[count].pool_base = op_word;
            pack_results[count].lane_base = 6'(32'(start) * 32'(ctx.row_slot));
            pack_results[count].partials_used = 4'd1;
            pack_results[count].release_words = 7'(count == pack_followers);
            pack_results[count].err = err;
            pack_results[count].err_edge = err_edge;
            count = count + 1'b1;
            open = 1'b0;
          end
        end
      end
    end
    // a marker closes a follower cut short and reports its first error
    if (grp.marker_tail) begin
      pack_results[count].info = grp.info;
      pack_results[count].err = (open && err != ERR_NONE) ? err : grp.err;
      pack_results[count].err_edge = (open && err != ERR_NONE) ? err_edge : grp.err_edge;
    end
  end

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
      op_meta_q.joins <= op_fill && fill_open_q && fill_rows[0];
      op_meta_q.write <= op_fill && fill_word;
      op_meta_q.rows <= op_fill ? fill_rows : '0;
      op_meta_q.ends <= op_fill ? fill_ends : '0;
      op_meta_q.results <= issue ? queue_push_count : '0;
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
      op_lanes_q  <= op_lanes;
      op_ends_q   <= fill_ends;
      op_rows_q   <= (in_levels != 2'd0) ? op_src_rows : 8'h01;
      op_block_weight_q <= op_block_weight;
      op_wfrac_q  <= ctx.wfrac;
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
      fill_open_q <= 1'b0;
      fill_err_q <= ERR_NONE;
      fill_err_edge_q <= '0;
      pend_valid_q <= 1'b0;
      pend_mask_q <= '0;
      alloc_q <= '0;
      free_q <= 7'(PoolWords);
    end else begin
      if (op_fill) begin
        fill_open_q <= fill_open_next;
        fill_err_q <= fill_err_next;
        fill_err_edge_q <= fill_err_edge_next;
      end

      if (accept && !in_fill) begin
        node_open_q <= !grp.node_last;
        node_base_q <= eff_base;
        node_used_q <= eff_used;
        node_err_q <= eff_err;
        node_err_edge_q <= eff_err_edge;
      end

      if (action == ACT_HOLD && grp.kind == GRP_LONG) begin
        pend_valid_q <= 1'b1;
        pend_mask_q  <= pend_valid_q ? merged_mask : grp.lane_valid;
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
    assign op_lanes_merge_hold[lane] = grp.lane_valid[lane] ? grp.lanes[lane]
                                                              : pend_q.lanes[lane];
  end

  always_ff @(posedge clk_i) begin
    if (action == ACT_HOLD && grp.kind == GRP_LONG) begin
      pend_q <= grp;
      if (pend_valid_q) begin
        pend_q.lanes <= op_lanes_merge_hold;
      end
    end
  end

  // weight multiply and short-row tree
  logic [Lanes-1:0][LaneW-1:0] path_lanes;
  logic [Lanes/2-1:0][LaneW-1:0] tree_level1;
  logic [Lanes/4-1:0][LaneW-1:0] tree_level2;

  abx_reduce_tree u_tree (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (op_meta_q.has_data),
      .kind_i        (op_meta_q.kind),
      .lanes_i       (op_lanes_q),
      .row_valid_i   (op_rows_q),
      .block_weight_i(op_block_weight_q),
      .weighted_i    (path_weighted_q),
      .wfrac_i       (op_wfrac_q),
      .levels_i      (path_levels_q),
      .scan_i        (path_fill_q),
      .row_end_i     (op_ends_q),
      .lanes_o       (path_lanes),
      .level1_o      (tree_level1),
      .level2_o      (tree_level2)
  );

  acc_meta_t [MaxPathLatency-1:0] path_meta_q;
  acc_meta_t acc_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_meta_q <= '0;
    end else begin
      // an op leaves the line at its tap, so a longer path taken later never sees it again
      for (int stage = 0; stage < MaxPathLatency; stage++) begin
        if (5'(stage) >= path_latency) begin
          path_meta_q[stage] <= '0;
        end else if (stage == 0) begin
          path_meta_q[stage] <= op_meta_q;
        end else begin
          path_meta_q[stage] <= path_meta_q[stage-1];
        end
      end
    end
  end

  assign acc_in = (path_latency == '0) ? op_meta_q : path_meta_q[4'(path_latency - 5'd1)];

  // every block of a packed group at its first row
  logic [Lanes-1:0][LaneW-1:0] block_lanes;

  abx_reduce_blocks u_blocks (
      .clk_i   (clk_i),
      .levels_i(path_levels_q),
      .level1_i(tree_level1),
      .level2_i(tree_level2),
      .exit_i  (path_lanes),
      .blocks_i(acc_in.blocks),
      .lanes_o (block_lanes)
  );

  // ops stay pending until they land, so the sum and scan landing points never meet
  logic sum_lands;
  logic fill_lands;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_ops_q <= '0;
    end else begin
      pending_ops_q <= pending_ops_q + 5'(issue) - 5'(sum_lands) - 5'(fill_lands);
    end
  end

  // accumulate: read the partial, add, write both pool copies
  logic acc_read;
  logic [Lanes-1:0][LaneW-1:0] acc_rd_data;
  acc_meta_t [AccLatency-1:0] acc_meta_q;
  logic [Lanes-1:0][LaneW-1:0] acc_lanes_q;
  logic [Lanes-1:0][LaneW-1:0] acc_sum;
  logic [Lanes-1:0] acc_sum_valid;
  logic pool_write;
  logic [PoolAddrW-1:0] pool_wr_addr;
  logic [Lanes-1:0][LaneW-1:0] pool_wr_data;

  assign acc_read = acc_in.valid && acc_in.has_data && !acc_in.first && !acc_in.fill;

  abx_ram_1r1w #(
      .Depth(PoolWords),
      .Width(Lanes * LaneW)
  ) u_pool_acc (
      .clk_i    (clk_i),
      .wr_en_i  (pool_write),
      .wr_addr_i(pool_wr_addr),
      .wr_data_i(pool_wr_data),
      .rd_en_i  (acc_read),
      .rd_addr_i(acc_in.word),
      .rd_data_o(acc_rd_data)
  );

  abx_ram_1r1w #(
      .Depth(PoolWords),
      .Width(Lanes * LaneW)
  ) u_pool_norm (
      .clk_i    (clk_i),
      .wr_en_i  (pool_write),
      .wr_addr_i(pool_wr_addr),
      .wr_data_i(pool_wr_data),
      .rd_en_i  (pool_rd_en_i),
      .rd_addr_i(pool_rd_addr_i),
      .rd_data_o(pool_rd_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_meta_q <= '0;
    end else begin
      acc_meta_q <= {acc_meta_q[AccLatency-2:0], acc_in.fill ? acc_meta_t'('0) : acc_in};
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_in.has_data && !acc_in.fill) begin
      acc_lanes_q <= acc_in.pack ? block_lanes : path_lanes;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_acc
    abx_lane_op u_op (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (acc_meta_q[0].has_data),
        .kind_i  (acc_meta_q[0].kind),
        .a_i     (acc_meta_q[0].first ? lane_identity_of(acc_meta_q[0].kind) : acc_rd_data[lane]),
        .b_i     (acc_lanes_q[lane]),
        .valid_o (acc_sum_valid[lane]),
        .result_o(acc_sum[lane])
    );
  end

  // join and keep the open node's value
  logic [Lanes-1:0][LaneW-1:0] fill_word_d;
  logic [Lanes-1:0][LaneW-1:0] fill_word_q;
  logic [SlotLanes-1:0][LaneW-1:0] open_value_q;
  logic [SlotLanes-1:0][LaneW-1:0] open_value_d;
  logic open_value_keep;
  acc_meta_t fill_meta_q;

  always_comb begin
    logic [2:0] first_end;
    logic [2:0] last_row;
    logic first_found;
    logic [SlotLanes-1:0][LaneW-1:0] joined;
    logic [SlotLanes-1:0][LaneW-1:0] last_block;
    first_end = '0;
    last_row = '0;
    first_found = 1'b0;
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (acc_in.rows[row]) begin
        last_row = 3'(row);
      end
      if (acc_in.ends[row] && !first_found) begin
        first_found = 1'b1;
        first_end   = 3'(row);
      end
    end
    if (!first_found) begin
      first_end = last_row;
    end

    // slots of the first node's last row and of the group's last row
    for (int lane = 0; lane < SlotLanes; lane++) begin
      logic [31:0] first_value;
      unique case (path_levels_q)
        2'd1: begin
          first_value = path_lanes[(32*first_end+lane)%Lanes];
          last_block[lane] = path_lanes[(32*last_row+lane)%Lanes];
        end
        2'd2: begin
          first_value = path_lanes[(16*first_end+lane%16)%Lanes];
          last_block[lane] = path_lanes[(16*last_row+lane%16)%Lanes];
        end
        default: begin
          first_value = path_lanes[(8*first_end+lane%8)%Lanes];
          last_block[lane] = path_lanes[(8*last_row+lane%8)%Lanes];
        end
      endcase
      joined[lane] = acc_in.joins ? lane_pick_of(acc_in.kind, open_value_q[lane], first_value) :
          first_value;
    end

    fill_word_d = path_lanes;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [2:0] row;
      logic [4:0] offset;
      unique case (path_levels_q)
        2'd1: begin
          row = 3'(lane / 32);
          offset = 5'(lane % 32);
        end
        2'd2: begin
          row = 3'(lane / 16);
          offset = 5'(lane % 16);
        end
        default: begin
          row = 3'(lane / 8);
          offset = 5'(lane % 8);
        end
      endcase
      if (acc_in.joins && row == first_end) begin
        fill_word_d[lane] = joined[offset];
      end
    end

    open_value_keep = acc_in.valid && acc_in.fill && acc_in.has_data && !acc_in.ends[last_row];
    open_value_d = (first_end == last_row) ? joined : last_block;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_meta_q <= '0;
    end else begin
      fill_meta_q <= acc_in.fill ? acc_in : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_in.valid && acc_in.fill && acc_in.write) begin
      fill_word_q <= fill_word_d;
    end
    if (open_value_keep) begin
      open_value_q <= open_value_d;
    end
  end

  assign pool_write = acc_meta_q[AccLatency-1].has_data || (fill_meta_q.valid && fill_meta_q.write);
  assign pool_wr_addr = fill_meta_q.valid ? fill_meta_q.word : acc_meta_q[AccLatency-1].word;
  assign pool_wr_data = fill_meta_q.valid ? fill_word_q : acc_sum;

  // node results
  always_comb begin
    queue_push_data  = '0;
    queue_push_count = '0;
    if (op_fill) begin
      queue_push_data  = fill_results;
      queue_push_count = fill_count;
    end else if (op_last && in_pack) begin
      queue_push_data  = pack_results;
      queue_push_count = pack_count;
    end else if (op_last) begin
      queue_push_data[0].info = grp.info;
      queue_push_data[0].pool_base = eff_base;
      queue_push_data[0].partials_used = eff_used;
      queue_push_data[0].lane_base = '0;
      queue_push_data[0].release_words = 7'(eff_used) * 7'(in_chunks);
      queue_push_data[0].err = eff_err;
      queue_push_data[0].err_edge = eff_err_edge;
      queue_push_count = ResultsW'(1);
    end
  end

  // the pushes are registered in the queue, which keeps the result selection
  // off the entry write
  abx_reduce_queue #(
      .Depth  (NodeQueueDepth),
      .Pushes (Results),
      .PushReg(1'b1)
  ) u_node_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_count_i(queue_push_count),
      .push_data_i (queue_push_data),
      .push_side_i ('0),
      .free_o      (queue_free),
      .pop_valid_o (queue_pop_valid),
      .pop_count_i (node_take_count),
      .pop_data_o  (node_o),
      .pop_side_o  (queue_pop_side),
      .count_o     (queue_count)
  );

  logic [LandedW-1:0] landed_q;

  assign sum_lands = acc_meta_q[AccLatency-1].valid;
  assign fill_lands = fill_meta_q.valid;

  // several results leave per cycle, the first ones that have landed
  always_comb begin
    node_take_count = '0;
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      node_valid_o[lane] = queue_pop_valid[lane] && 32'(landed_q) > lane;
      node_taken[lane] = node_valid_o[lane] && node_ready_i[lane];
      node_take_count = node_take_count + $bits(node_take_count)'(node_taken[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      landed_q <= landed_q + LandedW'(acc_meta_q[AccLatency-1].results)
          + LandedW'(fill_meta_q.results) - LandedW'(node_take_count);
    end
  end

  always_comb begin
    events_o = '0;
    events_o.tree_busy = grp_valid && accept && in_data;
  end

  // a partial must never be read while its previous update is still in the adders
  logic read_hazard;

  always_comb begin
    read_hazard = 1'b0;
    for (int stage = 0; stage < AccLatency; stage++) begin
      if (acc_meta_q[stage].has_data && acc_meta_q[stage].word == acc_in.word) begin
        read_hazard = 1'b1;
      end
    end
  end

  `ABX_ASSERT_KNOWN(GroupValidKnown, grp_valid)
  `ABX_ASSERT_IMPLIES(JobInfoCurrent, grp_valid,
                      ctx == job_info_of(job_ctx_i[grp.info.tag]))
  `ABX_ASSERT_KNOWN(NodeReadyKnown, node_ready_i)
  `ABX_ASSERT_HANDSHAKE(GroupStable, grp_valid_i, grp_ready_o, grp_i)
  `ABX_ASSERT_NEVER(NodeReadyGaps, ((node_ready_i + 1'b1) & node_ready_i) != '0)
  for (genvar lane = 0; lane < NodesPerBeat; lane++) begin : g_node_check
    `ABX_ASSERT_HANDSHAKE(NodeStable, node_valid_o[lane], node_taken[0], node_o[lane])
  end
  `ABX_ASSERT_NEVER(ReadAfterWriteHazard, acc_read && read_hazard)
  `ABX_ASSERT_NEVER(WriteFirstHazard,
                    acc_in.has_data && acc_in.first && !acc_in.fill && read_hazard)
  `ABX_ASSERT_NEVER(LandingsMeet, sum_lands && fill_lands)
  `ABX_ASSERT_NEVER(PathTooLong, path_latency > 5'(MaxPathLatency))
  `ABX_ASSERT_IMPLIES(FillRowsFromZero, op_fill, ((fill_rows + 8'd1) & fill_rows) == '0)
  `ABX_ASSERT_IMPLIES(FillJoinHasValue, acc_in.valid && acc_in.joins, acc_in.rows[0])
  `ABX_ASSERT_IMPLIES(FlushOnlyOnError, action == ACT_FLUSH,
                      pend_q.err != ERR_NONE || grp.err != ERR_NONE || node_err_q != ERR_NONE)
  `ABX_ASSERT_IMPLIES(ChunkInRange, grp_valid && grp.kind == GRP_LONG,
                      5'(grp.chunk) < in_chunks || in_chunks == 5'd16)
  `ABX_ASSERT_IMPLIES(LanesWithinRow, grp_valid && grp.kind == GRP_LONG,
                      (grp.lane_valid & ~in_expected) == '0)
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
  `ABX_ASSERT_NEVER(LandedOverrun, landed_q > LandedW'(queue_count))
  `ABX_ASSERT(AccLanesAgree, acc_sum_valid == '0 || acc_sum_valid == '1)
  `ABX_ASSERT_IMPLIES(QueueRoom, issue, 32'(queue_push_count) <= 32'(queue_free))
  `ABX_ASSERT_IMPLIES(FillWordRoom, op_fill && fill_word, free_q != '0)
  `ABX_ASSERT_IMPLIES(SharedWordFirstWrite, action == ACT_ISSUE && in_pack && pack_followers != '0,
                      op_first && op_word == eff_base + PoolAddrW'(eff_used) - 1'b1)
  `ABX_ASSERT_IMPLIES(FollowersAfterEnd, action == ACT_ISSUE && in_pack && pack_followers != '0,
                      grp.node_last)
  for (genvar row = 0; row < MaxRowsPerGroup; row++) begin : g_block_check
    `ABX_ASSERT_IMPLIES(BlockWithinTree, acc_in.valid && acc_in.pack,
                        acc_in.blocks[row] <= path_levels_q)
  end
  `ABX_COVER(HalfChunkMerged, action == ACT_ISSUE && pend_valid_q)
  `ABX_COVER(PackedFollowers, action == ACT_ISSUE && in_pack && pack_followers > ResultsW'(1))
  `ABX_COVER(PackedMarkerTail, action == ACT_ISSUE && in_pack && grp.marker_tail)
  `ABX_COVER(FillSeveralNodes, op_fill && fill_count > ResultsW'(2))
  `ABX_COVER(FillJoinEnds, acc_in.valid && acc_in.joins && acc_in.ends != '0)

endmodule
