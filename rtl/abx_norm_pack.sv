`include "abx_assert.svh"

module abx_norm_pack
  import abx_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  job_ctx_t     [     NumJobs-1:0]            job_ctx_i,
    input  logic         [     NumJobs-1:0]            job_abort_i,
    input  logic         [NodesPerBeat-1:0]            node_valid_i,
    output logic         [NodesPerBeat-1:0]            node_ready_o,
    input  node_result_t [NodesPerBeat-1:0]            node_i,
    output logic                                       pool_rd_en_o,
    output logic         [             5:0]            pool_rd_addr_o,
    input  logic         [       Lanes-1:0][LaneW-1:0] pool_rd_data_i,
    output logic                                       pool_release_valid_o,
    output logic         [             6:0]            pool_release_words_o,
    output logic                                       out_valid_o,
    input  logic                                       out_ready_i,
    output out_piece_t                                 out_o
);

  localparam int unsigned PoolAddrW = 6;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam int unsigned Levels = 3;
  localparam int unsigned OpLatency = 4;
  localparam int unsigned CombineLatency = Levels * OpLatency + Levels;
  localparam int unsigned NodeTakeW = $clog2(NodesPerBeat + 1);
  localparam int unsigned SlotUnits = HalfLanes / 8;
  localparam int unsigned EntryQueueDepth = 32;
  localparam int unsigned EntryCountW = $clog2(EntryQueueDepth + 1);

  typedef enum logic [1:0] {
    ENTRY_CHUNK,
    ENTRY_ZEROS,
    ENTRY_END
  } entry_kind_e;

  // node context fields
  typedef struct packed {
    op_e op;
    in_fmt_e in_fmt;
    logic [RowLenW-1:0] row_len;
    logic [4:0] chunks;
    logic [5:0] row_slot;
    logic invalid;
    logic fetch_error;
  } node_ctx_t;

  function automatic node_ctx_t node_ctx_of(input job_ctx_t ctx);
    node_ctx_t fields;
    fields.op = ctx.op;
    fields.in_fmt = ctx.in_fmt;
    fields.row_len = ctx.row_len;
    fields.chunks = ctx.chunks;
    fields.row_slot = ctx.row_slot;
    fields.invalid = ctx.invalid;
    fields.fetch_error = ctx.fetch_error;
    return fields;
  endfunction

  // entry, half a pool word
  typedef struct packed {
    entry_kind_e kind;
    job_tag_t tag;
    node_t node;
    logic [RowLenW-1:0] elem;
    logic [SlotUnits-1:0][1:0] unit_sel;
    logic [5:0] lanes;
    logic [1:0] extra_rows;
    logic row_first;
    logic row_last;
    logic [31:0] count;
    status_e status;
    err_e err;
    node_t err_node;
    edge_idx_t err_edge;
  } entry_meta_t;

  typedef struct packed {
    entry_meta_t meta;
    logic [HalfLanes-1:0][LaneW-1:0] payload;
  } entry_t;

  // first failure, in CSR order
  logic [NumJobs-1:0] failed_q;
  err_e [NumJobs-1:0] fail_err_q;
  node_t [NumJobs-1:0] fail_node_q;
  edge_idx_t [NumJobs-1:0] fail_edge_q;

  // jobs with packed short rows
  logic [NumJobs-1:0] packed_q;
  logic [NumJobs-1:0] mean_q;

  // registered abort
  logic [NumJobs-1:0] abort_q;

  // late stage contexts
  job_ctx_t [NumJobs-1:0] ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packed_q <= '0;
      mean_q   <= '0;
      abort_q  <= '0;
      ctx_q    <= '0;
    end else begin
      abort_q <= job_abort_i;
      ctx_q   <= job_ctx_i;
      for (int job = 0; job < NumJobs; job++) begin
        mean_q[job] <= job_ctx_i[job].op == OP_MEAN;
        packed_q[job] <= job_ctx_i[job].row_slot != '0
            && RowLenW'(job_ctx_i[job].row_slot) == job_ctx_i[job].row_len
            && (job_ctx_i[job].out_row_bytes == RowBytesW'(16)
                || job_ctx_i[job].out_row_bytes == RowBytesW'(32))
            && 16'(job_ctx_i[job].out_row_bytes) == job_ctx_i[job].out_stride
            && (job_ctx_i[job].out_base[4:0] & (5'(job_ctx_i[job].out_row_bytes) - 5'd1)) == '0;
      end
    end
  end

  // node results at the reader
  logic head_valid;
  node_result_t [NodesPerBeat-1:0] head;
  logic [NodesPerBeat-1:0] head_join;
  logic [NodeTakeW-1:0] head_take;
  logic [6:0] head_release;
  logic head_small;
  logic head_pop;

  abx_norm_pack_intake u_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .packed_i      (packed_q),
      .mean_i        (mean_q),
      .node_valid_i  (node_valid_i),
      .node_ready_o  (node_ready_o),
      .node_i        (node_i),
      .pop_i         (head_pop),
      .head_valid_o  (head_valid),
      .head_o        (head),
      .head_join_o   (head_join),
      .head_take_o   (head_take),
      .head_release_o(head_release),
      .head_small_o  (head_small)
  );

  // node being read
  logic cur_valid_q;
  node_result_t cur_q;
  logic [1:0] cur_extra_q;
  logic [NodesPerBeat-1:0][1:0] cur_units_q;
  logic [NodesPerBeat-1:0][2:0] cur_degrees_q;
  logic cur_small_q;
  logic [SlotUnits-1:0][1:0] cur_unit_sel;
  logic [3:0] cur_chunk_q;
  logic [2:0] cur_partial_q;

  node_ctx_t cur_ctx_q;
  logic cur_short;
  logic cur_table;
  logic [4:0] cur_chunks;
  logic [RowLenW-1:0] cur_left;
  logic cur_wide;
  logic cur_half;
  logic cur_row;
  logic cur_zeros;
  logic cur_end;
  logic cur_needs_entry;
  logic [1:0] cur_entries;
  logic cur_last_partial;
  logic cur_last_read;
  logic cur_fire;
  logic cur_done;
  logic hold_q;
  logic blocked;
  logic credit_ok;
  logic start_entry;
  logic read;

  assign cur_short = cur_ctx_q.row_slot != '0;
  assign cur_chunks = cur_short ? 5'd1 : cur_ctx_q.chunks;
  assign cur_left = cur_ctx_q.row_len - RowLenW'({cur_chunk_q, 6'd0});
  assign cur_table = cur_ctx_q.op == OP_MEAN && cur_short && cur_q.partials_used == 4'd1
      && cur_small_q;

  // two-half chunks
  assign cur_wide = !cur_short && cur_left > RowLenW'(HalfLanes);
  assign cur_half = cur_short && cur_q.lane_base[5];
  assign cur_entries = cur_row && cur_wide ? 2'd2 : 2'd1;

  // rows of a failed or aborted job are dropped here, their words released.
  // an abort is taken only as a node starts, because a mean node cut after its
  // first read would leave its factor queued ahead of the next node.
  assign cur_row = cur_q.info.kind == ITEM_NODE && cur_q.err == ERR_NONE
      && cur_q.partials_used != '0 && !failed_q[cur_q.info.tag]
      && !(abort_q[cur_q.info.tag] && cur_partial_q == '0 && cur_chunk_q == '0);
  assign cur_zeros = cur_q.info.kind == ITEM_ZERO && !failed_q[cur_q.info.tag]
      && !abort_q[cur_q.info.tag];
  assign cur_end = cur_q.info.kind == ITEM_JOB_END;
  assign cur_needs_entry = cur_row ? (cur_partial_q == '0) : (cur_zeros || cur_end);
  assign cur_last_partial = 4'(cur_partial_q) == cur_q.partials_used - 4'd1;
  assign cur_last_read = cur_last_partial && 5'(cur_chunk_q) == cur_chunks - 5'd1;
  assign cur_fire = cur_partial_q[0] || cur_last_partial;

  // the cycle after a two-half pair starts takes no odd or last word and no
  // new entry, because level 0 and the entry line are still busy with it
  assign blocked = hold_q && (cur_row ? cur_fire : cur_needs_entry);

  always_comb begin
    read = 1'b0;
    cur_done = 1'b0;
    if (cur_valid_q && !blocked && (!cur_needs_entry || credit_ok)) begin
      read = cur_row;
      cur_done = !cur_row || cur_last_read;
    end
  end

  assign start_entry = cur_valid_q && !blocked && cur_needs_entry && credit_ok;
  assign head_pop = head_valid && (!cur_valid_q || cur_done);

  // registered read address
  logic [PoolAddrW-1:0] rd_addr_q;
  logic [PoolAddrW-1:0] chunk_addr_q;

  assign pool_rd_en_o = read;
  assign pool_rd_addr_o = rd_addr_q;

  assign pool_release_valid_o = cur_done && cur_q.release_words != '0;
  assign pool_release_words_o = cur_q.release_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_chunk_q   <= '0;
      cur_partial_q <= '0;
      rd_addr_q     <= '0;
      chunk_addr_q  <= '0;
      hold_q        <= 1'b0;
    end else begin
      hold_q <= read && cur_fire && cur_wide;
      if (head_pop) begin
        cur_valid_q   <= 1'b1;
        cur_chunk_q   <= '0;
        cur_partial_q <= '0;
        rd_addr_q     <= head[0].pool_base;
        chunk_addr_q  <= head[0].pool_base;
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end else if (read) begin
        if (cur_last_partial) begin
          cur_partial_q <= '0;
          cur_chunk_q   <= cur_chunk_q + 4'd1;
          rd_addr_q     <= chunk_addr_q + PoolAddrW'(1);
          chunk_addr_q  <= chunk_addr_q + PoolAddrW'(1);
        end else begin
          cur_partial_q <= cur_partial_q + 3'd1;
          rd_addr_q     <= rd_addr_q + PoolAddrW'(cur_chunks);
        end
      end
    end
  end

  // context copy at take
  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      cur_ctx_q <= node_ctx_of(job_ctx_i[head[0].info.tag]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      cur_q <= head[0];
      cur_q.release_words <= head_release;
      cur_extra_q <= 2'(head_take - NodeTakeW'(1));
      cur_small_q <= head_small;
      for (int lane = 0; lane < NodesPerBeat; lane++) begin
        cur_units_q[lane] <= head_join[lane] ? head[lane].lane_base[4:3] : head[0].lane_base[4:3];
        cur_degrees_q[lane] <= head_join[lane] ? head[lane].info.degree[2:0] : head[0].info.degree[2:0];
      end
    end
  end

  // kept units and degrees
  logic [SlotUnits-1:0][2:0] cur_unit_degree;

  always_comb begin
    for (int unit = 0; unit < SlotUnits; unit++) begin
      if (!cur_short || cur_ctx_q.row_slot == 6'd32) begin
        cur_unit_sel[unit] = 2'(unit);
        cur_unit_degree[unit] = cur_degrees_q[0];
      end else if (cur_ctx_q.row_slot == 6'd16) begin
        cur_unit_sel[unit] = {cur_units_q[unit/2][1], 1'(unit % 2)};
        cur_unit_degree[unit] = cur_degrees_q[unit/2];
      end else begin
        cur_unit_sel[unit] = cur_units_q[unit];
        cur_unit_degree[unit] = cur_degrees_q[unit];
      end
    end
  end

  // failures and job end status
  entry_meta_t new_meta;
  entry_meta_t upper_meta;

  always_comb begin
    job_tag_t tag;
    tag = cur_q.info.tag;
    new_meta = '0;
    new_meta.tag = tag;
    new_meta.node = cur_q.info.node;
    new_meta.count = cur_q.info.zero_run;
    new_meta.elem = cur_short ? '0 : RowLenW'({cur_chunk_q, 6'd0});
    new_meta.unit_sel = cur_unit_sel;
    new_meta.extra_rows = cur_extra_q;
    new_meta.lanes = cur_wide ? 6'(HalfLanes) : 6'(cur_left) * (6'(cur_extra_q) + 6'd1);
    new_meta.row_first = cur_short || cur_chunk_q == '0;
    new_meta.row_last = !cur_wide && 5'(cur_chunk_q) == cur_chunks - 5'd1;
    if (cur_zeros) begin
      new_meta.kind = ENTRY_ZEROS;
    end else if (cur_end) begin
      new_meta.kind = ENTRY_END;
    end else begin
      new_meta.kind = ENTRY_CHUNK;
    end
    new_meta.status = STATUS_OK;
    new_meta.err = ERR_NONE;
    if (cur_ctx_q.invalid) begin
      new_meta.status = STATUS_INVALID;
      new_meta.err = ERR_DESC_CHECK;
    end else if (cur_ctx_q.fetch_error) begin
      new_meta.status = STATUS_ERROR;
      new_meta.err = ERR_DESC_FETCH;
    end else if (failed_q[tag]) begin
      new_meta.status = STATUS_ERROR;
      new_meta.err = fail_err_q[tag];
      new_meta.err_node = fail_node_q[tag];
      new_meta.err_edge = fail_edge_q[tag];
    end else if (abort_q[tag] || cur_q.info.err == ERR_ABORT) begin
      new_meta.status = STATUS_ABORTED;
      new_meta.err = ERR_ABORT;
    end else if (cur_q.info.err != ERR_NONE) begin
      new_meta.status = STATUS_ERROR;
      new_meta.err = cur_q.info.err;
      new_meta.err_node = cur_q.info.node;
    end
  end

  always_comb begin
    upper_meta = new_meta;
    upper_meta.elem = new_meta.elem + RowLenW'(HalfLanes);
    upper_meta.lanes = (cur_left >= RowLenW'(Lanes)) ? 6'(HalfLanes)
        : 6'(cur_left - RowLenW'(HalfLanes));
    upper_meta.row_first = 1'b0;
    upper_meta.row_last = 5'(cur_chunk_q) == cur_chunks - 5'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
      fail_err_q <= '{default: ERR_NONE};
      fail_node_q <= '0;
      fail_edge_q <= '0;
    end else if (cur_done) begin
      if (cur_end) begin
        failed_q[cur_q.info.tag] <= 1'b0;
      end else if (cur_q.err != ERR_NONE && !failed_q[cur_q.info.tag]
                   && !abort_q[cur_q.info.tag]) begin
        failed_q[cur_q.info.tag] <= 1'b1;
        fail_err_q[cur_q.info.tag] <= cur_q.err;
        fail_node_q[cur_q.info.tag] <= cur_q.info.node;
        fail_edge_q[cur_q.info.tag] <= cur_q.err_edge;
      end
    end
  end

  // entries and their meta
  logic entry_valid_q;
  entry_meta_t entry_meta_q;
  logic upper_entry_q;
  entry_meta_t upper_meta_q;
  logic entry_table_q;
  logic [SlotUnits-1:0][2:0] entry_degree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      upper_entry_q <= 1'b0;
      entry_table_q <= 1'b0;
    end else begin
      entry_valid_q <= (read && cur_last_partial) || (start_entry && !cur_row) || upper_entry_q;
      upper_entry_q <= read && cur_last_partial && cur_wide;
      entry_table_q <= read && cur_last_partial && cur_table;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_meta_q   <= upper_entry_q ? upper_meta_q : new_meta;
    upper_meta_q   <= upper_meta;
    entry_degree_q <= cur_unit_degree;
  end

  // pairing levels
  logic tree_out_valid;
  logic tree_out_last;
  logic [2:0] tree_out_kind;
  logic [HalfLanes-1:0][LaneW-1:0] tree_out;

  abx_norm_pack_combine #(
      .Levels   (Levels),
      .OpLatency(OpLatency)
  ) u_combine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (read),
      .index_i       (cur_partial_q),
      .last_i        (cur_last_partial),
      .kind_i        (lane_kind_of(cur_ctx_q.op, cur_ctx_q.in_fmt)),
      .wide_i        (cur_wide),
      .half_i        (cur_half),
      .word_i        (pool_rd_data_i),
      .result_valid_o(tree_out_valid),
      .result_last_o (tree_out_last),
      .result_kind_o (tree_out_kind),
      .result_o      (tree_out)
  );

  // wait for tree and scaling
  localparam int unsigned ScaleLatency = 7;
  localparam int unsigned MetaLatency = CombineLatency + 1 + ScaleLatency;

  logic [MetaLatency-1:0] meta_valid_q;
  entry_meta_t [MetaLatency-1:0] meta_q;
  logic tree_valid;
  entry_meta_t tree_meta;
  logic post_valid;
  entry_meta_t post_meta;
  logic push_valid;
  entry_meta_t push_meta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[MetaLatency-2:0], entry_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q <= {meta_q[MetaLatency-2:0], entry_meta_q};
  end

  assign tree_valid = meta_valid_q[CombineLatency-1];
  assign tree_meta  = meta_q[CombineLatency-1];
  assign post_valid = meta_valid_q[CombineLatency];
  assign post_meta  = meta_q[CombineLatency];
  assign push_valid = meta_valid_q[MetaLatency-1];
  assign push_meta  = meta_q[MetaLatency-1];

  // table entries, two cycles ahead
  localparam int unsigned TableLead = CombineLatency - 2;

  logic [TableLead:0] table_valid_q;
  logic [TableLead:0][SlotUnits-1:0][2:0] table_degree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= '0;
    end else begin
      table_valid_q <= {table_valid_q[TableLead-1:0], entry_table_q};
    end
  end

  always_ff @(posedge clk_i) begin
    table_degree_q <= {table_degree_q[TableLead-1:0], entry_degree_q};
  end

  // registered combined value
  logic [HalfLanes-1:0][LaneW-1:0] post_q;
  logic post_integer_q;

  // short rows to lane 0
  always_ff @(posedge clk_i) begin
    for (int unit = 0; unit < SlotUnits; unit++) begin
      post_q[8*unit+:8] <= tree_out[8*tree_meta.unit_sel[unit]+:8];
    end
    post_integer_q <= tree_out_kind[2];
  end

  // chunk scaling
  logic recip_start;

  assign recip_start = read && cur_partial_q == '0 && cur_chunk_q == '0 && cur_ctx_q.op == OP_MEAN
      && !cur_table;

  logic [HalfLanes-1:0][LaneW-1:0] scaled;
  logic scaled_valid;
  logic [EntryCountW-1:0] factor_count;
  entry_t push_entry;

  abx_norm_scale #(
      .FactorDepth(EntryQueueDepth)
  ) u_scale (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_ctx_i      (ctx_q),
      .recip_start_i  (recip_start),
      .recip_degree_i (cur_q.info.degree),
      .recip_tag_i    (cur_q.info.tag),
      .unit_start_i   (table_valid_q[TableLead]),
      .unit_tag_i     (meta_q[TableLead].tag),
      .unit_degree_i  (table_degree_q[TableLead]),
      .value_valid_i  (post_valid && post_meta.kind == ENTRY_CHUNK),
      .value_tag_i    (post_meta.tag),
      .value_last_i   (post_meta.row_last),
      .value_integer_i(post_integer_q),
      .value_i        (post_q),
      .result_valid_o (scaled_valid),
      .result_o       (scaled),
      .factor_count_o (factor_count)
  );

  always_comb begin
    push_entry.meta = push_meta;
    push_entry.payload = push_meta.kind == ENTRY_CHUNK ? scaled : '0;
  end

  `ABX_ASSERT_IMPLIES(ScaledInStep, push_valid && push_meta.kind == ENTRY_CHUNK, scaled_valid)

  // finished entries
  logic queue_pop_valid;
  logic queue_pop;
  entry_t queue_head;
  logic [EntryCountW-1:0] queue_count;
  logic [EntryCountW-1:0] in_flight_q;
  logic queue_push_ready;

  assign credit_ok = 32'(queue_count) + 32'(in_flight_q) + 32'(cur_entries) <= EntryQueueDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (start_entry ? EntryCountW'(cur_entries) : '0)
          - EntryCountW'(push_valid);
    end
  end

  abx_fifo #(
      .Width($bits(entry_t)),
      .Depth(EntryQueueDepth)
  ) u_chunk_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(queue_push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (queue_pop_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queue_count)
  );

  abx_norm_pack_out u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (ctx_q),
      .job_abort_i       (job_abort_i),
      .entry_valid_i     (queue_pop_valid),
      .entry_ready_o     (queue_pop),
      .entry_kind_i      (queue_head.meta.kind),
      .entry_tag_i       (queue_head.meta.tag),
      .entry_node_i      (queue_head.meta.node),
      .entry_elem_i      (queue_head.meta.elem),
      .entry_lanes_i     (queue_head.meta.lanes),
      .entry_extra_rows_i(queue_head.meta.extra_rows),
      .entry_row_first_i (queue_head.meta.row_first),
      .entry_row_last_i  (queue_head.meta.row_last),
      .entry_count_i     (queue_head.meta.count),
      .entry_status_i    (queue_head.meta.status),
      .entry_err_i       (queue_head.meta.err),
      .entry_err_node_i  (queue_head.meta.err_node),
      .entry_err_edge_i  (queue_head.meta.err_edge),
      .entry_payload_i   (queue_head.payload),
      .out_valid_o       (out_valid_o),
      .out_ready_i       (out_ready_i),
      .out_o             (out_o)
  );

  `ABX_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `ABX_ASSERT_IMPLIES(SharedRowsSlotted, cur_valid_q && cur_extra_q != '0,
                      cur_short && packed_q[cur_q.info.tag] && cur_q.partials_used == 4'd1)
  `ABX_ASSERT_IMPLIES(SharedRowsFitHalf, cur_valid_q && cur_extra_q != '0,
                      32'(cur_ctx_q.row_slot) * (32'(cur_extra_q) + 1) <= HalfLanes)
  `ABX_ASSERT_IMPLIES(QueueHasRoom, push_valid, queue_push_ready)
  `ABX_ASSERT_IMPLIES(TreeResultInStep, tree_valid && tree_meta.kind == ENTRY_CHUNK,
                      tree_out_valid && tree_out_last)
  `ABX_ASSERT_IMPLIES(TreeResultExpected, tree_out_valid && tree_out_last,
                      tree_valid && tree_meta.kind == ENTRY_CHUNK)
  `ABX_ASSERT_IMPLIES(SharedMeanRowsTabled,
                      cur_valid_q && cur_row && cur_extra_q != '0 && cur_ctx_q.op == OP_MEAN,
                      cur_table)
  `ABX_ASSERT_IMPLIES(TableInStep, table_valid_q[TableLead],
                      meta_valid_q[TableLead] && meta_q[TableLead].kind == ENTRY_CHUNK)
  // a long mean node keeps its factor from its first chunk to its last, so
  // while it waits for credit between chunks it holds one factor with no
  // entry in flight
  `ABX_ASSERT_NEVER(FactorsOutnumberEntries, 32'(factor_count) > 32'(in_flight_q) + 1)
  `ABX_ASSERT_IMPLIES(StartedRowFinishes, cur_done && (cur_chunk_q != '0 || cur_partial_q != '0),
                      read && cur_last_read)
  `ABX_ASSERT_NEVER(CreditOverrun, 32'(queue_count) + 32'(in_flight_q) > EntryQueueDepth)
  `ABX_ASSERT_IMPLIES(
      LaneBaseFits, cur_valid_q && cur_row,
      cur_short ? (cur_q.lane_base & (cur_ctx_q.row_slot - 6'd1)) == '0 : cur_q.lane_base == '0)
`ifndef SYNTHESIS
  logic [PoolAddrW-1:0] rd_addr_expected;

  assign rd_addr_expected = cur_q.pool_base + PoolAddrW'(cur_partial_q) * PoolAddrW'(cur_chunks)
      + PoolAddrW'(cur_chunk_q);

  `ABX_ASSERT_IMPLIES(ReadAddressInStep, read, rd_addr_q == rd_addr_expected)

  // a context holds from before its job starts until it completes, so ctx_q must
  // match the input from the cycle after its first node is taken until its end leaves.
  logic [NumJobs-1:0] job_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= '0;
    end else begin
      for (int job = 0; job < NumJobs; job++) begin
        if (out_valid_o && out_ready_i && out_o.kind == OUT_JOB_END
            && out_o.tag == job_tag_t'(job)) begin
          job_open_q[job] <= 1'b0;
        end else if (head_pop && head[0].info.tag == job_tag_t'(job)) begin
          job_open_q[job] <= 1'b1;
        end
      end
    end
  end

  for (genvar job = 0; job < NumJobs; job++) begin : g_ctx_check
    `ABX_ASSERT_IMPLIES(ContextCopyCurrent, job_open_q[job], ctx_q[job] == job_ctx_i[job])
  end
`endif

endmodule
