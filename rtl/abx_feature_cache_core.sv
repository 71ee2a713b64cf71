`include "abx_assert.svh"

module abx_feature_cache_core
  import abx_pkg::*;
#(
    parameter int unsigned FeatPorts  = DefFeatPorts,
    parameter int unsigned RobEntries = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    // line requests from gather issue
    input  logic      [CacheLanes-1:0] req_valid_i,
    output logic      [CacheLanes-1:0] req_ready_o,
    input  line_req_t [CacheLanes-1:0] req_i,

    // feature port client: MSHR fills and non-allocating reads
    output logic      [1:0] fill_req_valid_o,
    input  logic      [1:0] fill_req_ready_i,
    output feat_req_t [1:0] fill_req_o,

    // reorder writes, one per reorder bank
    output logic       [CacheBanks-1:0] rob_wr_valid_o,
    input  logic       [CacheBanks-1:0] rob_wr_ready_i,
    output rob_write_t [CacheBanks-1:0] rob_wr_o,

    input  logic       port1_active_i,
    input  logic       port1_enable_i,
    output logic [1:0] rd_busy_o,

    input  logic inval_req_i,
    output logic inval_done_o,

    output events_t events_o,

    // bank request queues
    output logic      [CacheBanks-1:0][CacheLanes-1:0] bank_push_o,
    output line_req_t [CacheLanes-1:0]                 bank_req_o,
    input  logic      [CacheBanks-1:0][           2:0] bank_count_i,

    // bank reads
    input  logic      [CacheBanks-1:0] bank_rd_valid_i,
    input  feat_req_t [CacheBanks-1:0] bank_rd_req_i,
    output logic      [CacheBanks-1:0] bank_rd_ready_o,

    // bank hits and fill deliveries
    input  logic       [CacheBanks-1:0] bank_hit_valid_i,
    input  rob_write_t [CacheBanks-1:0] bank_hit_i,
    output logic       [CacheBanks-1:0] bank_hit_ready_o,
    input  logic       [CacheBanks-1:0] bank_deliver_valid_i,
    input  rob_write_t [CacheBanks-1:0] bank_deliver_i,
    output logic       [CacheBanks-1:0] bank_deliver_ready_o,

    // bank invalidate and events
    output logic                  hold_o,
    output logic                  clear_o,
    input  logic [CacheBanks-1:0] bank_idle_i,
    input  logic [CacheBanks-1:0] bank_ev_hit_i,
    input  logic [CacheBanks-1:0] bank_ev_miss_i,
    input  logic [CacheBanks-1:0] bank_ev_merge_i,
    input  logic [CacheBanks-1:0] bank_ev_nonalloc_i
);

  localparam int unsigned Banks = CacheBanks;
  localparam int unsigned BankW = 3;
  localparam int unsigned MshrW = 3;
  localparam int unsigned OffsetW = $clog2(LineBytes);
  localparam int unsigned QueueDepth = 5;
  localparam int unsigned QueueCntW = 3;
  localparam int unsigned LaneDepth = 2;
  localparam int unsigned SourceDepth = 2;

  // invalidate: intake stops, tags clear once the banks and the core are
  // empty, and the done strobe is the clear itself
  logic pending_q;
  logic clear_q;
  logic core_idle;
  logic clear;

  assign clear = pending_q && !clear_q && &bank_idle_i && core_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      clear_q <= clear;
      if (inval_req_i) begin
        pending_q <= 1'b1;
      end else if (clear_q) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign hold_o = pending_q;
  assign clear_o = clear_q;
  assign inval_done_o = clear_q;

  // lane buffers
  logic [CacheLanes-1:0] lane_room;
  logic [CacheLanes-1:0] lane_valid;
  line_req_t [CacheLanes-1:0] lane_req;
  logic [CacheLanes-1:0] lane_take;
  logic [CacheLanes-1:0][1:0] lane_count;

  for (genvar c = 0; c < CacheLanes; c++) begin : g_lane
    abx_fifo #(
        .Width($bits(line_req_t)),
        .Depth(LaneDepth)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(req_valid_i[c] && !pending_q),
        .push_ready_o(lane_room[c]),
        .push_data_i (req_i[c]),
        .pop_valid_o (lane_valid[c]),
        .pop_ready_i (lane_take[c]),
        .pop_data_o  (lane_req[c]),
        .count_o     (lane_count[c])
    );

    assign req_ready_o[c] = lane_room[c] && !pending_q;
  end

  // lane switch: a lane enters its bank queue if the lanes before it leave
  // room. used_q counts a queue's entries as of the last cycle plus that
  // cycle's pushes, so it runs at most one pop ahead of the queue.
  logic [Banks-1:0][QueueCntW-1:0] used_q;
  logic [CacheLanes-1:0][BankW-1:0] lane_bank;

  always_comb begin
    bank_push_o = '0;
    for (int c = 0; c < CacheLanes; c++) begin
      int unsigned ahead;
      lane_bank[c] = lane_req[c].addr[OffsetW+:BankW];
      ahead = 0;
      for (int j = 0; j < c; j++) begin
        if (lane_valid[j] && lane_req[j].addr[OffsetW+:BankW] == lane_bank[c]) begin
          ahead++;
        end
      end
      lane_take[c] = lane_valid[c] && ahead + 32'(used_q[lane_bank[c]]) < QueueDepth;
      bank_push_o[lane_bank[c]][c] = lane_take[c];
    end
  end

  assign bank_req_o = lane_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        used_q[b] <= QueueCntW'(bank_count_i[b] + QueueCntW'($countones(bank_push_o[b])));
      end
    end
  end

  // read slots, one per bank. a slot takes a read only while empty, so a bank
  // issues at most one read every other cycle.
  logic [Banks-1:0] slot_full_q;
  feat_req_t [Banks-1:0] slot_q;
  logic [Banks-1:0] shown_q;
  logic drain;
  logic drain_q;
  logic use_port1;
  logic use_port1_q;
  logic [Banks-1:0] slot_odd;
  logic [Banks-1:0] slot_port;
  logic [Banks-1:0] eligible;
  logic [Banks-1:0] taken;
  logic [Banks-1:0] load;

  function automatic logic odd_of(feat_req_t read);
    return read.dest[FeatDestW-1] ? read.dest[MshrW] : read.dest[0];
  endfunction

  assign use_port1 = FeatPorts > 1 && port1_active_i;

  // a port-1 change is pending from the cycle the CTRL write takes effect.
  // it is formed here from the two flops rather than taken from gather, whose
  // own copy is a cycle later, so that the slots still hold by the first BVALID
  // cycle.
  assign drain = FeatPorts > 1 && port1_enable_i != port1_active_i;
  assign bank_rd_ready_o = ~slot_full_q;
  assign load = bank_rd_valid_i & ~slot_full_q;

  // an odd read would change port at a port-1 change, so it waits while one
  // is pending. a read already presented keeps its port and payload until
  // taken. the drain and the active port are taken from flops, one cycle
  // late, which rd_busy_o allows for.
  for (genvar b = 0; b < Banks; b++) begin : g_slot
    assign slot_odd[b]  = odd_of(slot_q[b]);
    assign eligible[b]  = slot_full_q[b] && !(drain_q && slot_odd[b] && !shown_q[b]);
    assign slot_port[b] = use_port1_q && slot_odd[b];
  end

  // feature port arbiters: a granted bank keeps the port until its read is taken
  logic [1:0][BankW-1:0] rr_q;
  logic [1:0] lock_q;
  logic [1:0][BankW-1:0] lock_bank_q;
  logic [1:0][BankW-1:0] grant;
  logic [1:0] grant_valid;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      grant_valid[p] = 1'b0;
      grant[p] = '0;
      for (int k = Banks - 1; k >= 0; k--) begin
        logic [BankW-1:0] b;
        b = BankW'(rr_q[p] + BankW'(k));
        if (eligible[b] && slot_port[b] == 1'(p)) begin
          grant_valid[p] = 1'b1;
          grant[p] = b;
        end
      end
      if (lock_q[p] && eligible[lock_bank_q[p]] && slot_port[lock_bank_q[p]] == 1'(p)) begin
        grant_valid[p] = 1'b1;
        grant[p] = lock_bank_q[p];
      end
      if (p >= FeatPorts) begin
        grant_valid[p] = 1'b0;
      end
      fill_req_valid_o[p] = grant_valid[p];
      fill_req_o[p] = slot_q[grant[p]];
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      taken[b] = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (grant_valid[p] && grant[p] == BankW'(b) && fill_req_ready_i[p]) begin
          taken[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q        <= '0;
      lock_q      <= '0;
      lock_bank_q <= '0;
      slot_full_q <= '0;
      shown_q     <= '0;
      drain_q     <= 1'b0;
      use_port1_q <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        lock_q[p]      <= grant_valid[p] && !fill_req_ready_i[p];
        lock_bank_q[p] <= grant[p];
        if (grant_valid[p] && fill_req_ready_i[p]) begin
          rr_q[p] <= grant[p] + 1'b1;
        end
      end
      slot_full_q <= (slot_full_q & ~taken) | load;
      shown_q     <= eligible & ~taken;
      drain_q     <= drain;
      use_port1_q <= use_port1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      if (load[b]) begin
        slot_q[b] <= bank_rd_req_i[b];
      end
    end
  end

  // a read presented to a port, granted or not, holds off that port's drain
  // point. the flag is built for the next cycle from the next slot state, and
  // an odd read counts for both ports while a change is pending, because the
  // active port may turn at the end of this cycle.
  logic [1:0] busy;
  logic [1:0] busy_q;

  always_comb begin
    busy = '0;
    for (int b = 0; b < Banks; b++) begin
      logic full_next;
      logic shown_next;
      logic odd_next;
      full_next  = (slot_full_q[b] && !taken[b]) || load[b];
      shown_next = eligible[b] && !taken[b];
      odd_next   = load[b] ? odd_of(bank_rd_req_i[b]) : slot_odd[b];
      if (full_next && !(drain && odd_next && !shown_next)) begin
        if (!odd_next) begin
          busy[0] = 1'b1;
        end else if (drain) begin
          busy = 2'b11;
        end else begin
          busy[use_port1] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy;
    end
  end

  assign rd_busy_o = busy_q;

  // source buffers: hits and fill deliveries of every bank
  logic [2*Banks-1:0] in_valid;
  rob_write_t [2*Banks-1:0] in_data;
  logic [2*Banks-1:0] in_ready;
  logic [2*Banks-1:0] src_valid;
  rob_write_t [2*Banks-1:0] src;
  logic [2*Banks-1:0] src_ready;
  logic [2*Banks-1:0][1:0] src_count;
  logic switch_idle;

  assign in_valid = {bank_deliver_valid_i, bank_hit_valid_i};
  assign in_data = {bank_deliver_i, bank_hit_i};
  assign bank_hit_ready_o = in_ready[Banks-1:0];
  assign bank_deliver_ready_o = in_ready[2*Banks-1:Banks];

  for (genvar s = 0; s < 2 * Banks; s++) begin : g_source
    abx_fifo #(
        .Width($bits(rob_write_t)),
        .Depth(SourceDepth)
    ) u_source (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(in_valid[s]),
        .push_ready_o(in_ready[s]),
        .push_data_i (in_data[s]),
        .pop_valid_o (src_valid[s]),
        .pop_ready_i (src_ready[s]),
        .pop_data_o  (src[s]),
        .count_o     (src_count[s])
    );
  end

  // output switch: source buffers to the reorder bank queues
  abx_feature_cache_switch #(
      .Sources(2 * Banks)
  ) u_switch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_valid_i   (src_valid),
      .src_i         (src),
      .src_ready_o   (src_ready),
      .rob_wr_valid_o(rob_wr_valid_o),
      .rob_wr_ready_i(rob_wr_ready_i),
      .rob_wr_o      (rob_wr_o),
      .idle_o        (switch_idle)
  );

  assign core_idle = lane_count == '0 && slot_full_q == '0 && src_count == '0 && switch_idle;

  // events: every field is a count of one cycle's events, a cycle late
  localparam int unsigned LookupW = $bits(events_o.cache_lookup);
  localparam int unsigned HitW = $bits(events_o.cache_hit);
  localparam int unsigned MissW = $bits(events_o.cache_miss);
  localparam int unsigned MergeW = $bits(events_o.cache_merge);
  localparam int unsigned BypassW = $bits(events_o.cache_bypass);

  logic [3:0] lookups;
  logic [3:0] hits;
  logic [3:0] misses;
  logic [3:0] merges;
  logic [3:0] nonallocs;
  events_t events;
  events_t events_q;

  always_comb begin
    lookups = 4'($countones(req_valid_i & req_ready_o));
    hits = 4'($countones(bank_ev_hit_i));
    misses = 4'($countones(bank_ev_miss_i));
    merges = 4'($countones(bank_ev_merge_i));
    nonallocs = 4'($countones(bank_ev_nonalloc_i));
    events = '0;
    events.cache_lookup = LookupW'(lookups);
    events.cache_hit = HitW'(hits);
    events.cache_miss = MissW'(misses);
    events.cache_merge = MergeW'(merges);
    events.cache_bypass = BypassW'(nonallocs);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  assign events_o = events_q;

  // checks
  `ABX_ASSERT_NEVER(LookupFits, 32'(lookups) >= 2 ** LookupW)
  `ABX_ASSERT_NEVER(HitFits, 32'(hits) >= 2 ** HitW)
  `ABX_ASSERT_NEVER(MissFits, 32'(misses) >= 2 ** MissW)
  `ABX_ASSERT_NEVER(MergeFits, 32'(merges) >= 2 ** MergeW)
  `ABX_ASSERT_NEVER(BypassFits, 32'(nonallocs) >= 2 ** BypassW)
  `ABX_ASSERT_NEVER(RequestWhileInvalidate,
                    |(req_valid_i & req_ready_o) && (inval_req_i || pending_q))
  `ABX_ASSERT_IMPLIES(ClearWithLanesEmpty, clear_q, lane_valid == '0)
  for (genvar c = 0; c < CacheLanes; c++) begin : g_lane_checks
    `ABX_ASSERT_HANDSHAKE(RequestStable, req_valid_i[c], req_ready_o[c], req_i[c])
    `ABX_ASSERT_IMPLIES(CachedJobOnly, req_valid_i[c], !job_ctx_i[req_i[c].tag].bypass)
    `ABX_ASSERT_IMPLIES(EntryInRange, req_valid_i[c], 32'(req_i[c].entry) < RobEntries)
    `ABX_ASSERT_IMPLIES(LineAligned, req_valid_i[c], req_i[c].addr[OffsetW-1:0] == '0)
  end
  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    `ABX_ASSERT_NEVER(QueueCountBehind, 32'(used_q[b]) > QueueDepth)
  end
  for (genvar p = 0; p < 2; p++) begin : g_port_checks
    `ABX_ASSERT_HANDSHAKE(FillRequestStable, fill_req_valid_o[p], fill_req_ready_i[p],
                          fill_req_o[p])
    `ABX_ASSERT_IMPLIES(NonAllocParity,
                        fill_req_valid_o[p] && !fill_req_o[p].dest[FeatDestW-1] && use_port1_q,
                        fill_req_o[p].dest[0] == 1'(p))
    `ABX_ASSERT_IMPLIES(BusyCoversPort, fill_req_valid_o[p], rd_busy_o[p])
  end
  `ABX_ASSERT_NEVER(PortOneInactive, fill_req_valid_o[1] && !use_port1)

endmodule
