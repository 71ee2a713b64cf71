`include "abx_assert.svh"

module abx_sampler_lookup
  import abx_pkg::*;
  import abx_sampler_pkg::*;
#(
    parameter int unsigned Lines       = StoreLines,
    parameter int unsigned MissEntries = MissDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic       pair_valid_i,
    output logic       pair_ready_o,
    input  pick_pair_t pair_i,

    output logic         queue_valid_o,
    input  logic         queue_ready_i,
    output queue_entry_t queue_o,

    output logic      pk_req_valid_o,
    input  logic      pk_req_ready_i,
    output desc_req_t pk_req_o,
    input  logic      pk_rsp_valid_i,
    input  desc_rsp_t rsp_i,

    // beat former side
    input  logic [        1:0]                release_i,
    input  logic [        1:0][ StoreIdW-1:0] release_line_i,
    input  logic [        1:0]                read_i,
    input  logic [        1:0][StoreRowW-1:0] read_row_i,
    output logic [        1:0][DescDataW-1:0] read_data_o,
    output logic [  Lines-1:0]                line_ready_o,
    output logic [  Lines-1:0]                line_err_o,
    output logic [NumJobs-1:0]                job_busy_o,

    output logic [2:0] lookups_o,
    output logic [2:0] hits_o,
    output logic [2:0] misses_o,
    output logic [2:0] merges_o
);

  // stage a, edge numbers
  logic a_valid_q;
  pick_head_t a_q;
  logic a_half_q;
  logic a_ready;
  logic a_load;
  logic pair_weighted;
  logic pair_split;
  logic pair_second;
  logic b_take;

  assign pair_weighted = pair_valid_i && job_ctx_i[pair_i.tag].op == OP_WSUM
      && pair_i.kind == ITEM_NODE && pair_i.count != '0;
  assign pair_split = pair_weighted && pair_i.count == 2'd2;
  assign pair_second = pair_split && a_half_q;
  assign a_ready = !a_valid_q || b_take;
  assign a_load = pair_valid_i && a_ready;
  assign pair_ready_o = a_ready && (!pair_split || a_half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_half_q  <= 1'b0;
      a_q       <= '0;
    end else begin
      if (b_take) begin
        a_valid_q <= 1'b0;
      end
      if (a_load) begin
        a_valid_q <= 1'b1;
        a_half_q <= pair_split && !a_half_q;
        a_q.kind <= pair_i.kind;
        a_q.tag <= pair_i.tag;
        a_q.slot <= pair_i.slot;
        a_q.err <= pair_i.err;
        a_q.first <= pair_i.first && !pair_second;
        a_q.last <= pair_i.last && !(pair_split && !a_half_q);
        a_q.count <= pair_split ? 2'd1 : pair_i.count;
        a_q.index <= pair_i.index + PickIdxW'(pair_second);
        a_q.weighted <= pair_weighted;
        a_q.edge_num[0] <= pair_i.edge_base + (pair_second ? pair_i.offset[1] : pair_i.offset[0]);
        a_q.edge_num[1] <= pair_i.edge_base + pair_i.offset[1];
      end
    end
  end

  // stage b, line addresses
  logic b_valid_q;
  lookup_t b_q;
  logic b_ready;
  logic l_fire;
  job_ctx_t a_ctx;
  logic a_picks;
  addr_t [1:0] a_addr;

  assign a_ctx = job_ctx_i[a_q.tag];
  assign a_picks = a_q.kind == ITEM_NODE && a_q.count != '0;
  assign a_addr[0] = a_ctx.col_base + AddrW'({a_q.edge_num[0], 2'b00});
  assign a_addr[1] = (a_q.weighted ? a_ctx.weight_base : a_ctx.col_base)
      + AddrW'({a_q.edge_num[a_q.weighted ? 0 : 1], 2'b00});
  assign b_ready = !b_valid_q || l_fire;
  assign b_take = a_valid_q && b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
    end else begin
      if (l_fire) begin
        b_valid_q <= 1'b0;
      end
      if (b_take) begin
        b_valid_q <= 1'b1;
        b_q.head <= a_q;
        b_q.need[0] <= a_picks;
        b_q.need[1] <= a_picks && (a_q.weighted || a_q.count == 2'd2);
        for (int l = 0; l < 2; l++) begin
          b_q.line[l] <= a_addr[l][AddrW-1:6];
          b_q.word[l] <= a_addr[l][5:2];
        end
      end
    end
  end

  // line store state
  logic [Lines-1:0] ent_valid_q;
  logic [Lines-1:0] ent_live_q;
  logic [Lines-1:0] ent_pending_q;
  logic [Lines-1:0][1:0] ent_got_q;
  logic [Lines-1:0] ent_err_q;
  job_tag_t [Lines-1:0] ent_tag_q;
  logic [Lines-1:0][LineNumW-1:0] ent_line_q;
  logic [Lines-1:0][RefW-1:0] ent_ref_q;

  // one-hot encode
  function automatic logic [StoreIdW-1:0] encode(input logic [Lines-1:0] hot);
    logic [StoreIdW-1:0] number;
    logic [Lines-1:0] mask;
    for (int b = 0; b < StoreIdW; b++) begin
      for (int e = 0; e < Lines; e++) begin
        mask[e] = 1'((e >> b) & 1);
      end
      number[b] = |(hot & mask);
    end
    return number;
  endfunction

  // stage l, lookup
  logic abort;
  logic [1:0] need;
  logic [1:0][Lines-1:0] match;
  logic [1:0] found;
  logic [1:0] found_pending;
  logic [1:0][StoreIdW-1:0] found_id;
  logic same;
  logic joined;
  logic [StoreIdW-1:0] free_lo;
  logic [StoreIdW-1:0] free_hi;
  logic free_any;
  logic two_free;
  logic [1:0] miss_ready;
  logic stall;
  logic [1:0] alloc;
  logic [1:0][StoreIdW-1:0] id;
  logic [1:0] hit;
  logic [1:0] merge;
  logic job_end;

  assign abort = job_abort_i[b_q.head.tag];

  for (genvar l = 0; l < 2; l++) begin : g_match
    assign need[l] = b_valid_q && b_q.need[l] && !abort;
    for (genvar e = 0; e < Lines; e++) begin : g_compare
      assign match[l][e] = ent_valid_q[e] && ent_live_q[e] && ent_tag_q[e] == b_q.head.tag
          && ent_line_q[e] == b_q.line[l];
    end
    assign found[l] = |match[l];
    assign found_pending[l] = |(match[l] & ent_pending_q);
    assign found_id[l] = encode(match[l]);
  end

  // lowest and highest free
  logic [Lines-1:0] free;
  logic [Lines-1:0] free_lo_hot;
  logic [Lines-1:0] free_hi_hot;
  logic [1:0][Lines-1:0] pick_hot;

  assign free = ~ent_valid_q;

  // free prefix ORs
  logic [Lines-1:0] free_up;
  logic [Lines-1:0] free_down;

  always_comb begin
    free_up   = free;
    free_down = free;
    for (int span = 1; span < Lines; span *= 2) begin
      free_up   = free_up | (free_up << span);
      free_down = free_down | (free_down >> span);
    end
  end

  assign free_lo_hot = free & ~(free_up << 1);
  assign free_hi_hot = free & ~(free_down >> 1);
  assign free_lo = encode(free_lo_hot);
  assign free_hi = encode(free_hi_hot);
  assign free_any = |free;
  assign two_free = |(free & ~free_lo_hot);

  assign same = b_q.line[0] == b_q.line[1];
  assign joined = need[0] && same;

  // stall from flops only
  assign stall = !two_free || !queue_ready_i || !miss_ready[0] || !miss_ready[1];
  assign l_fire = b_valid_q && !stall;
  assign job_end = l_fire && b_q.head.kind == ITEM_JOB_END;

  assign alloc[0] = l_fire && need[0] && !found[0];
  assign alloc[1] = l_fire && need[1] && !found[1] && !joined;
  assign id[0] = found[0] ? found_id[0] : free_lo;
  assign id[1] = joined ? id[0] : (found[1] ? found_id[1] : free_hi);
  assign pick_hot[0] = found[0] ? match[0] : free_lo_hot;
  assign pick_hot[1] = joined ? pick_hot[0] : (found[1] ? match[1] : free_hi_hot);

  assign hit[0] = need[0] && found[0] && !found_pending[0];
  assign merge[0] = need[0] && found[0] && found_pending[0];
  assign hit[1] = need[1] && (joined ? hit[0] : found[1] && !found_pending[1]);
  assign merge[1] = need[1] && (joined ? !hit[0] : found[1] && found_pending[1]);

  always_comb begin
    queue_o.head = b_q.head;
    queue_o.use_line = need;
    queue_o.line = id;
    queue_o.word = b_q.word;
    if (abort && b_q.head.kind == ITEM_NODE) begin
      queue_o.head.count = '0;
    end
  end

  assign queue_valid_o = l_fire;

  // releases land a cycle late, because the head's line checks, the release
  // decode and the count adders do not fit in one cycle. a released pick stays
  // in its entry's count until then, so an entry is free once its count equals
  // the releases landing, which frees it no later than an undelayed release.
  logic [1:0] release_q;
  logic [1:0][StoreIdW-1:0] release_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
      release_line_q <= '0;
    end else begin
      release_q <= release_i;
      release_line_q <= release_line_i;
    end
  end

  // entry updates
  logic [Lines-1:0][1:0] inc;
  logic [Lines-1:0][1:0] dec;
  logic [Lines-1:0] rsp_here;

  for (genvar e = 0; e < Lines; e++) begin : g_entry
    logic take_lo;
    logic take_hi;

    assign inc[e] = 2'(l_fire && need[0] && pick_hot[0][e]) + 2'(l_fire && need[1] && pick_hot[1][e]);
    assign dec[e] = 2'(release_q[0] && release_line_q[0] == StoreIdW'(e))
        + 2'(release_q[1] && release_line_q[1] == StoreIdW'(e));
    assign rsp_here[e] = pk_rsp_valid_i && rsp_i.dest == DescDestW'(e);
    assign take_lo = alloc[0] && free_lo_hot[e];
    assign take_hi = alloc[1] && free_hi_hot[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ent_valid_q[e] <= 1'b0;
        ent_live_q[e] <= 1'b0;
        ent_pending_q[e] <= 1'b0;
        ent_got_q[e] <= '0;
        ent_err_q[e] <= 1'b0;
        ent_tag_q[e] <= '0;
        ent_line_q[e] <= '0;
        ent_ref_q[e] <= '0;
      end else if (take_lo || take_hi) begin
        ent_valid_q[e] <= 1'b1;
        ent_live_q[e] <= 1'b1;
        ent_pending_q[e] <= 1'b1;
        ent_got_q[e] <= '0;
        ent_err_q[e] <= 1'b0;
        ent_tag_q[e] <= b_q.head.tag;
        ent_line_q[e] <= take_lo ? b_q.line[0] : b_q.line[1];
        ent_ref_q[e] <= RefW'(inc[e]);
      end else begin
        ent_ref_q[e] <= ent_ref_q[e] - RefW'(dec[e]) + RefW'(inc[e]);
        if (rsp_here[e]) begin
          ent_got_q[e][rsp_i.beat] <= 1'b1;
          ent_err_q[e] <= ent_err_q[e] | rsp_i.err;
          if (ent_got_q[e][!rsp_i.beat]) begin
            ent_pending_q[e] <= 1'b0;
          end
        end
        // line free
        if (ent_ref_q[e] == RefW'(dec[e]) && !ent_pending_q[e] && inc[e] == '0) begin
          ent_valid_q[e] <= 1'b0;
        end
        // a line of a finished job stays until its last pick leaves but never
        // matches again, so that a later job with the same tag reads its own copy
        if (job_end) begin
          ent_live_q[e] <= 1'b0;
        end
      end
    end

    `ABX_ASSERT_NEVER(RefUnderflow, 32'(dec[e]) > 32'(ent_ref_q[e]))
    `ABX_ASSERT_NEVER(RefOverflow, 32'(ent_ref_q[e]) + 32'(inc[e]) >= 32'(2 ** RefW))
    `ABX_ASSERT_NEVER(ReleaseOfFreeLine, dec[e] != '0 && !ent_valid_q[e])
    `ABX_ASSERT_NEVER(AllocOfUsedLine, (take_lo || take_hi) && ent_valid_q[e])
    `ABX_ASSERT_IMPLIES(PendingIsValid, ent_pending_q[e], ent_valid_q[e])
  end

  // line read queues
  logic [1:0] miss_valid;
  logic [1:0] miss_pop;
  miss_t [1:0] miss_head;
  miss_t [1:0] miss_push;
  logic req_valid_q;
  miss_t req_q;
  logic req_load;
  logic req_sel;
  logic prio_q;
  logic [1:0][$clog2(MissEntries + 1)-1:0] unused_miss_count;

  assign miss_push[0] = '{line: b_q.line[0], id: free_lo};
  assign miss_push[1] = '{line: b_q.line[1], id: free_hi};

  for (genvar l = 0; l < 2; l++) begin : g_miss
    abx_fifo #(
        .Width($bits(miss_t)),
        .Depth(MissEntries)
    ) u_miss_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(alloc[l]),
        .push_ready_o(miss_ready[l]),
        .push_data_i (miss_push[l]),
        .pop_valid_o (miss_valid[l]),
        .pop_ready_i (miss_pop[l]),
        .pop_data_o  (miss_head[l]),
        .count_o     (unused_miss_count[l])
    );
  end

  assign req_load = !req_valid_q || pk_req_ready_i;
  assign req_sel = miss_valid[1] && (!miss_valid[0] || prio_q);
  assign miss_pop[0] = req_load && miss_valid[0] && !req_sel;
  assign miss_pop[1] = req_load && req_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      prio_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= |miss_valid;
      if (|miss_valid) begin
        req_q  <= miss_head[req_sel];
        prio_q <= !req_sel;
      end
    end
  end

  assign pk_req_valid_o = req_valid_q;
  assign pk_req_o.addr  = {req_q.line, 6'd0};
  assign pk_req_o.dest  = DescDestW'(req_q.id);

  // line data copies
  for (genvar p = 0; p < 2; p++) begin : g_copy
    abx_ram_1r1w #(
        .Depth(StoreRows),
        .Width(DescDataW)
    ) u_data (
        .clk_i    (clk_i),
        .wr_en_i  (pk_rsp_valid_i),
        .wr_addr_i({rsp_i.dest[StoreIdW-1:0], rsp_i.beat}),
        .wr_data_i(rsp_i.data),
        .rd_en_i  (read_i[p]),
        .rd_addr_i(read_row_i[p]),
        .rd_data_o(read_data_o[p])
    );
  end

  assign line_ready_o = ~ent_pending_q;
  assign line_err_o   = ent_err_q;

  for (genvar j = 0; j < NumJobs; j++) begin : g_busy
    logic [Lines-1:0] of_job;

    for (genvar e = 0; e < Lines; e++) begin : g_tag
      assign of_job[e] = ent_tag_q[e] == job_tag_t'(j);
    end

    assign job_busy_o[j] = |(ent_pending_q & of_job);
  end

  // lookup events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_o <= '0;
      hits_o <= '0;
      misses_o <= '0;
      merges_o <= '0;
    end else begin
      lookups_o <= l_fire ? 3'(need[0]) + 3'(need[1]) : 3'd0;
      hits_o <= l_fire ? 3'(hit[0]) + 3'(hit[1]) : 3'd0;
      misses_o <= 3'(alloc[0]) + 3'(alloc[1]);
      merges_o <= l_fire ? 3'(merge[0]) + 3'(merge[1]) : 3'd0;
    end
  end

  logic unused_rsp_dest;

  assign unused_rsp_dest = ^rsp_i.dest[DescDestW-1:StoreIdW];

