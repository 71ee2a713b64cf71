`include "abx_assert.svh"

module abx_gather_issue_port
  import abx_pkg::*;
#(
    parameter int unsigned FeatPorts = DefFeatPorts,
    parameter int unsigned CacheKb   = DefCacheKb
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      [           1:0] port_push_i,
    output logic      [           1:0] port_push_ready_o,
    input  feat_req_t [           1:0] port_push_data_i,
    input  logic      [CacheLanes-1:0] cache_push_i,
    output logic      [CacheLanes-1:0] cache_push_ready_o,
    input  line_req_t [CacheLanes-1:0] cache_push_data_i,

    output logic      [1:0] bypass_req_valid_o,
    input  logic      [1:0] bypass_req_ready_i,
    output feat_req_t [1:0] bypass_req_o,

    output logic      [CacheLanes-1:0] cache_req_valid_o,
    input  logic      [CacheLanes-1:0] cache_req_ready_i,
    output line_req_t [CacheLanes-1:0] cache_req_o,

    input  logic       port1_enable_i,
    output logic       port1_active_o,
    output logic       change_pending_o,
    input  logic [1:0] feat_idle_i,
    input  logic [1:0] cache_busy_i
);

  localparam int unsigned PortDepth = 4;
  localparam int unsigned CacheDepth = 2;
  localparam logic HasCache = CacheKb > 0;
  localparam logic TwoPorts = FeatPorts == 2;

  logic port1_active_q;
  logic change_pending;
  logic [1:0] port_empty;

  assign change_pending = TwoPorts && port1_enable_i != port1_active_q;

  // feature port queues
  for (genvar p = 0; p < 2; p++) begin : g_port
    if (p < FeatPorts) begin : g_queue
      logic [$clog2(PortDepth+1)-1:0] count;

      abx_fifo #(
          .Width($bits(feat_req_t)),
          .Depth(PortDepth)
      ) u_port_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(port_push_i[p]),
          .push_ready_o(port_push_ready_o[p]),
          .push_data_i (port_push_data_i[p]),
          .pop_valid_o (bypass_req_valid_o[p]),
          .pop_ready_i (bypass_req_ready_i[p]),
          .pop_data_o  (bypass_req_o[p]),
          .count_o     (count)
      );

      assign port_empty[p] = count == '0;
    end else begin : g_absent
      logic unused_port;

      assign port_push_ready_o[p] = 1'b0;
      assign port_empty[p] = 1'b1;
      assign bypass_req_valid_o[p] = 1'b0;
      assign bypass_req_o[p] = '0;
      assign unused_port = ^{bypass_req_ready_i[p], port_push_data_i[p]};
    end

    `ABX_ASSERT_KNOWN(BypassValidKnown, bypass_req_valid_o[p])
    `ABX_ASSERT_IMPLIES(BypassKnown, bypass_req_valid_o[p], !$isunknown(bypass_req_o[p]))
    `ABX_ASSERT_HANDSHAKE(BypassStable, bypass_req_valid_o[p], bypass_req_ready_i[p],
                          bypass_req_o[p])
    `ABX_ASSERT_NEVER(PushFull, port_push_i[p] && !port_push_ready_o[p])
  end

  // cache lane queues
  if (HasCache) begin : g_cache
    for (genvar c = 0; c < CacheLanes; c++) begin : g_lane
      logic [1:0] count;

      abx_fifo #(
          .Width($bits(line_req_t)),
          .Depth(CacheDepth)
      ) u_cache_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(cache_push_i[c]),
          .push_ready_o(cache_push_ready_o[c]),
          .push_data_i (cache_push_data_i[c]),
          .pop_valid_o (cache_req_valid_o[c]),
          .pop_ready_i (cache_req_ready_i[c]),
          .pop_data_o  (cache_req_o[c]),
          .count_o     (count)
      );

      `ABX_ASSERT_NEVER(CachePushFull, cache_push_i[c] && count == 2'(CacheDepth))

      `ABX_ASSERT_HANDSHAKE(CacheStable, cache_req_valid_o[c], cache_req_ready_i[c], cache_req_o[c])
    end
  end else begin : g_no_cache
    assign cache_push_ready_o = '0;
    assign cache_req_valid_o = '0;
    assign cache_req_o = '0;

    logic unused_cache;

    assign unused_cache = ^{cache_req_ready_i, cache_push_i, cache_push_data_i};
  end

  // a cache read already presented to the giving port counts as in flight,
  // because it must keep its port until it is taken
  logic giving_port;
  logic drained;

  assign giving_port = port1_active_q ? 1'b1 : 1'b0;
  assign drained = feat_idle_i[giving_port] && port_empty[giving_port] && !port_push_i[giving_port]
      && !cache_busy_i[giving_port];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port1_active_q <= TwoPorts;
    end else if (change_pending && drained) begin
      port1_active_q <= port1_enable_i;
    end
  end

  assign port1_active_o   = port1_active_q;
  assign change_pending_o = change_pending;

  `ABX_ASSERT_KNOWN(CacheValidKnown, cache_req_valid_o)
  `ABX_ASSERT_KNOWN(PortActiveKnown, port1_active_o)
  `ABX_ASSERT_NEVER(PortOneWhenInactive, port_push_i[1] && !port1_active_q)

endmodule
