`include "abx_assert.svh"

module abx_norm_pack
  import abx_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  job_ctx_t     [NumJobs-1:0]            job_ctx_i,
    input  logic         [NumJobs-1:0]            job_abort_i,
    input  logic         [ NodesPerBeat-1:0]      node_valid_i,
    output logic         [ NodesPerBeat-1:0]      node_ready_o,
    input  node_result_t [ NodesPerBeat-1:0]      node_i,
    output logic                                  pool_rd_en_o,
    output logic         [        5:0]            pool_rd_addr_o,
    input  logic         [  Lanes-1:0][LaneW-1:0] pool_rd_data_i,
    output logic                                  pool_release_valid_o,
    output logic         [        6:0]            pool_release_words_o,
    output logic                                  out_valid_o,
    input  logic                                  out_ready_i,
    output out_piece_t                            out_o
);

  localparam int unsigned PoolAddrW = 6;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam int unsigned Levels = 3;
  localparam int unsigned OpLatency = 4;
  localparam int unsigned CombineLatency = Levels * OpLatency + Levels - 1;
  localparam int unsigned NodeQueueDepth = 8;
  localparam int unsigned NodeCountW = $clog2(NodeQueueDepth + 1);
  localparam int unsigned NodeTakeW = $clog2(NodesPerBeat + 1);
  localparam int unsigned SlotUnits = HalfLanes / 8;
  localparam int unsigned TableDegrees = 8;
  localparam int unsigned EntryQueueDepth = 32;
  localparam int unsigned EntryCountW = $clog2(EntryQueueDepth + 1);

  typedef enum logic [1:0] {
    ENTRY_CHUNK,
    ENTRY_ZEROS,
    ENTRY_END
  } entry_kind_e;

  // one entry is half a pool word, the lanes of one output row from elem on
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

  // job state, first failure in CSR order
  logic [NumJobs-1:0] failed_q;
  err_e [NumJobs-1:0] fail_err_q;
  node_t [NumJobs-1:0] fail_node_q;
  edge_idx_t [NumJobs-1:0] fail_edge_q;

  // jobs whose short rows may share an entry: whole row slots laid back to
  // back in memory, one line holding two or four of them
  logic [NumJobs-1:0] packed_q;
  logic [NumJobs-1:0] mean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packed_q <= '0;
      mean_q   <= '0;
    end else begin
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

  // mean nodes of degree 1 to 8 take their reciprocal from a table, which
  // serves every row of an entry in the same cycle
  function automatic logic table_degree(input logic [31:0] degree);
    return degree != '0 && degree <= 32'(TableDegrees);
  endfunction

  // a result that may share an entry with the one pushed before it is marked
  // on the way in, so that the head takes only a chain of these marks
  logic [NodesPerBeat-1:0] node_ready;
  logic [NodeTakeW-1:0] node_push_count;
  logic [NodeCountW-1:0] node_free;
  logic [NodesPerBeat-1:0] node_alone;
  logic [NodesPerBeat-1:0] node_link;
  logic [$clog2(NodesPerBeat)-1:0] last_lane;
  node_result_t last_push_q;
  logic last_alone_q;

  always_comb begin
    node_push_count = '0;
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      node_ready[lane] = 32'(node_free) > lane;
      node_push_count = node_push_count + NodeTakeW'(node_valid_i[lane] && node_ready[lane]);
      node_alone[lane] = node_i[lane].info.kind != ITEM_NODE || node_i[lane].err != ERR_NONE
          || node_i[lane].info.err != ERR_NONE || node_i[lane].partials_used != 4'd1
          || !packed_q[node_i[lane].info.tag]
          || (mean_q[node_i[lane].info.tag] && !table_degree(node_i[lane].info.degree));
    end
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      node_result_t prior;
      logic prior_alone;
      prior = lane == 0 ? last_push_q : node_i[(lane+NodesPerBeat-1)%NodesPerBeat];
      prior_alone = lane == 0 ? last_alone_q : node_alone[(lane+NodesPerBeat-1)%NodesPerBeat];
      node_link[lane] = !node_alone[lane] && !prior_alone
          && node_i[lane].info.tag == prior.info.tag
          && node_i[lane].pool_base == prior.pool_base
          && node_i[lane].lane_base[5] == prior.lane_base[5]
          && prior.release_words == '0
          && node_i[lane].info.node == prior.info.node + node_t'(1);
    end
  end

  assign node_ready_o = node_ready;
  assign last_lane = $bits(last_lane)'(node_push_count - NodeTakeW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_alone_q <= 1'b1;
    end else if (node_push_count != '0) begin
      last_alone_q <= node_alone[last_lane];
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_push_count != '0) begin
      last_push_q <= node_i[last_lane];
    end
  end

  // node results in front of the reader
  logic [NodesPerBeat-1:0] head_valid;
  node_result_t [NodesPerBeat-1:0] head;
  logic [NodesPerBeat-1:0] head_link;
  logic head_pop;
  logic [NodeTakeW-1:0] head_take;
  // waiver: the fill level is not needed, the free count gives the ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NodeCountW-1:0] node_count;
  /* verilator lint_on UNUSEDSIGNAL */

  abx_reduce_queue #(
      .Depth (NodeQueueDepth),
      .Pushes(NodesPerBeat),
      .Pops  (NodesPerBeat)
  ) u_node_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_count_i(node_push_count),
      .push_data_i (node_i),
      .push_side_i (node_link),
      .free_o      (node_free),
      .pop_valid_o (head_valid),
      .pop_count_i (head_take),
      .pop_data_o  (head),
      .pop_side_o  (head_link),
      .count_o     (node_count)
  );

  // consecutive nodes that end in the same half of one pool word with a
  // single partial are read together, at most one half word of rows
  logic [NodesPerBeat-1:0] head_join;
  logic [6:0] head_release;

  always_comb begin
    logic chain;
    chain = 1'b1;
    head_join[0] = 1'b1;
    for (int lane = 1; lane < NodesPerBeat; lane++) begin
      chain = chain && head_valid[lane] && head_link[lane];
      head_join[lane] = chain;
    end
    head_take = '0;
    head_release = '0;
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      head_take = head_take + NodeTakeW'(head_join[lane]);
      head_release = head_release | (head_join[lane] ? head[lane].release_words : '0);
    end
    if (!head_pop) begin
      head_take = '0;
    end
  end

  // node being read, with the nodes that share its entry
  logic cur_valid_q;
  node_result_t cur_q;
  logic [1:0] cur_extra_q;
  logic [NodesPerBeat-1:0][1:0] cur_units_q;
  logic [NodesPerBeat-1:0][2:0] cur_degrees_q;
  logic cur_small_q;
  logic [SlotUnits-1:0][1:0] cur_unit_sel;
  logic [3:0] cur_chunk_q;
  logic [2:0] cur_partial_q;

  // waiver: the context is read for its row shape, formats and status fields only
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t cur_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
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

  assign cur_ctx = job_ctx_i[cur_q.info.tag];
  assign cur_short = cur_ctx.row_slot != '0;
  assign cur_chunks = cur_short ? 5'd1 : cur_ctx.chunks;
  assign cur_left = cur_ctx.row_len - RowLenW'({cur_chunk_q, 6'd0});
  assign cur_table = cur_ctx.op == OP_MEAN && cur_short && cur_q.partials_used == 4'd1 && cur_small_q;

  // a chunk of more than 32 lanes is combined in two halves on consecutive
  // cycles, a short row only in the half that holds its row slot
  assign cur_wide = !cur_short && cur_left > RowLenW'(HalfLanes);
  assign cur_half = cur_short && cur_q.lane_base[5];
  assign cur_entries = cur_row && cur_wide ? 2'd2 : 2'd1;

  // rows of a failed or aborted job are dropped here, their words released.
  // an abort is taken only between chunks, because a chunk cut after its even
  // partial would leave that partial held in the pairing stages.
  assign cur_row = cur_q.info.kind == ITEM_NODE && cur_q.err == ERR_NONE
      && cur_q.partials_used != '0 && !failed_q[cur_q.info.tag]
      && !(job_abort_i[cur_q.info.tag] && cur_partial_q == '0);
  assign cur_zeros = cur_q.info.kind == ITEM_ZERO && !failed_q[cur_q.info.tag]
      && !job_abort_i[cur_q.info.tag];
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
  assign head_pop = head_valid[0] && (!cur_valid_q || cur_done);

  assign pool_rd_en_o = read;
  always_comb begin
    logic [PoolAddrW-1:0] offset;
    offset = PoolAddrW'(cur_partial_q) * PoolAddrW'(cur_chunks) + PoolAddrW'(cur_chunk_q);
    pool_rd_addr_o = cur_q.pool_base + offset;
  end

  assign pool_release_valid_o = cur_done && cur_q.release_words != '0;
  assign pool_release_words_o = cur_q.release_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_chunk_q   <= '0;
      cur_partial_q <= '0;
      hold_q        <= 1'b0;
    end else begin
      hold_q <= read && cur_fire && cur_wide;
      if (head_pop) begin
        cur_valid_q   <= 1'b1;
        cur_chunk_q   <= '0;
        cur_partial_q <= '0;
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end else if (read) begin
        if (cur_last_partial) begin
          cur_partial_q <= '0;
          cur_chunk_q   <= cur_chunk_q + 4'd1;
        end else begin
          cur_partial_q <= cur_partial_q + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      cur_q <= head[0];
      cur_q.release_words <= head_release;
      cur_extra_q <= 2'(head_take - NodeTakeW'(1));
      cur_small_q <= table_degree(head[0].info.degree);
      for (int lane = 0; lane < NodesPerBeat; lane++) begin
        cur_units_q[lane] <= head_join[lane] ? head[lane].lane_base[4:3] : head[0].lane_base[4:3];
        cur_degrees_q[lane] <= head_join[lane] ? head[lane].info.degree[2:0] : head[0].info.degree[2:0];
      end
    end
  end

  // 8-lane units of the combined half that the entry keeps, in order, and
  // the low degree bits of the row in each
  logic [SlotUnits-1:0][2:0] cur_unit_degree;

  always_comb begin
    for (int unit = 0; unit < SlotUnits; unit++) begin
      if (!cur_short || cur_ctx.row_slot == 6'd32) begin
        cur_unit_sel[unit] = 2'(unit);
        cur_unit_degree[unit] = cur_degrees_q[0];
      end else if (cur_ctx.row_slot == 6'd16) begin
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
    if (cur_ctx.invalid) begin
      new_meta.status = STATUS_INVALID;
      new_meta.err = ERR_DESC_CHECK;
    end else if (cur_ctx.fetch_error) begin
      new_meta.status = STATUS_ERROR;
      new_meta.err = ERR_DESC_FETCH;
    end else if (failed_q[tag]) begin
      new_meta.status = STATUS_ERROR;
      new_meta.err = fail_err_q[tag];
      new_meta.err_node = fail_node_q[tag];
      new_meta.err_edge = fail_edge_q[tag];
    end else if (job_abort_i[tag] || cur_q.info.err == ERR_ABORT) begin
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
                   && !job_abort_i[cur_q.info.tag]) begin
        failed_q[cur_q.info.tag] <= 1'b1;
        fail_err_q[cur_q.info.tag] <= cur_q.err;
        fail_node_q[cur_q.info.tag] <= cur_q.info.node;
        fail_edge_q[cur_q.info.tag] <= cur_q.err_edge;
      end
    end
  end

  // word stream into the combine tree
  logic word_valid_q;
  logic [2:0] word_index_q;
  logic word_last_q;
  logic [2:0] word_kind_q;
  logic word_wide_q;
  logic word_half_q;
  logic entry_valid_q;
  entry_meta_t entry_meta_q;
  logic upper_entry_q;
  entry_meta_t upper_meta_q;
  logic entry_table_q;
  logic [SlotUnits-1:0][2:0] entry_degree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q  <= 1'b0;
      entry_valid_q <= 1'b0;
      upper_entry_q <= 1'b0;
      entry_table_q <= 1'b0;
    end else begin
      word_valid_q  <= read;
      entry_valid_q <= (read && cur_last_partial) || (start_entry && !cur_row) || upper_entry_q;
      upper_entry_q <= read && cur_last_partial && cur_wide;
      entry_table_q <= read && cur_last_partial && cur_table;
    end
  end

  always_ff @(posedge clk_i) begin
    word_index_q <= cur_partial_q;
    word_last_q  <= cur_last_partial;
    word_kind_q  <= lane_kind_of(cur_ctx.op, cur_ctx.in_fmt);
    word_wide_q  <= cur_wide;
    word_half_q  <= cur_half;
    entry_meta_q <= upper_entry_q ? upper_meta_q : new_meta;
    upper_meta_q <= upper_meta;
    entry_degree_q <= cur_unit_degree;
  end

  // three pairing levels, ((S0+S1)+(S2+S3))+((S4+S5)+(S6+S7)), absent partials
  // adding the identity; each level combines half a word per cycle
  logic [Levels:1] stage_valid;
  logic [Levels:1] stage_half;
  logic [Levels:1][2:0] stage_index;
  logic [Levels:1] stage_last;
  logic [Levels:1][2:0] stage_kind;
  logic [Levels:1][HalfLanes-1:0][LaneW-1:0] stage_data;

  // level 0 takes a whole word per cycle and keeps the upper half of a
  // two-half pair for the next cycle
  logic [1:0][HalfLanes-1:0][LaneW-1:0] word_halves;
  logic [1:0][HalfLanes-1:0][LaneW-1:0] held0_q;
  logic held0_valid_q;
  logic word_odd;
  logic word_fire;
  logic word_sel;
  logic upper_valid_q;
  logic [2:0] upper_index_q;
  logic upper_last_q;
  logic [2:0] upper_kind_q;
  logic [HalfLanes-1:0][LaneW-1:0] upper_q;

  assign word_halves = pool_rd_data_i;
  assign word_odd = word_index_q[0];
  assign word_fire = word_valid_q && (word_odd || word_last_q);
  assign word_sel = !word_wide_q && word_half_q;

  always_ff @(posedge clk_i) begin
    if (word_valid_q && !word_odd) begin
      held0_q <= word_halves;
    end
    upper_q       <= word_halves[1];
    upper_index_q <= word_index_q;
    upper_last_q  <= word_last_q;
    upper_kind_q  <= word_kind_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_valid_q <= 1'b0;
      held0_valid_q <= 1'b0;
    end else begin
      upper_valid_q <= word_fire && word_wide_q;
      if (word_valid_q) begin
        held0_valid_q <= !word_odd && !word_last_q;
      end
    end
  end

  // operand selects of level 0, one hot and formed a cycle ahead from the
  // values that the registers above take, to keep them off the adder inputs
  typedef struct packed {
    logic a_held_upper;
    logic a_held_lower;
    logic a_word_lower;
    logic a_word_upper;
    logic b_upper;
    logic b_word_lower;
    logic b_word_upper;
  } operand_sel_t;

  operand_sel_t sel_q;
  logic [LaneW-1:0] sel_identity_q;

  always_ff @(posedge clk_i) begin
    logic upper_next;
    logic odd_next;
    logic half_next;
    logic [LaneW-1:0] identity_next;
    upper_next = word_fire && word_wide_q;
    odd_next   = cur_partial_q[0];
    half_next  = !cur_wide && cur_half;
    sel_q.a_held_upper <= upper_next || (odd_next && half_next);
    sel_q.a_held_lower <= !upper_next && odd_next && !half_next;
    sel_q.a_word_lower <= !upper_next && !odd_next && !half_next;
    sel_q.a_word_upper <= !upper_next && !odd_next && half_next;
    sel_q.b_upper <= upper_next && word_odd;
    sel_q.b_word_lower <= !upper_next && odd_next && !half_next;
    sel_q.b_word_upper <= !upper_next && odd_next && half_next;
    identity_next = upper_next ? lane_identity_of(word_kind_q) :
        lane_identity_of(lane_kind_of(cur_ctx.op, cur_ctx.in_fmt));
    sel_identity_q <= (upper_next ? word_odd : odd_next) ? '0 : identity_next;
  end

  `ABX_ASSERT_NEVER(UpperHalfCollides, word_fire && upper_valid_q)
  `ABX_ASSERT_IMPLIES(WordOddHasPartner, word_valid_q && word_odd, held0_valid_q)
  `ABX_ASSERT_IMPLIES(WordEvenNotOverwritten, word_valid_q && !word_odd, !held0_valid_q)

  for (genvar level = 0; level < Levels; level++) begin : g_level
    logic fire;
    logic half;
    logic [2:0] index;
    logic last;
    logic [2:0] kind;
    logic [HalfLanes-1:0][LaneW-1:0] a;
    logic [HalfLanes-1:0][LaneW-1:0] b;
    logic [HalfLanes-1:0] lane_valid;
    logic [OpLatency-1:0] valid_q;
    logic [OpLatency-1:0] half_q;
    logic [OpLatency-1:0][2:0] index_q;
    logic [OpLatency-1:0] last_q;
    logic [OpLatency-1:0][2:0] kind_q;

    if (level == 0) begin : g_first
      // the held word's upper half is still in place during the second
      // cycle, since an even word that follows lands only at its end
      always_comb begin
        if (upper_valid_q) begin
          fire  = 1'b1;
          half  = 1'b1;
          index = upper_index_q;
          last  = upper_last_q;
          kind  = upper_kind_q;
        end else begin
          fire  = word_fire;
          half  = word_sel;
          index = word_index_q;
          last  = word_last_q;
          kind  = word_kind_q;
        end
        for (int lane = 0; lane < HalfLanes; lane++) begin
          a[lane] = ({LaneW{sel_q.a_held_upper}} & held0_q[1][lane])
              | ({LaneW{sel_q.a_held_lower}} & held0_q[0][lane])
              | ({LaneW{sel_q.a_word_lower}} & word_halves[0][lane])
              | ({LaneW{sel_q.a_word_upper}} & word_halves[1][lane]);
          b[lane] = ({LaneW{sel_q.b_upper}} & upper_q[lane])
              | ({LaneW{sel_q.b_word_lower}} & word_halves[0][lane])
              | ({LaneW{sel_q.b_word_upper}} & word_halves[1][lane]) | sel_identity_q;
        end
      end
    end else begin : g_upper
      // the result of the level below is registered here, with the operand
      // selects formed from it a cycle ahead, to keep the lane output select
      // and this one out of the same cycle as the integer adder
      logic in_valid_q;
      logic in_half_q;
      logic [2:0] in_index_q;
      logic in_last_q;
      logic [2:0] in_kind_q;
      logic [HalfLanes-1:0][LaneW-1:0] in_data_q;
      logic [1:0][HalfLanes-1:0][LaneW-1:0] held_q;
      logic [1:0] held_valid_q;
      logic odd;
      logic pick_held_upper_q;
      logic pick_held_lower_q;
      logic pick_in_q;
      logic [LaneW-1:0] pick_identity_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          in_valid_q <= 1'b0;
        end else begin
          in_valid_q <= stage_valid[level];
        end
      end

      always_ff @(posedge clk_i) begin
        logic odd_next;
        in_half_q  <= stage_half[level];
        in_index_q <= stage_index[level];
        in_last_q  <= stage_last[level];
        in_kind_q  <= stage_kind[level];
        in_data_q  <= stage_data[level];
        odd_next = stage_index[level][level];
        pick_held_upper_q <= odd_next && stage_half[level];
        pick_held_lower_q <= odd_next && !stage_half[level];
        pick_in_q <= odd_next;
        pick_identity_q <= odd_next ? '0 : lane_identity_of(stage_kind[level]);
      end

      assign odd   = in_index_q[level];
      assign fire  = in_valid_q && (odd || in_last_q);
      assign half  = in_half_q;
      assign index = in_index_q;
      assign last  = in_last_q;
      assign kind  = in_kind_q;

      always_ff @(posedge clk_i) begin
        if (in_valid_q && !odd) begin
          held_q[in_half_q] <= in_data_q;
        end
      end

      for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_pick
        assign a[lane] = ({LaneW{pick_held_upper_q}} & held_q[1][lane])
            | ({LaneW{pick_held_lower_q}} & held_q[0][lane])
            | ({LaneW{!pick_in_q}} & in_data_q[lane]);
        assign b[lane] = ({LaneW{pick_in_q}} & in_data_q[lane]) | pick_identity_q;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          held_valid_q <= '0;
        end else if (in_valid_q) begin
          held_valid_q[half] <= !odd && !in_last_q;
        end
      end

      `ABX_ASSERT_IMPLIES(OddHasPartner, in_valid_q && odd, held_valid_q[half])
      `ABX_ASSERT_IMPLIES(EvenNotOverwritten, in_valid_q && !odd, !held_valid_q[half])
    end

    for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_lane
      abx_lane_op u_op (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (fire),
          .kind_i  (kind),
          .a_i     (a[lane]),
          .b_i     (b[lane]),
          .valid_o (lane_valid[lane]),
          .result_o(stage_data[level+1][lane])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[OpLatency-2:0], fire};
      end
    end

    always_ff @(posedge clk_i) begin
      half_q  <= {half_q[OpLatency-2:0], half};
      index_q <= {index_q[OpLatency-2:0], index};
      last_q  <= {last_q[OpLatency-2:0], last};
      kind_q  <= {kind_q[OpLatency-2:0], kind};
    end

    assign stage_valid[level+1] = valid_q[OpLatency-1];
    assign stage_half[level+1]  = half_q[OpLatency-1];
    assign stage_index[level+1] = index_q[OpLatency-1];
    assign stage_last[level+1]  = last_q[OpLatency-1];
    assign stage_kind[level+1]  = kind_q[OpLatency-1];

    `ABX_ASSERT(LanesAgree, lane_valid == '0 || lane_valid == '1)
  end

  `ABX_ASSERT_IMPLIES(RootIsLast, stage_valid[Levels], stage_last[Levels])
  `ABX_ASSERT_IMPLIES(RootIndexKnown, stage_valid[Levels], !$isunknown(stage_index[Levels]))

  // entries wait out the tree, one register and the scaling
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

  // table entries with their row degrees, handed to the scaling two cycles
  // ahead of their value so that the unit factors are ready with it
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

  // combined value, registered ahead of the scaling
  logic [HalfLanes-1:0][LaneW-1:0] post_q;
  logic post_integer_q;

  // short rows move down from their slots to lane 0, one after another
  always_ff @(posedge clk_i) begin
    for (int unit = 0; unit < SlotUnits; unit++) begin
      post_q[8*unit+:8] <= stage_data[Levels][8*tree_meta.unit_sel[unit]+:8];
    end
    post_integer_q <= stage_kind[Levels][2];
  end

  // scaling of each chunk, with the degree reciprocal of every mean node
  logic [HalfLanes-1:0][LaneW-1:0] scaled;
  logic scaled_valid;
  logic [EntryCountW-1:0] factor_count;
  entry_t push_entry;

  abx_norm_scale #(
      .FactorDepth(EntryQueueDepth)
  ) u_scale (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_ctx_i      (job_ctx_i),
      .recip_start_i  (read && cur_partial_q == '0 && cur_chunk_q == '0 && cur_ctx.op == OP_MEAN
                       && !cur_table),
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
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_ctx_i        (job_ctx_i),
      .job_abort_i      (job_abort_i),
      .entry_valid_i    (queue_pop_valid),
      .entry_ready_o    (queue_pop),
      .entry_kind_i     (queue_head.meta.kind),
      .entry_tag_i      (queue_head.meta.tag),
      .entry_node_i     (queue_head.meta.node),
      .entry_elem_i     (queue_head.meta.elem),
      .entry_lanes_i    (queue_head.meta.lanes),
      .entry_extra_rows_i(queue_head.meta.extra_rows),
      .entry_row_first_i(queue_head.meta.row_first),
      .entry_row_last_i (queue_head.meta.row_last),
      .entry_count_i    (queue_head.meta.count),
      .entry_status_i   (queue_head.meta.status),
      .entry_err_i      (queue_head.meta.err),
      .entry_err_node_i (queue_head.meta.err_node),
      .entry_err_edge_i (queue_head.meta.err_edge),
      .entry_payload_i  (queue_head.payload),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_o)
  );

  `ABX_ASSERT_KNOWN(NodeValidKnown, node_valid_i)
  `ABX_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `ABX_ASSERT_NEVER(NodeValidGaps, ((node_valid_i + 1'b1) & node_valid_i) != '0)
  `ABX_ASSERT_IMPLIES(SharedRowsSlotted, cur_valid_q && cur_extra_q != '0,
                      cur_short && packed_q[cur_q.info.tag] && cur_q.partials_used == 4'd1)
  `ABX_ASSERT_IMPLIES(SharedRowsFitHalf, cur_valid_q && cur_extra_q != '0,
                      32'(cur_ctx.row_slot) * (32'(cur_extra_q) + 1) <= HalfLanes)
  `ABX_ASSERT_IMPLIES(QueueHasRoom, push_valid, queue_push_ready)
  `ABX_ASSERT_IMPLIES(TreeResultInStep, tree_valid && tree_meta.kind == ENTRY_CHUNK,
                      stage_valid[Levels] && stage_last[Levels])
  `ABX_ASSERT_IMPLIES(TreeResultExpected, stage_valid[Levels] && stage_last[Levels],
                      tree_valid && tree_meta.kind == ENTRY_CHUNK)
  for (genvar lane = 0; lane < NodesPerBeat; lane++) begin : g_node_check
    `ABX_ASSERT_IMPLIES(PartialsFit, node_valid_i[lane], node_i[lane].partials_used <= 4'd8)
    `ABX_ASSERT_HANDSHAKE(NodeStable, node_valid_i[lane], node_ready_o[0], node_i[lane])
  end
  `ABX_COVER(SeveralRowsShared, head_pop && head_take > NodeTakeW'(2))
  `ABX_COVER(SeveralMeanRowsShared, head_pop && head_take > NodeTakeW'(1) && mean_q[head[0].info.tag])
  `ABX_ASSERT_IMPLIES(SharedMeanRowsTabled, cur_valid_q && cur_row && cur_extra_q != '0
                      && cur_ctx.op == OP_MEAN, cur_table)
  `ABX_ASSERT_IMPLIES(TableInStep, table_valid_q[TableLead], meta_valid_q[TableLead]
                      && meta_q[TableLead].kind == ENTRY_CHUNK)
  `ABX_ASSERT_NEVER(FactorsOutnumberEntries, factor_count > in_flight_q)
  `ABX_ASSERT_NEVER(CreditOverrun, 32'(queue_count) + 32'(in_flight_q) > EntryQueueDepth)
  `ABX_ASSERT_IMPLIES(
      LaneBaseFits, cur_valid_q && cur_row,
      cur_short ? (cur_q.lane_base & (cur_ctx.row_slot - 6'd1)) == '0 : cur_q.lane_base == '0)

endmodule