`ifndef SYNTHESIS
  // reads on the port
  logic [Lines-1:0] issued_q;
  logic req_fire;
  logic rsp_last;

  assign req_fire = pk_req_valid_o && pk_req_ready_i;
  assign rsp_last = pk_rsp_valid_i && ent_got_q[rsp_i.dest[StoreIdW-1:0]][!rsp_i.beat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      if (rsp_last) begin
        issued_q[rsp_i.dest[StoreIdW-1:0]] <= 1'b0;
      end
      if (req_fire) begin
        issued_q[req_q.id] <= 1'b1;
      end
    end
  end

  // release count check
  logic [1:0] release_counted;

  for (genvar l = 0; l < 2; l++) begin : g_release_check
    assign release_counted[l] = ent_valid_q[release_line_i[l]]
        && ent_ref_q[release_line_i[l]] > RefW'(dec[release_line_i[l]]);
  end

  `ABX_ASSERT_NEVER(ReleaseNotCounted, |(release_i & ~release_counted))
  `ABX_ASSERT_NEVER(ReadIssuedTwice, req_fire && issued_q[req_q.id])
  `ABX_ASSERT_IMPLIES(ReadOfPendingLine, req_fire, ent_pending_q[req_q.id])
  `ABX_ASSERT_IMPLIES(ReturnWasIssued, pk_rsp_valid_i, issued_q[rsp_i.dest[StoreIdW-1:0]])
  `ABX_ASSERT(IssuedIsPending, (issued_q & ~ent_pending_q) == '0)
`endif

  `ABX_ASSERT_HANDSHAKE(PairStable, pair_valid_i, pair_ready_o, pair_i)
  `ABX_ASSERT_HANDSHAKE(RequestStable, pk_req_valid_o, pk_req_ready_i, pk_req_o)
  `ABX_ASSERT_KNOWN(RequestValidKnown, pk_req_valid_o)
  `ABX_ASSERT_KNOWN(ResponseValidKnown, pk_rsp_valid_i)
  `ABX_ASSERT_IMPLIES(ResponseOfOwnLine, pk_rsp_valid_i,
                      rsp_i.dest < DescDestW'(Lines) && ent_pending_q[rsp_i.dest[StoreIdW-1:0]])
  `ABX_ASSERT_IMPLIES(ResponseBeatOnce, pk_rsp_valid_i,
                      !ent_got_q[rsp_i.dest[StoreIdW-1:0]][rsp_i.beat])
  `ABX_ASSERT_IMPLIES(OneLiveMatch, b_valid_q, $onehot0(match[0]) && $onehot0(match[1]))
  `ABX_ASSERT_NEVER(QueueOverflow, queue_valid_o && !queue_ready_i)
  `ABX_ASSERT_NEVER(TwoAllocsOneEntry, alloc[0] && alloc[1] && free_lo == free_hi)
  `ABX_ASSERT_IMPLIES(TwoFreeAgrees, free_any, two_free == (free_lo != free_hi))
  `ABX_ASSERT_IMPLIES(PicksNeedLines, need[1], need[0])

endmodule
