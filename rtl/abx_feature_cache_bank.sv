`include "abx_assert.svh"

module abx_feature_cache_bank
  import abx_pkg::*;
#(
    parameter  int unsigned CacheKb    = DefCacheKb,
    parameter  int unsigned Bank       = 0,
    localparam int unsigned Ways       = 8,
    localparam int unsigned WayW       = 3,
    localparam int unsigned BankW      = 3,
    localparam int unsigned MshrW      = 3,
    localparam int unsigned QueueDepth = 5,
    localparam int unsigned QueueCntW  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // requests from the lane switch
    input  logic      [CacheLanes-1:0] push_i,
    input  line_req_t [CacheLanes-1:0] push_req_i,
    output logic      [ QueueCntW-1:0] queue_count_o,

    // feature reads: MSHR fills and non-allocating reads
    output logic      rd_valid_o,
    output feat_req_t rd_req_o,
    input  logic      rd_ready_i,

    // fill returns of both ports, taken where the bank matches
    input logic  [1:0]            ret_valid_i,
    input logic  [1:0][BankW-1:0] ret_bank_i,
    input logic  [1:0][MshrW-1:0] ret_mshr_i,
    input line_t [1:0]            ret_data_i,
    input logic  [1:0]            ret_err_i,

    // reorder writes of hits and fill targets
    output logic       hit_valid_o,
    output rob_write_t hit_o,
    input  logic       hit_ready_i,
    output logic       deliver_valid_o,
    output rob_write_t deliver_o,
    input  logic       deliver_ready_i,

    // invalidate
    input  logic hold_i,
    input  logic clear_i,
    output logic idle_o,

    // decisions, one strobe each, a cycle after the decision
    output logic ev_hit_o,
    output logic ev_miss_o,
    output logic ev_merge_o,
    output logic ev_nonalloc_o
);

  localparam int unsigned Sets = CacheKb * 1024 / LineBytes / CacheBanks / Ways;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned OffsetW = $clog2(LineBytes);
  localparam int unsigned SetLsb = OffsetW + BankW;
  localparam int unsigned TagW = AddrW - SetLsb - SetW;
  localparam int unsigned LineAddrW = AddrW - OffsetW;
  localparam int unsigned HitDepth = 4;
  localparam int unsigned PlruW = Ways - 1;

  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [LineAddrW-1:0] line_addr_t;

  typedef enum logic [1:0] {
    OP_HIT      = 2'd0,
    OP_MISS     = 2'd1,
    OP_NONALLOC = 2'd2
  } op_e;

  function automatic set_t set_of(addr_t addr);
    return addr[SetLsb+:SetW];
  endfunction

  function automatic tag_t tag_of(addr_t addr);
    return addr[AddrW-1-:TagW];
  endfunction

  function automatic line_addr_t line_of(addr_t addr);
    return addr[AddrW-1:OffsetW];
  endfunction

  // tree pseudo-LRU: a node bit of 0 points the victim search left
  function automatic logic [PlruW-1:0] plru_touch(logic [PlruW-1:0] bits, logic [WayW-1:0] way);
    logic [PlruW-1:0] next;
    next = bits;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+way[2:1]] = !way[0];
    return next;
  endfunction

  function automatic logic [WayW-1:0] plru_victim(logic [PlruW-1:0] bits);
    logic [WayW-1:0] way;
    way[2] = bits[0];
    way[1] = bits[1+way[2]];
    way[0] = bits[3+way[2:1]];
    return way;
  endfunction

  // fill returns for this bank
  logic [1:0] ret_own;

  for (genvar p = 0; p < 2; p++) begin : g_ret_own
    assign ret_own[p] = ret_valid_i[p] && ret_bank_i[p] == BankW'(Bank);
  end

  // request queue
  logic queue_valid;
  logic queue_pop;
  line_req_t queue_head;

  abx_feature_cache_queue #(
      .Width ($bits(line_req_t)),
      .Depth (QueueDepth),
      .Pushes(CacheLanes)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_req_i),
      .pop_valid_o(queue_valid),
      .pop_i      (queue_pop),
      .pop_data_o (queue_head),
      .count_o    (queue_count_o)
  );

  // pipeline registers
  logic s1_valid_q;
  line_req_t s1_req_q;

  logic s2_valid_q;
  logic s2_fresh_q;
  line_req_t s2_req_q;
  logic s2_saw_q;
  logic [MshrW-1:0] s2_seen_q;
  logic s2_full_q;
  logic [Ways-1:0] s2_hits_q;

  logic s3_valid_q;
  op_e s3_op_q;
  line_req_t s3_req_q;
  logic [WayW-1:0] s3_way_q;
  logic [MshrW-1:0] s3_mshr_q;

  logic s4_valid_q;
  rob_idx_t s4_entry_q;

  // tags, valid bits and replacement state
  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Sets-1:0][PlruW-1:0] plru_q;
  tag_t [Ways-1:0] tag_rdata;

  // stall: stage 3 without a read ID or without room for its hit
  logic [2:0] hit_count;
  logic hit_room;
  logic stall;
  logic s1_advance;
  logic s2_decide;
  logic s3_read;

  assign hit_room = 32'(hit_count) + 32'(s4_valid_q) < HitDepth;
  assign stall = s3_valid_q && (s3_op_q == OP_HIT ? !hit_room : !rd_ready_i);
  assign s1_advance = s1_valid_q && !stall;
  assign s2_decide = s2_valid_q && !stall;
  assign s3_read = s3_valid_q && s3_op_q == OP_HIT && !stall;

  // MSHR table and fill engine
  logic mshr_look_found;
  logic [MshrW-1:0] mshr_look_idx;
  logic mshr_look_full;
  logic mshr_found;
  logic [MshrW-1:0] mshr_found_idx;
  logic [7:0] mshr_live;
  logic [7:0] mshr_room;
  logic mshr_free;
  logic [MshrW-1:0] mshr_free_idx;
  logic alloc;
  logic merge;
  logic [MshrW-1:0] update_mshr;
  logic fill_ready;
  line_addr_t fill_line;
  line_t fill_data;
  logic fill_block;
  logic fill_write;
  logic mshr_idle;

  abx_feature_cache_mshr #(
      .LineAddrW(LineAddrW)
  ) u_mshr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .look_line_i    (line_of(s1_req_q.addr)),
      .look_found_o   (mshr_look_found),
      .look_mshr_o    (mshr_look_idx),
      .look_full_o    (mshr_look_full),
      .decide_line_i  (line_of(s2_req_q.addr)),
      .decide_found_o (mshr_found),
      .decide_mshr_o  (mshr_found_idx),
      .live_o         (mshr_live),
      .room_o         (mshr_room),
      .free_valid_o   (mshr_free),
      .free_mshr_o    (mshr_free_idx),
      .alloc_i        (alloc),
      .merge_i        (merge),
      .update_mshr_i  (update_mshr),
      .alloc_line_i   (line_of(s2_req_q.addr)),
      .target_i       (s2_req_q.entry),
      .held_valid_i   (s2_valid_q && s2_saw_q),
      .held_mshr_i    (s2_seen_q),
      .ret_valid_i    (ret_own),
      .ret_mshr_i     (ret_mshr_i),
      .ret_data_i     (ret_data_i),
      .ret_err_i      (ret_err_i),
      .fill_ready_o   (fill_ready),
      .fill_line_o    (fill_line),
      .fill_data_o    (fill_data),
      .fill_block_i   (fill_block),
      .fill_write_o   (fill_write),
      .deliver_valid_o(deliver_valid_o),
      .deliver_o      (deliver_o),
      .deliver_ready_i(deliver_ready_i),
      .idle_o         (mshr_idle)
  );

  // the tag arrays have one port, so a fill also waits for a lookup in stage 1,
  // besides a hit in stage 3 and any lookup of its set in stage 2.
  set_t fill_set;
  logic [WayW-1:0] fill_way;
  logic fill_wait;

  assign fill_set = fill_line[BankW+:SetW];
  assign fill_block = s1_valid_q || (s2_valid_q && set_of(
      s2_req_q.addr
  ) == fill_set) || (s3_valid_q && s3_op_q == OP_HIT);
  assign fill_wait = fill_ready && fill_block;

  // victim: lowest invalid way, else pseudo-LRU
  always_comb begin
    fill_way = plru_victim(plru_q[fill_set]);
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!valid_q[fill_set][w]) begin
        fill_way = WayW'(w);
      end
    end
  end

  // tag arrays, one per way
  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic tag_we;

    assign tag_we = fill_write && fill_way == WayW'(w);

    abx_ram_1p #(
        .Depth(Sets),
        .Width(TagW)
    ) u_tag (
        .clk_i  (clk_i),
        .en_i   (s1_advance || tag_we),
        .we_i   (tag_we),
        .addr_i (tag_we ? fill_set : set_of(s1_req_q.addr)),
        .wdata_i(fill_line[LineAddrW-1-:TagW]),
        .rdata_o(tag_rdata[w])
    );
  end

  // data array
  line_t data_rdata;

  abx_ram_1p #(
      .Depth(Sets * Ways),
      .Width(LineW)
  ) u_data (
      .clk_i  (clk_i),
      .en_i   (s3_read || fill_write),
      .we_i   (fill_write),
      .addr_i (fill_write ? {fill_set, fill_way} : {set_of(s3_req_q.addr), s3_way_q}),
      .wdata_i(fill_data),
      .rdata_o(data_rdata)
  );

  // stage 2: hit ways from the fresh tag read, held while the pipeline stalls
  logic [Ways-1:0] s2_hits;
  logic s2_hit;
  logic [WayW-1:0] s2_way;

  always_comb begin
    s2_way = '0;
    for (int w = 0; w < Ways; w++) begin
      s2_hits[w] = s2_fresh_q ?
          valid_q[set_of(s2_req_q.addr)][w] && tag_rdata[w] == tag_of(s2_req_q.addr) : s2_hits_q[w];
      if (s2_hits[w]) begin
        s2_way = WayW'(w);
      end
    end
    s2_hit = |s2_hits;
  end

  // stage 2 decision, on the MSHR state of this cycle
  logic go_hit;
  logic go_merge;
  logic go_miss;
  logic go_nonalloc;
  logic go_replay;

  always_comb begin
    go_hit = 1'b0;
    go_merge = 1'b0;
    go_miss = 1'b0;
    go_nonalloc = 1'b0;
    go_replay = 1'b0;
    update_mshr = mshr_free_idx;
    if (s2_hit) begin
      go_hit = 1'b1;
    end else if (s2_saw_q) begin
      // a lookup that saw an MSHR keeps to it
      update_mshr = s2_seen_q;
      if (mshr_live[s2_seen_q] && mshr_room[s2_seen_q]) begin
        go_merge = 1'b1;
      end else if (mshr_live[s2_seen_q] && s2_full_q) begin
        go_nonalloc = 1'b1;
      end else begin
        go_replay = 1'b1;
      end
    end else if (mshr_found) begin
      // allocated since the lookup
      update_mshr = mshr_found_idx;
      if (mshr_room[mshr_found_idx]) begin
        go_merge = 1'b1;
      end else begin
        go_replay = 1'b1;
      end
    end else if (mshr_free) begin
      go_miss = 1'b1;
    end else begin
      go_nonalloc = 1'b1;
    end
  end

  assign alloc = s2_decide && go_miss;
  assign merge = s2_decide && go_merge;

  // stage 1 intake: a replay first, then the queue head
  logic replay;
  logic s1_take;

  assign replay = s2_decide && go_replay;
  assign s1_take = (!s1_valid_q || s1_advance) && !replay && !fill_wait && !hold_i && queue_valid;
  assign queue_pop = s1_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_fresh_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      // stage 1
      if (replay) begin
        s1_valid_q <= 1'b1;
      end else if (s1_take) begin
        s1_valid_q <= 1'b1;
      end else if (s1_advance) begin
        s1_valid_q <= 1'b0;
      end

      // stage 2
      if (!stall) begin
        s2_valid_q <= s1_valid_q;
        s2_fresh_q <= s1_valid_q;
      end else begin
        s2_fresh_q <= 1'b0;
      end

      // stage 3
      if (!stall) begin
        s3_valid_q <= s2_valid_q && (go_hit || go_miss || go_nonalloc);
      end

      // stage 4
      s4_valid_q <= s3_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay) begin
      s1_req_q <= s2_req_q;
    end else if (s1_take) begin
      s1_req_q <= queue_head;
    end

    if (s1_advance) begin
      s2_req_q  <= s1_req_q;
      s2_saw_q  <= mshr_look_found;
      s2_seen_q <= mshr_look_idx;
      s2_full_q <= mshr_look_full;
    end
    s2_hits_q <= s2_hits;

    if (s2_decide) begin
      s3_req_q  <= s2_req_q;
      s3_way_q  <= s2_way;
      s3_mshr_q <= update_mshr;
      s3_op_q   <= go_hit ? OP_HIT : (go_miss ? OP_MISS : OP_NONALLOC);
    end

    if (s3_read) begin
      s4_entry_q <= s3_req_q.entry;
    end
  end

  // replacement state and valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      if (s2_decide && go_hit) begin
        plru_q[set_of(s2_req_q.addr)] <= plru_touch(plru_q[set_of(s2_req_q.addr)], s2_way);
      end
      if (fill_write) begin
        valid_q[fill_set][fill_way] <= 1'b1;
        plru_q[fill_set] <= plru_touch(plru_q[fill_set], fill_way);
      end
    end
  end

  // stage 3 reads
  assign rd_valid_o = s3_valid_q && s3_op_q != OP_HIT;
  assign rd_req_o.addr = {s3_req_q.addr[AddrW-1:OffsetW], OffsetW'(0)};
  assign rd_req_o.dest = s3_op_q == OP_MISS ? {1'b1, (FeatDestW - 1 - BankW - MshrW)'(0), BankW'(Bank),
                                               s3_mshr_q} : {1'b0, s3_req_q.entry};

  // stage 4 into the hit queue, whose room stage 3 checked
  logic hit_push_ready;
  rob_write_t hit_push;

  assign hit_push.entry = s4_entry_q;
  assign hit_push.data  = data_rdata;
  assign hit_push.err   = 1'b0;

  abx_fifo #(
      .Width($bits(rob_write_t)),
      .Depth(HitDepth)
  ) u_hit_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s4_valid_q),
      .push_ready_o(hit_push_ready),
      .push_data_i (hit_push),
      .pop_valid_o (hit_valid_o),
      .pop_ready_i (hit_ready_i),
      .pop_data_o  (hit_o),
      .count_o     (hit_count)
  );

  assign idle_o = queue_count_o == '0 && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q
      && hit_count == '0 && mshr_idle;

  // events leave from flops, because the decision depends on rd_ready_i late in the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_hit_o      <= 1'b0;
      ev_miss_o     <= 1'b0;
      ev_merge_o    <= 1'b0;
      ev_nonalloc_o <= 1'b0;
    end else begin
      ev_hit_o      <= s2_decide && go_hit;
      ev_miss_o     <= alloc;
      ev_merge_o    <= merge;
      ev_nonalloc_o <= s2_decide && go_nonalloc;
    end
  end

  // checks
  `ABX_ASSERT_NEVER(HitQueueOverflow, s4_valid_q && !hit_push_ready)
  `ABX_ASSERT_NEVER(TagPortClash, s1_advance && fill_write)
  `ABX_ASSERT_NEVER(DataPortClash, s3_read && fill_write)
  `ABX_ASSERT_IMPLIES(OneHitWay, s2_valid_q, $onehot0(s2_hits))
  `ABX_ASSERT_IMPLIES(ClearWhenIdle, clear_i, idle_o)
  `ABX_ASSERT_IMPLIES(ReplayHasRoom, replay, !s1_valid_q || s1_advance)
  `ABX_ASSERT_HANDSHAKE(ReadStable, rd_valid_o, rd_ready_i, rd_req_o)
  for (genvar c = 0; c < CacheLanes; c++) begin : g_lane_checks
    `ABX_ASSERT_IMPLIES(LaneBank, push_i[c], push_req_i[c].addr[OffsetW+:BankW] == BankW'(Bank))
  end

  if (Sets < 2 || 2 ** SetW != Sets) begin : g_size_check
    $error("cache size must give a power-of-two set count of at least two");
  end

endmodule
