module abx_sampler_formal
  import abx_pkg::*;
  import abx_sampler_pkg::*;
#(
    parameter int unsigned Lines        = 4,
    parameter int unsigned QueueEntries = 4,
    parameter int unsigned MissEntries  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // job contexts, taken in the first cycle and held
    input logic  [NumJobs-1:0] weighted_i,
    input addr_t [NumJobs-1:0] col_base_i,
    input addr_t [NumJobs-1:0] weight_base_i,

    input logic      pk_req_ready_i,
    input logic      pk_rsp_valid_i,
    input desc_rsp_t rsp_i,
    input logic      edge_ready_i,

    // aborts in any pattern
    input logic [NumJobs-1:0] job_abort_i,

    // free choice of the tracked pick
    input logic pick_i,
    input logic pick_lane_i
);

  localparam int unsigned CountW = 8;

  typedef logic [CountW-1:0] count_t;
  typedef count_t [NumJobs-1:0] job_counts_t;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  logic [NumJobs-1:0] weighted_q;
  addr_t [NumJobs-1:0] col_base_q;
  addr_t [NumJobs-1:0] weight_base_q;
  job_ctx_t [NumJobs-1:0] job_ctx;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      weighted_q <= weighted_i;
      col_base_q <= col_base_i;
      weight_base_q <= weight_base_i;
    end
  end

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      assume (col_base_q[j] < addr_t'(4096) && weight_base_q[j] < addr_t'(4096));
      job_ctx[j] = '0;
      job_ctx[j].op = weighted_q[j] ? OP_WSUM : OP_SUM;
      job_ctx[j].col_base = col_base_q[j];
      job_ctx[j].weight_base = weight_base_q[j];
      job_ctx[j].sampled = 1'b1;
    end
  end

  logic pk_req_valid;
  desc_req_t pk_req;
  logic edge_valid;
  edge_beat_t edge_beat;
  events_t events;
  logic unused_item_ready;

  abx_sampler #(
      .Lines       (Lines),
      .QueueEntries(QueueEntries),
      .MissEntries (MissEntries)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_ctx_i     (job_ctx),
      .job_abort_i   (job_abort_i),
      .item_valid_i  (1'b0),
      .item_ready_o  (unused_item_ready),
      .item_i        ('0),
      .pk_req_valid_o(pk_req_valid),
      .pk_req_ready_i(pk_req_ready_i),
      .pk_req_o      (pk_req),
      .pk_rsp_valid_i(pk_rsp_valid_i),
      .rsp_i         (rsp_i),
      .edge_valid_o  (edge_valid),
      .edge_ready_i  (edge_ready_i),
      .edge_o        (edge_beat),
      .events_o      (events)
  );

  // blocks from the cut generator: held until taken, picks only on nodes,
  // two picks a block from an even position within the fanout. edges and
  // bases are kept small, so that picks share lines often and the adders
  // stay cheap for the solver.
  logic pair_valid;
  logic pair_ready;
  pick_pair_t pair;
  logic pair_hold_q;
  pick_pair_t pair_held_q;

  assign pair_valid = u_dut.pair_valid;
  assign pair_ready = u_dut.pair_ready;
  assign pair = u_dut.pair;

  always_comb begin
    assume (pair.count <= 2'd2);
    assume (pair.edge_base < 32'd64 && pair.offset[0] < 32'd64 && pair.offset[1] < 32'd64);
    assume (pair.index[0] == 1'b0 && 32'(pair.index) + 32'(pair.count) <= MaxFanout);
    if (pair.kind != ITEM_NODE) begin
      assume (pair.count == '0);
    end
    if (pair_hold_q) begin
      assume (pair_valid && pair == pair_held_q);
    end
  end

  // descriptor reads: a line's two beats, each once, only after its request
  logic [Lines-1:0] outstanding_q;
  logic [Lines-1:0][1:0] got_q;
  logic [DescDestW-1:0] rsp_dest;

  assign rsp_dest = rsp_i.dest;

  always_comb begin
    if (pk_rsp_valid_i) begin
      assume (32'(rsp_dest) < Lines);
      assume (outstanding_q[rsp_dest] && !got_q[rsp_dest][rsp_i.beat]);
    end
  end

  // the picks held in the unit, oldest first. the output buffer comes
  // first, then the beat stage, the pick queue from its head, and the
  // lookup's stages b and a. a queue head whose first pick has left holds
  // only its second.
  localparam int unsigned OutDepth = 4;
  localparam int unsigned Places = OutDepth + 1 + QueueEntries + 2;

  typedef struct packed {
    logic [2:0] count;
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    edge_idx_t [1:0] edge_num;
  } held_t;

  function automatic held_t beat_picks(input logic valid, input edge_beat_t beat);
    held_t held;
    held = '0;
    if (valid && beat.kind == ITEM_NODE) begin
      held.count = beat.count;
      held.tag = beat.tag;
      held.slot = beat.slot;
      held.pos = beat.pos;
      held.edge_num = beat.lane_edge[1:0];
    end
    return held;
  endfunction

  function automatic held_t head_picks(input logic valid, input pick_head_t head);
    held_t held;
    held = '0;
    if (valid && head.kind == ITEM_NODE) begin
      held.count = 3'(head.count);
      held.tag = head.tag;
      held.slot = head.slot;
      held.pos = 32'(head.index);
      held.edge_num = head.edge_num;
    end
    return held;
  endfunction

  function automatic logic ring_ok(input int unsigned depth, input int unsigned count,
                                   input int unsigned rd_ptr, input int unsigned wr_ptr);
    int unsigned end_ptr;
    end_ptr = rd_ptr + count;
    if (end_ptr >= depth) begin
      end_ptr = end_ptr - depth;
    end
    return count <= depth && rd_ptr < depth && wr_ptr == end_ptr;
  endfunction

  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [$clog2(OutDepth)-1:0] out_rd_ptr;
  logic queue_ok;
  logic [QueueEntries-1:0] queue_valid;
  pick_head_t [QueueEntries-1:0] queue_slot;
  logic half;
  logic a_half;
  pick_head_t a_head;
  held_t [Places-1:0] held;
  job_counts_t [Places-1:0] older;
  job_counts_t total;

  assign out_count = u_dut.u_beat.u_out_fifo.count_q;
  assign out_rd_ptr = u_dut.u_beat.u_out_fifo.g_flops.rd_ptr_q;
  assign half = u_dut.u_beat.half_q;
  assign a_half = u_dut.u_lookup.a_half_q;
  assign a_head = u_dut.u_lookup.a_q;

  // pick queue entries from the head. in its RAM form (35 entries and up)
  // the induction step had not finished after 25 minutes, so the harness
  // takes only the form in flops.
  if (QueueEntries * $bits(queue_entry_t) <= abx_ram_pkg::FlopMaxBits) begin : g_queue
    logic [$clog2(QueueEntries+1)-1:0] count;
    logic [  $clog2(QueueEntries)-1:0] rd_ptr;

    assign count = u_dut.u_pick_queue.count_q;
    assign rd_ptr = u_dut.u_pick_queue.g_flops.rd_ptr_q;
    assign queue_ok = ring_ok(
        QueueEntries, 32'(count), 32'(rd_ptr), 32'(u_dut.u_pick_queue.g_flops.wr_ptr_q)
    );

    always_comb begin
      int unsigned  slot;
      queue_entry_t entry;
      for (int i = 0; i < QueueEntries; i++) begin
        slot = 32'(rd_ptr) + i;
        if (slot >= QueueEntries) begin
          slot = slot - QueueEntries;
        end
        entry = queue_entry_t'(u_dut.u_pick_queue.g_flops.mem_q[slot]);
        queue_valid[i] = i < 32'(count);
        queue_slot[i] = entry.head;
      end
    end
  end else begin : g_queue_size
    $error("pick queue too deep for its form in flops");
  end

  always_comb begin
    int unsigned slot;
    for (int i = 0; i < OutDepth; i++) begin
      slot = (32'(out_rd_ptr) + i) % OutDepth;
      held[i] =
          beat_picks(i < 32'(out_count), edge_beat_t'(u_dut.u_beat.u_out_fifo.g_flops.mem_q[slot]));
    end
    held[OutDepth] = beat_picks(u_dut.u_beat.r_valid_q, u_dut.u_beat.r_beat_q);
    for (int i = 0; i < QueueEntries; i++) begin
      held[OutDepth+1+i] = head_picks(queue_valid[i], queue_slot[i]);
    end
    if (half) begin
      held[OutDepth+1].count = 3'd1;
      held[OutDepth+1].pos = held[OutDepth+1].pos + 32'd1;
      held[OutDepth+1].edge_num[0] = held[OutDepth+1].edge_num[1];
    end
    held[Places-2] = head_picks(u_dut.u_lookup.b_valid_q, u_dut.u_lookup.b_q.head);
    held[Places-1] = head_picks(u_dut.u_lookup.a_valid_q, a_head);

    total = '0;
    for (int s = 0; s < Places; s++) begin
      older[s] = total;
      for (int j = 0; j < NumJobs; j++) begin
        if (held[s].tag == job_tag_t'(j)) begin
          total[j] = total[j] + count_t'(held[s].count);
        end
      end
    end
  end

  // picks in and out per job, and the tracked pick. once a job is aborted
  // its picks may be dropped anywhere, so its counts are no longer followed
  // and a tracked pick of that job is let go. the job is followed again
  // once its abort is gone and the unit holds none of its picks.
  count_t picks_in;
  count_t picks_out;
  job_tag_t in_tag;
  job_tag_t out_tag;
  logic [NumJobs-1:0] aborted_q;
  logic [NumJobs-1:0] rejoin;
  job_counts_t inflight_q;
  job_counts_t inflight;
  logic picked_q;
  logic left_q;
  job_counts_t ahead_q;
  edge_idx_t track_edge_q;
  logic [31:0] track_pos_q;
  job_tag_t track_tag_q;
  slot_t track_slot_q;
  logic pick_take;
  logic tracking;
  logic leaves;
  logic pop;

  assign picks_in = pair_valid && pair_ready && pair.kind == ITEM_NODE ? count_t'(pair.count) : '0;
  assign in_tag = pair.tag;
  assign pop = edge_valid && edge_ready_i;
  assign picks_out = pop && edge_beat.kind == ITEM_NODE ? count_t'(edge_beat.count) : '0;
  assign out_tag = edge_beat.tag;
  assign pick_take = rst_ni && !picked_q && pick_i && count_t'(pick_lane_i) < picks_in;
  assign tracking = picked_q && !left_q && !aborted_q[track_tag_q];

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      rejoin[j]   = aborted_q[j] && !job_abort_i[j] && !u_dut.job_abort_q[j] && total[j] == '0;
      inflight[j] = rejoin[j] ? '0 : inflight_q[j];
    end
  end
  assign leaves = tracking && picks_out != '0 && out_tag == track_tag_q
      && ahead_q[track_tag_q] < picks_out;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pair_hold_q <= 1'b0;
      outstanding_q <= '0;
      got_q <= '0;
      aborted_q <= '0;
      inflight_q <= '0;
      picked_q <= 1'b0;
      left_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      pair_hold_q <= pair_valid && !pair_ready;
      pair_held_q <= pair;

      if (pk_rsp_valid_i) begin
        got_q[rsp_dest][rsp_i.beat] <= 1'b1;
        if (got_q[rsp_dest][!rsp_i.beat]) begin
          outstanding_q[rsp_dest] <= 1'b0;
        end
      end
      if (pk_req_valid && pk_req_ready_i) begin
        outstanding_q[pk_req.dest] <= 1'b1;
        got_q[pk_req.dest] <= '0;
      end

      aborted_q <= aborted_q & ~rejoin | job_abort_i;
      for (int j = 0; j < NumJobs; j++) begin
        inflight_q[j] <= inflight[j] + (in_tag == job_tag_t'(j) ? picks_in : '0)
            - (out_tag == job_tag_t'(j) ? picks_out : '0);
      end

      if (pick_take) begin
        picked_q <= 1'b1;
        for (int j = 0; j < NumJobs; j++) begin
          ahead_q[j] <= inflight[j] - (out_tag == job_tag_t'(j) ? picks_out : '0)
              + (in_tag == job_tag_t'(j) ? count_t'(pick_lane_i) : '0);
        end
        track_edge_q <= pair.edge_base + pair.offset[pick_lane_i];
        track_pos_q  <= 32'(pair.index) + 32'(pick_lane_i);
        track_tag_q  <= pair.tag;
        track_slot_q <= pair.slot;
      end
      if (leaves || picked_q && aborted_q[track_tag_q]) begin
        left_q <= 1'b1;
      end else if (tracking && !aborted_q[out_tag]) begin
        ahead_q[out_tag] <= ahead_q[out_tag] - picks_out;
      end
      for (int j = 0; j < NumJobs; j++) begin
        if (rejoin[j] && !pick_take) begin
          ahead_q[j] <= '0;
        end
      end
    end
  end

  // proof obligations for jobs not aborted: no pick leaves that did not
  // enter, none overtakes the tracked pick, and the tracked pick leaves after
  // every older pick, in the lane that its order gives it, with its own edge,
  // position, job and slot
  always_comb begin
    count_t lane;
    if (rst_ni) begin
      if (!aborted_q[out_tag]) begin
        assert (picks_out <= inflight_q[out_tag]);
      end
      if (pop && edge_beat.kind == ITEM_NODE) begin
        assert (edge_beat.count <= 3'd2);
      end
      if (leaves) begin
        lane = ahead_q[track_tag_q];
        assert (edge_beat.lane_edge[lane[0]] == track_edge_q);
        assert (edge_beat.pos + 32'(lane) == track_pos_q);
        assert (edge_beat.slot == track_slot_q);
        for (int j = 0; j < NumJobs; j++) begin
          if (job_tag_t'(j) != track_tag_q && !aborted_q[j]) begin
            assert (ahead_q[j] == '0);
          end
        end
      end else if (tracking && !aborted_q[out_tag]) begin
        assert (ahead_q[out_tag] >= picks_out);
      end
    end
  end

  // induction aids
  always_comb begin
    count_t lane;
    if (rst_ni) begin
      assert (ring_ok(
          OutDepth, 32'(out_count), 32'(out_rd_ptr), 32'(u_dut.u_beat.u_out_fifo.g_flops.wr_ptr_q)
      ));
      assert (32'(out_count) + 32'(u_dut.u_beat.r_valid_q) <= OutDepth);
      assert (queue_ok);
      for (int s = 0; s < Places; s++) begin
        assert (held[s].count <= 3'd2);
      end
      assert ((u_dut.job_abort_q & ~aborted_q) == '0);
      for (int j = 0; j < NumJobs; j++) begin
        if (!aborted_q[j]) begin
          assert (inflight_q[j] + count_t'(a_half && a_head.tag == job_tag_t'(j)) == total[j]);
        end
      end

      if (half) begin
        assert (queue_valid[0] && queue_slot[0].kind == ITEM_NODE && queue_slot[0].count == 2'd2
            && !queue_slot[0].weighted);
      end

      // the first pick of a weighted pair waits in stage a for the pair's
      // second, and the pair is held until then
      if (a_half) begin
        assert (u_dut.u_lookup.a_valid_q && pair_hold_q);
        assert (pair_held_q.kind == ITEM_NODE && pair_held_q.count == 2'd2
            && weighted_q[pair_held_q.tag]);
        assert (a_head.kind == ITEM_NODE && a_head.count == 2'd1);
        assert (a_head.tag == pair_held_q.tag && a_head.slot == pair_held_q.slot
            && a_head.index == pair_held_q.index
            && a_head.edge_num[0] == pair_held_q.edge_base + pair_held_q.offset[0]);
      end

      // the tracked pick sits at its place in that order, behind exactly the
      // picks it has ahead of it
      if (tracking) begin
        assert (ahead_q[track_tag_q] < total[track_tag_q]);
        for (int s = 0; s < Places; s++) begin
          if (held[s].tag == track_tag_q && older[s][track_tag_q] <= ahead_q[track_tag_q]
              && ahead_q[track_tag_q] < older[s][track_tag_q] + count_t'(held[s].count)) begin
            lane = ahead_q[track_tag_q] - older[s][track_tag_q];
            assert (held[s].edge_num[lane[0]] == track_edge_q);
            assert (held[s].pos + 32'(lane) == track_pos_q);
            assert (held[s].slot == track_slot_q);
            for (int j = 0; j < NumJobs; j++) begin
              if (job_tag_t'(j) != track_tag_q && !aborted_q[j]) begin
                assert (older[s][j] == ahead_q[j]);
              end
            end
          end
        end
      end
    end
  end

`ifdef FORMAL_COVER
  // the tracked pick leaving, once after the pick queue has wrapped, once
  // beside an aborted job and once in a job followed again after its abort
  logic [3:0] pushes_q;
  logic [NumJobs-1:0] rejoined_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushes_q   <= '0;
      rejoined_q <= '0;
    end else begin
      if (u_dut.push_valid && pushes_q != '1) begin
        pushes_q <= pushes_q + 1'b1;
      end
      rejoined_q <= rejoined_q | rejoin;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (leaves);
      cover (leaves && 32'(pushes_q) > QueueEntries);
      cover (leaves && (aborted_q & ~(NumJobs'(1) << track_tag_q)) != '0);
      cover (leaves && rejoined_q[track_tag_q]);
    end
  end
`endif

endmodule
