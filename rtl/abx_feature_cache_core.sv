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
    input  logic      [1:0] fill_rsp_valid_i,
    input  feat_rsp_t [1:0] fill_rsp_i,

    // reorder writes, one per reorder bank
    output logic       [CacheBanks-1:0] rob_wr_valid_o,
    input  logic       [CacheBanks-1:0] rob_wr_ready_i,
    output rob_write_t [CacheBanks-1:0] rob_wr_o,

    input  logic       port1_active_i,
    output logic [1:0] rd_busy_o,

    input  logic inval_req_i,
    output logic inval_done_o,

    output events_t events_o,

    // banks
    output logic      [CacheBanks-1:0][CacheLanes-1:0] bank_push_o,
    input  logic      [CacheBanks-1:0][           2:0] bank_count_i,
    input  logic      [CacheBanks-1:0]                 bank_rd_valid_i,
    input  logic      [CacheBanks-1:0]                 bank_rd_port_i,
    input  feat_req_t [CacheBanks-1:0]                 bank_rd_req_i,
    output logic      [CacheBanks-1:0]                 bank_rd_ready_o,
    output logic                                       use_port1_o,
    output logic      [CacheBanks-1:0][           1:0] bank_ret_valid_o,

    input  logic       [CacheBanks-1:0] bank_hit_valid_i,
    input  rob_write_t [CacheBanks-1:0] bank_hit_i,
    output logic       [CacheBanks-1:0] bank_hit_ready_o,
    input  logic       [CacheBanks-1:0] bank_deliver_valid_i,
    input  rob_write_t [CacheBanks-1:0] bank_deliver_i,
    output logic       [CacheBanks-1:0] bank_deliver_ready_o,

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
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCntW = 3;

  // invalidate: intake stops at the request, tags clear once every bank is idle
  logic inval_pending_q;
  logic hold;
  logic [Banks-1:0] bank_idle;
  logic switch_idle;
  logic clear;

  assign hold  = inval_req_i || inval_pending_q;
  assign clear = inval_pending_q && &bank_idle && switch_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_pending_q <= 1'b0;
    end else if (inval_req_i) begin
      inval_pending_q <= 1'b1;
    end else if (clear) begin
      inval_pending_q <= 1'b0;
    end
  end

  assign inval_done_o = !hold;

  // lane switch: a lane enters its bank queue if the lanes before it leave room
  logic [Banks-1:0][QueueCntW-1:0] queue_count;
  logic [Banks-1:0][CacheLanes-1:0] bank_push;
  logic [CacheLanes-1:0][BankW-1:0] lane_bank;

  always_comb begin
    bank_push = '0;
    for (int c = 0; c < CacheLanes; c++) begin
      int unsigned ahead;
      lane_bank[c] = req_i[c].addr[OffsetW+:BankW];
      ahead = 0;
      for (int j = 0; j < c; j++) begin
        if (req_valid_i[j] && req_i[j].addr[OffsetW+:BankW] == lane_bank[c]) begin
          ahead++;
        end
      end
      // an idle lane's address is not looked at, so its ready never depends on stale data
      req_ready_o[c] = !hold
          && (!req_valid_i[c] || ahead + 32'(queue_count[lane_bank[c]]) < QueueDepth);
      bank_push[lane_bank[c]][c] = req_valid_i[c] && req_ready_o[c];
    end
  end

  // bank side
  logic [Banks-1:0] rd_valid;
  logic [Banks-1:0] rd_port;
  feat_req_t [Banks-1:0] rd_req;
  logic [Banks-1:0] rd_ready;
  logic use_port1;
  logic [Banks-1:0] hit_valid;
  rob_write_t [Banks-1:0] hit;
  logic [Banks-1:0] hit_ready;
  logic [Banks-1:0] deliver_valid;
  rob_write_t [Banks-1:0] deliver;
  logic [Banks-1:0] deliver_ready;
  logic [Banks-1:0] ev_hit;
  logic [Banks-1:0] ev_miss;
  logic [Banks-1:0] ev_merge;
  logic [Banks-1:0] ev_nonalloc;

  assign use_port1 = FeatPorts > 1 && port1_active_i;
  assign use_port1_o = use_port1;

  for (genvar b = 0; b < Banks; b++) begin : g_ret_route
    for (genvar p = 0; p < 2; p++) begin : g_port
      assign bank_ret_valid_o[b][p] = fill_rsp_valid_i[p] && (p < FeatPorts)
          && fill_rsp_i[p].dest[MshrW+:BankW] == BankW'(b);
    end
  end

  assign bank_push_o = bank_push;
  assign queue_count = bank_count_i;
  assign rd_valid = bank_rd_valid_i;
  assign rd_port = bank_rd_port_i;
  assign rd_req = bank_rd_req_i;
  assign bank_rd_ready_o = rd_ready;
  assign hit_valid = bank_hit_valid_i;
  assign hit = bank_hit_i;
  assign bank_hit_ready_o = hit_ready;
  assign deliver_valid = bank_deliver_valid_i;
  assign deliver = bank_deliver_i;
  assign bank_deliver_ready_o = deliver_ready;
  assign hold_o = hold;
  assign clear_o = clear;
  assign bank_idle = bank_idle_i;
  assign ev_hit = bank_ev_hit_i;
  assign ev_miss = bank_ev_miss_i;
  assign ev_merge = bank_ev_merge_i;
  assign ev_nonalloc = bank_ev_nonalloc_i;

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
        if (rd_valid[b] && rd_port[b] == 1'(p)) begin
          grant_valid[p] = 1'b1;
          grant[p] = b;
        end
      end
      if (lock_q[p] && rd_valid[lock_bank_q[p]] && rd_port[lock_bank_q[p]] == 1'(p)) begin
        grant_valid[p] = 1'b1;
        grant[p] = lock_bank_q[p];
      end
      if (p >= FeatPorts) begin
        grant_valid[p] = 1'b0;
      end
      fill_req_valid_o[p] = grant_valid[p];
      fill_req_o[p] = rd_req[grant[p]];
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      rd_ready[b] = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (grant_valid[p] && grant[p] == BankW'(b) && fill_req_ready_i[p]) begin
          rd_ready[b] = 1'b1;
        end
      end
    end
  end

  // a read presented to a port, granted or not, holds off that port's drain point
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rd_busy_o[p] = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        if (rd_valid[b] && rd_port[b] == 1'(p)) begin
          rd_busy_o[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q        <= '0;
      lock_q      <= '0;
      lock_bank_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        lock_q[p]      <= grant_valid[p] && !fill_req_ready_i[p];
        lock_bank_q[p] <= grant[p];
        if (grant_valid[p] && fill_req_ready_i[p]) begin
          rr_q[p] <= grant[p] + 1'b1;
        end
      end
    end
  end

  // output switch: hit queues and fill deliveries to the reorder bank queues
  logic [2*Banks-1:0] src_valid;
  rob_write_t [2*Banks-1:0] src;
  logic [2*Banks-1:0] src_ready;

  assign src_valid = {deliver_valid, hit_valid};
  assign src = {deliver, hit};
  assign hit_ready = src_ready[Banks-1:0];
  assign deliver_ready = src_ready[2*Banks-1:Banks];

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

  // events: every field is a count of this cycle's events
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

  always_comb begin
    lookups = 4'($countones(req_valid_i & req_ready_o));
    hits = 4'($countones(ev_hit));
    misses = 4'($countones(ev_miss));
    merges = 4'($countones(ev_merge));
    nonallocs = 4'($countones(ev_nonalloc));
    events_o = '0;
    events_o.cache_lookup = LookupW'(lookups);
    events_o.cache_hit = HitW'(hits);
    events_o.cache_miss = MissW'(misses);
    events_o.cache_merge = MergeW'(merges);
    events_o.cache_bypass = BypassW'(nonallocs);
  end

  // checks
  `ABX_ASSERT_NEVER(LookupFits, 32'(lookups) >= 2 ** LookupW)
  `ABX_ASSERT_NEVER(HitFits, 32'(hits) >= 2 ** HitW)
  `ABX_ASSERT_NEVER(MissFits, 32'(misses) >= 2 ** MissW)
  `ABX_ASSERT_NEVER(MergeFits, 32'(merges) >= 2 ** MergeW)
  `ABX_ASSERT_NEVER(BypassFits, 32'(nonallocs) >= 2 ** BypassW)
  `ABX_ASSERT_IMPLIES(DoneLowWhilePending, inval_req_i || inval_pending_q, !inval_done_o)
  `ABX_ASSERT_NEVER(RequestWhileInvalidate, |(req_valid_i & req_ready_o) && hold)
  for (genvar c = 0; c < CacheLanes; c++) begin : g_lane_checks
    `ABX_ASSERT_HANDSHAKE(RequestStable, req_valid_i[c], req_ready_o[c], req_i[c])
    `ABX_ASSERT_IMPLIES(CachedJobOnly, req_valid_i[c], !job_ctx_i[req_i[c].tag].bypass)
    `ABX_ASSERT_IMPLIES(EntryInRange, req_valid_i[c], 32'(req_i[c].entry) < RobEntries)
    `ABX_ASSERT_IMPLIES(LineAligned, req_valid_i[c], req_i[c].addr[OffsetW-1:0] == '0)
  end
  for (genvar p = 0; p < 2; p++) begin : g_port_checks
    `ABX_ASSERT_HANDSHAKE(FillRequestStable, fill_req_valid_o[p], fill_req_ready_i[p],
                          fill_req_o[p])
    `ABX_ASSERT_IMPLIES(FillReturnTagged, fill_rsp_valid_i[p], fill_rsp_i[p].dest[FeatDestW-1])
    `ABX_ASSERT_IMPLIES(NonAllocParity,
                        fill_req_valid_o[p] && !fill_req_o[p].dest[FeatDestW-1] && use_port1,
                        fill_req_o[p].dest[0] == 1'(p))
  end
  `ABX_ASSERT_NEVER(PortOneInactive, fill_req_valid_o[1] && !use_port1)
  `ABX_ASSERT_NEVER(
      TwoFillsOneMshr,
      &fill_rsp_valid_i && fill_rsp_i[0].dest[MshrW+BankW-1:0] == fill_rsp_i[1].dest[MshrW+BankW-1:0])

endmodule
