`include "abx_assert.svh"

module abx_gather_issue
  import abx_pkg::*;
  import abx_gather_issue_pkg::*;
#(
    parameter int unsigned FeatPorts  = DefFeatPorts,
    parameter int unsigned RobEntries = 1024,
    parameter int unsigned CacheKb    = DefCacheKb
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic       edge_valid_i,
    output logic       edge_ready_o,
    input  edge_beat_t edge_i,

    output logic      [EdgesPerBeat-1:0] alloc_valid_o,
    output rob_meta_t [EdgesPerBeat-1:0] alloc_meta_o,
    input  logic      [             3:0] retired_count_i,

    output logic      [1:0] bypass_req_valid_o,
    input  logic      [1:0] bypass_req_ready_i,
    output feat_req_t [1:0] bypass_req_o,

    output logic      [CacheLanes-1:0] cache_req_valid_o,
    input  logic      [CacheLanes-1:0] cache_req_ready_i,
    output line_req_t [CacheLanes-1:0] cache_req_o,

    input  logic       port1_enable_i,
    output logic       port1_active_o,
    output logic       port1_drain_o,
    input  logic [1:0] feat_idle_i,
    input  logic [1:0] cache_busy_i,

    output events_t events_o
);

  localparam int unsigned AddrStages = 4;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // input and address pipeline; a beat is taken only with room for it in the
  // queue behind the pipeline, so the pipeline itself never stalls
  logic edge_fire;
  logic [AddrStages-1:0] pipe_valid_q;
  head_t [AddrStages-1:0] pipe_head_q;
  logic [QueueCountW-1:0] queue_count;
  logic [QueueCountW:0] queue_claimed;
  logic [Lanes4-1:0][AddrW-1:0] row_addr;
  logic [Lanes4-1:0] in_range;
  head_t in_head;

  always_comb begin
    queue_claimed = (QueueCountW + 1)'(queue_count);
    for (int s = 0; s < AddrStages; s++) begin
      queue_claimed = queue_claimed + (QueueCountW + 1)'(pipe_valid_q[s]);
    end
  end

  assign edge_ready_o = queue_claimed < (QueueCountW + 1)'(QueueDepth);
  assign edge_fire = edge_valid_i && edge_ready_o;

  always_comb begin
    in_head.kind = edge_i.kind;
    in_head.tag = edge_i.tag;
    in_head.slot = edge_i.slot;
    in_head.pos = edge_i.pos;
    in_head.next_slot = edge_i.next_slot;
    in_head.next_pos = edge_i.next_pos;
    in_head.split = edge_i.split;
    in_head.edge_num = edge_i.edge_num;
    in_head.count = edge_i.count;
    in_head.last = edge_i.last;
    in_head.err = edge_i.err;
    in_head.weight = edge_i.weight;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_head_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[AddrStages-2:0], edge_fire};
      pipe_head_q  <= {pipe_head_q[AddrStages-2:0], in_head};
    end
  end

  for (genvar i = 0; i < Lanes4; i++) begin : g_addr
    logic [31:0] index_q;
    addr_t base_q;
    logic [15:0] stride_q;
    logic [31:0] rows_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q  <= '0;
        base_q   <= '0;
        stride_q <= '0;
        rows_q   <= '0;
      end else if (edge_fire) begin
        index_q  <= edge_i.index[i];
        base_q   <= job_ctx_i[edge_i.tag].feat_base;
        stride_q <= job_ctx_i[edge_i.tag].feat_stride;
        rows_q   <= job_ctx_i[edge_i.tag].feat_rows;
      end
    end

    abx_gather_issue_addr u_addr (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (pipe_valid_q[0]),
        .index_i   (index_q),
        .stride_i  (stride_q),
        .base_i    (base_q),
        .rows_i    (rows_q),
        .row_addr_o(row_addr[i]),
        .in_range_o(in_range[i])
    );
  end

  // queue in front of the sequencer
  addressed_t queue_push;
  addressed_t queue_head;
  logic queue_valid;
  logic queue_pop;
  logic queue_push_ready;

  assign queue_push.head = pipe_head_q[AddrStages-1];
  assign queue_push.row_addr = row_addr;
  assign queue_push.in_range = in_range;

  abx_fifo #(
      .Width($bits(addressed_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pipe_valid_q[AddrStages-1]),
      .push_ready_o(queue_push_ready),
      .push_data_i (queue_push),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queue_count)
  );

  // the abort is taken through a flop so that the lane decisions start at
  // flops. a tag keeps its abort until it is freed, so acting a cycle later
  // changes no outcome.
  logic [NumJobs-1:0] job_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_abort_q <= '0;
    end else begin
      job_abort_q <= job_abort_i;
    end
  end

  // lanes of the queue head
  logic [Lanes4-1:0] lane_active;
  logic [Lanes4-1:0][EntriesW-1:0] lane_entries;
  logic [Lanes4-1:0] lane_marker;
  logic [Lanes4-1:0] lane_closes;
  err_e lane_err;
  edge_idx_t lane_err_edge;
  logic lane_abort;

  abx_gather_issue_lanes u_lanes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_ctx_i     (job_ctx_i),
      .job_abort_i   (job_abort_q),
      .queue_head_i  (queue_head),
      .load_i        (queue_pop),
      .lane_active_o (lane_active),
      .lane_entries_o(lane_entries),
      .lane_marker_o (lane_marker),
      .lane_closes_o (lane_closes),
      .err_o         (lane_err),
      .err_edge_o    (lane_err_edge),
      .abort_o       (lane_abort)
  );

  // line walk and reorder allocation
  logic port1_active;
  logic change_pending;
  logic [1:0] port_push;
  logic [1:0] port_push_ready;
  feat_req_t [1:0] port_push_data;
  logic [CacheLanes-1:0] cache_push;
  logic [CacheLanes-1:0] cache_push_ready;
  line_req_t [CacheLanes-1:0] cache_push_data;

  abx_gather_issue_walk #(
      .RobEntries(RobEntries),
      .CacheKb   (CacheKb)
  ) u_walk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx_i),
      .queue_valid_i     (queue_valid),
      .queue_pop_o       (queue_pop),
      .queue_head_i      (queue_head),
      .lane_active_i     (lane_active),
      .lane_entries_i    (lane_entries),
      .lane_marker_i     (lane_marker),
      .lane_closes_i     (lane_closes),
      .err_i             (lane_err),
      .err_edge_i        (lane_err_edge),
      .abort_i           (lane_abort),
      .alloc_valid_o     (alloc_valid_o),
      .alloc_meta_o      (alloc_meta_o),
      .retired_count_i   (retired_count_i),
      .port1_active_i    (port1_active),
      .change_pending_i  (change_pending),
      .port_push_ready_i (port_push_ready),
      .port_push_o       (port_push),
      .port_push_data_o  (port_push_data),
      .cache_push_ready_i(cache_push_ready),
      .cache_push_o      (cache_push),
      .cache_push_data_o (cache_push_data)
  );

  // the port-1 request is taken through a flop so that port1_drain comes off
  // flops. the hold then starts in the first BVALID cycle of the CTRL write,
  // which is still within the port-1 bound.
  logic port1_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port1_enable_q <= FeatPorts == 2;
    end else begin
      port1_enable_q <= port1_enable_i;
    end
  end

  // port and cache queues, port-1 setting
  abx_gather_issue_port #(
      .FeatPorts(FeatPorts),
      .CacheKb  (CacheKb)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .port_push_i       (port_push),
      .port_push_ready_o (port_push_ready),
      .port_push_data_i  (port_push_data),
      .cache_push_i      (cache_push),
      .cache_push_ready_o(cache_push_ready),
      .cache_push_data_i (cache_push_data),
      .bypass_req_valid_o(bypass_req_valid_o),
      .bypass_req_ready_i(bypass_req_ready_i),
      .bypass_req_o      (bypass_req_o),
      .cache_req_valid_o (cache_req_valid_o),
      .cache_req_ready_i (cache_req_ready_i),
      .cache_req_o       (cache_req_o),
      .port1_enable_i    (port1_enable_q),
      .port1_active_o    (port1_active),
      .change_pending_o  (change_pending),
      .feat_idle_i       (feat_idle_i),
      .cache_busy_i      (cache_busy_i)
  );

  assign port1_active_o = port1_active;
  assign port1_drain_o  = change_pending;

  // events, one cycle after the edges are taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      events_o.edges <= (edge_fire && edge_i.kind == ITEM_NODE) ? edge_i.count : 3'd0;
    end
  end

  // checks
  `ABX_ASSERT_HANDSHAKE(EdgeStable, edge_valid_i, edge_ready_o, edge_i)
  `ABX_ASSERT_KNOWN(EdgeReadyKnown, edge_ready_o)
  `ABX_ASSERT_NEVER(QueueOverflow, pipe_valid_q[AddrStages-1] && !queue_push_ready)

endmodule
