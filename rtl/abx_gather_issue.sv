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

    input  logic       smp_valid_i,
    output logic       smp_ready_o,
    input  edge_beat_t smp_i,

    input  logic     src_valid_i,
    output logic     src_ready_o,
    input  job_src_t src_i,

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

    output logic      list_valid_o,
    input  logic      list_ready_i,
    output list_rec_t list_o,

    output events_t events_o
);

  localparam int unsigned AddrStages = 4;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // input and address pipeline
  logic edge_fire;
  logic smp_fire;
  logic pipe_push;
  logic room;
  logic [AddrStages-1:0] pipe_valid_q;
  head_t [AddrStages-1:0] pipe_head_q;
  logic [QueueCountW-1:0] queue_count;
  logic [QueueCountW:0] queue_claimed;
  logic [Lanes4-1:0][AddrW-1:0] row_addr;
  logic [Lanes4-1:0] in_range;
  head_t in_head;
  edge_beat_t in_beat;

  always_comb begin
    queue_claimed = (QueueCountW + 1)'(queue_count);
    for (int s = 0; s < AddrStages; s++) begin
      queue_claimed = queue_claimed + (QueueCountW + 1)'(pipe_valid_q[s]);
    end
  end

  assign room = queue_claimed < (QueueCountW + 1)'(QueueDepth);

  // per-job source order
  logic src_head_valid;
  job_src_t src_head;
  logic job_done;
  logic [$clog2(NumJobs+1)-1:0] src_count;

  abx_fifo #(
      .Width($bits(job_src_t)),
      .Depth(NumJobs)
  ) u_sources (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(src_valid_i),
      .push_ready_o(src_ready_o),
      .push_data_i (src_i),
      .pop_valid_o (src_head_valid),
      .pop_ready_i (job_done),
      .pop_data_o  (src_head),
      .count_o     (src_count)
  );

  // each source runs freely up to its job end and then waits for the other's,
  // because only the source named by the job's entry has beats of the job
  logic edge_end_q;
  logic smp_end_q;
  job_end_t edge_end_hold_q;
  job_end_t smp_end_hold_q;
  logic edge_end_in;
  logic smp_end_in;
  logic edge_beat_in;
  logic smp_beat_in;
  logic take_smp;
  logic use_hold;
  job_end_t end_hold;

  assign edge_ready_o = room && !edge_end_q;
  assign smp_ready_o = room && !smp_end_q;
  assign edge_fire = edge_valid_i && edge_ready_o;
  assign smp_fire = smp_valid_i && smp_ready_o;
  assign edge_end_in = edge_fire && edge_i.kind == ITEM_JOB_END;
  assign smp_end_in = smp_fire && smp_i.kind == ITEM_JOB_END;
  assign edge_beat_in = edge_fire && edge_i.kind != ITEM_JOB_END;
  assign smp_beat_in = smp_fire && smp_i.kind != ITEM_JOB_END;

  // named source's job end
  assign job_done = src_head_valid && room && (edge_end_q || edge_end_in)
      && (smp_end_q || smp_end_in);
  assign use_hold = src_head_valid && (src_head.sampled ? smp_end_q : edge_end_q);
  assign end_hold = src_head.sampled ? smp_end_hold_q : edge_end_hold_q;
  assign take_smp = smp_valid_i && !smp_end_q
      && (smp_i.kind != ITEM_JOB_END || (src_head_valid && src_head.sampled));
  assign in_beat = take_smp ? smp_i : edge_i;
  assign pipe_push = edge_beat_in || smp_beat_in || job_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_end_q <= 1'b0;
      smp_end_q <= 1'b0;
      edge_end_hold_q <= '{tag: '0, slot: '0, pos: '0, err: ERR_NONE};
      smp_end_hold_q <= '{tag: '0, slot: '0, pos: '0, err: ERR_NONE};
    end else begin
      if (job_done) begin
        edge_end_q <= 1'b0;
        smp_end_q  <= 1'b0;
      end else begin
        if (edge_end_in) begin
          edge_end_q <= 1'b1;
          edge_end_hold_q <= '{
              tag: edge_i.tag,
              slot: edge_i.slot,
              pos: edge_i.pos,
              err: edge_i.err
          };
        end
        if (smp_end_in) begin
          smp_end_q <= 1'b1;
          smp_end_hold_q <= '{tag: smp_i.tag, slot: smp_i.slot, pos: smp_i.pos, err: smp_i.err};
        end
      end
    end
  end

  // held job end select
  always_comb begin
    in_head = '0;
    if (use_hold) begin
      in_head.kind = ITEM_JOB_END;
      in_head.tag  = end_hold.tag;
      in_head.slot = end_hold.slot;
      in_head.pos  = end_hold.pos;
      in_head.err  = end_hold.err;
    end else begin
      in_head.kind = in_beat.kind;
      in_head.tag = in_beat.tag;
      in_head.slot = in_beat.slot;
      in_head.pos = in_beat.pos;
      in_head.next_slot = in_beat.next_slot;
      in_head.next_pos = in_beat.next_pos;
      in_head.split = in_beat.split;
      in_head.edge_num = in_beat.kind == ITEM_ZERO ? in_beat.run : in_beat.edge_num;
      in_head.pick_edge = in_beat.lane_edge[1];
      in_head.count = in_beat.count;
      in_head.last = in_beat.last;
      in_head.err = in_beat.err;
      in_head.weight = in_beat.weight;
    end
  end

  // sampled beat marks
  head_t formed_head;
  job_ctx_t formed_ctx;

  assign formed_ctx = job_ctx_i[pipe_head_q[0].tag];

  always_comb begin
    formed_head = pipe_head_q[0];
    formed_head.sampled = formed_ctx.sampled && pipe_head_q[0].kind == ITEM_NODE;
    formed_head.listed = formed_ctx.sampled && formed_ctx.op == OP_SAMPLE
        && pipe_head_q[0].kind != ITEM_JOB_END;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_head_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[AddrStages-2:0], pipe_push};
      pipe_head_q  <= {pipe_head_q[AddrStages-2:1], formed_head, in_head};
    end
  end

  // the sampler's end of an unsampled job is not taken, and the streamer's
  // beat beside it may be idle, so neither loads these stages then
  job_ctx_t edge_ctx;
  job_ctx_t smp_ctx;
  logic smp_listed;

  assign edge_ctx = job_ctx_i[edge_i.tag];
  assign smp_ctx = job_ctx_i[smp_i.tag];

  // a SAMPLE job reads no rows, so its index words pass through the address
  // stages as a base with a stride of 0 and leave as row_addr
  assign smp_listed = smp_ctx.sampled && smp_ctx.op == OP_SAMPLE;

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
      end else if (take_smp ? smp_fire : edge_fire) begin
        index_q <= take_smp ? smp_i.index[i] : edge_i.index[i];
        if (!take_smp) begin
          base_q   <= edge_ctx.feat_base;
          stride_q <= edge_ctx.feat_stride;
        end else if (smp_listed) begin
          base_q   <= AddrW'(smp_i.index[i]);
          stride_q <= '0;
        end else begin
          base_q   <= smp_ctx.feat_base;
          stride_q <= smp_ctx.feat_stride;
        end
        rows_q <= take_smp ? smp_ctx.feat_rows : edge_ctx.feat_rows;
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

  // a tag keeps its abort until it is freed, so acting on it a cycle late
  // changes no outcome
  logic [NumJobs-1:0] job_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_abort_q <= '0;
    end else begin
      job_abort_q <= job_abort_i;
    end
  end

  // lanes of the head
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

  // list records
  logic list_room;
  logic list_hold;

  abx_gather_issue_list u_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_ctx_i   (job_ctx_i),
      .job_abort_i (job_abort_q),
      .queue_head_i(queue_head),
      .load_i      (queue_pop),
      .room_o      (list_room),
      .list_valid_o(list_valid_o),
      .list_ready_i(list_ready_i),
      .list_o      (list_o)
  );

  assign list_hold = (queue_head.head.listed || queue_head.head.kind == ITEM_JOB_END) && !list_room;

  // line walk and allocation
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
      .queue_hold_i      (list_hold),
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

  // port-1 request is registered. the hold then starts in the first BVALID
  // cycle of the CTRL write, which is still within the port-1 bound.
  logic port1_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port1_enable_q <= FeatPorts == 2;
    end else begin
      port1_enable_q <= port1_enable_i;
    end
  end

  // port and cache queues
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

  // registered events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      events_o.edges <= (pipe_push && in_head.kind == ITEM_NODE) ? in_head.count : 3'd0;
    end
  end

  // checks
  logic unused_src_count;

  assign unused_src_count = ^src_count;

  `ABX_ASSERT_HANDSHAKE(EdgeStable, edge_valid_i, edge_ready_o, edge_i)
  `ABX_ASSERT_KNOWN(EdgeReadyKnown, edge_ready_o)
  `ABX_ASSERT_HANDSHAKE(SmpStable, smp_valid_i, smp_ready_o, smp_i)
  `ABX_ASSERT_KNOWN(SmpReadyKnown, smp_ready_o)
  `ABX_ASSERT_KNOWN(SmpValidKnown, smp_valid_i)
  `ABX_ASSERT_HANDSHAKE(SrcStable, src_valid_i, src_ready_o, src_i)
  `ABX_ASSERT_KNOWN(SrcReadyKnown, src_ready_o)
  `ABX_ASSERT_KNOWN(SrcValidKnown, src_valid_i)
  `ABX_ASSERT_NEVER(BeatsFromBothSources, edge_beat_in && smp_beat_in)
  `ABX_ASSERT_IMPLIES(EdgeBeatOfUnsampledJob, edge_beat_in, !job_ctx_i[edge_i.tag].sampled)
  `ABX_ASSERT_IMPLIES(SmpBeatOfSampledJob, smp_beat_in, job_ctx_i[smp_i.tag].sampled)
  `ABX_ASSERT_IMPLIES(BeatOfHeadJob, (edge_beat_in || smp_beat_in) && src_head_valid,
                      in_beat.tag == src_head.tag && smp_beat_in == src_head.sampled)
  `ABX_ASSERT_IMPLIES(
      SmpLaneZeroEdge,
      smp_beat_in && smp_i.kind == ITEM_NODE && smp_i.count != '0 && smp_i.err == ERR_NONE,
      smp_i.lane_edge[0] == smp_i.edge_num)
  `ABX_ASSERT_IMPLIES(SmpTwoPicks, smp_beat_in && smp_i.kind == ITEM_NODE, smp_i.count <= 3'd2)
  `ABX_ASSERT_IMPLIES(SourceBeforeJobEnd, edge_end_q || smp_end_q, src_head_valid)
  `ABX_ASSERT_IMPLIES(EdgeEndOfHeadJob, edge_end_in && src_head_valid, edge_i.tag == src_head.tag)
  `ABX_ASSERT_IMPLIES(SmpEndOfHeadJob, smp_end_in && src_head_valid, smp_i.tag == src_head.tag)
  `ABX_ASSERT_IMPLIES(HeldEndOfHeadJob, edge_end_q, edge_end_hold_q.tag == src_head.tag)
  `ABX_ASSERT_IMPLIES(HeldSmpEndOfHeadJob, smp_end_q, smp_end_hold_q.tag == src_head.tag)
  `ABX_ASSERT_IMPLIES(OnePush, job_done, !edge_beat_in && !smp_beat_in)
  `ABX_COVER(EndsInOneCycle, job_done && edge_end_in && smp_end_in)
  `ABX_COVER(NamedEndHeld, job_done && use_hold)
  `ABX_ASSERT_IMPLIES(HoldAlone, use_hold && pipe_push, job_done)
  `ABX_COVER(OtherEndHeld, job_done && !use_hold && (edge_end_q || smp_end_q))
  `ABX_ASSERT_NEVER(QueueOverflow, pipe_valid_q[AddrStages-1] && !queue_push_ready)
  `ABX_ASSERT_IMPLIES(NoEntryForListedBeat, queue_pop && queue_head.head.listed, lane_active == '0)
  `ABX_ASSERT_IMPLIES(
      ListedBeatOfSampleJob, queue_pop && queue_head.head.listed,
      job_ctx_i[queue_head.head.tag].sampled && job_ctx_i[queue_head.head.tag].op == OP_SAMPLE)
  `ABX_ASSERT_NEVER(PopWithoutListRoom, queue_pop && list_hold)
  `ABX_COVER(HeldForListRoom, queue_valid && list_hold)

endmodule
