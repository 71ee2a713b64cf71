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

    // free choice of the tracked pick
    input logic pick_i,
    input logic pick_lane_i
);

  localparam int unsigned CountW = 8;

  typedef logic [CountW-1:0] count_t;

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
      .job_abort_i   ('0),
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

  // picks in and out, and the tracked pick
  count_t picks_in;
  count_t picks_out;
  count_t inflight_q;
  logic picked_q;
  logic left_q;
  count_t ahead_q;
  edge_idx_t track_edge_q;
  logic [31:0] track_pos_q;
  job_tag_t track_tag_q;
  slot_t track_slot_q;
  logic pick_take;
  logic pop;

  assign picks_in = pair_valid && pair_ready && pair.kind == ITEM_NODE ? count_t'(pair.count) : '0;
  assign pop = edge_valid && edge_ready_i;
  assign picks_out = pop && edge_beat.kind == ITEM_NODE ? count_t'(edge_beat.count) : '0;
  assign pick_take = rst_ni && !picked_q && pick_i && count_t'(pick_lane_i) < picks_in;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pair_hold_q <= 1'b0;
      outstanding_q <= '0;
      got_q <= '0;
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

      inflight_q <= inflight_q + picks_in - picks_out;
      if (pick_take) begin
        picked_q <= 1'b1;
        ahead_q <= inflight_q - picks_out + count_t'(pick_lane_i);
        track_edge_q <= pair.edge_base + pair.offset[pick_lane_i];
        track_pos_q <= 32'(pair.index) + 32'(pick_lane_i);
        track_tag_q <= pair.tag;
        track_slot_q <= pair.slot;
      end
      if (picked_q && !left_q && picks_out != '0) begin
        if (ahead_q < picks_out) begin
          left_q <= 1'b1;
        end else begin
          ahead_q <= ahead_q - picks_out;
        end
      end
    end
  end

  // proof obligations: no pick leaves that did not enter, and the tracked
  // pick leaves in the lane that its order gives it, with its own edge,
  // position, job and slot
  always_comb begin
    if (rst_ni) begin
      assert (picks_out <= inflight_q);
      if (pop && edge_beat.kind == ITEM_NODE) begin
        assert (edge_beat.count <= 3'd2);
      end
      if (picked_q && !left_q && picks_out != '0 && ahead_q < picks_out) begin
        assert (edge_beat.lane_edge[ahead_q[0]] == track_edge_q);
        assert (edge_beat.pos + 32'(ahead_q) == track_pos_q);
        assert (edge_beat.tag == track_tag_q);
        assert (edge_beat.slot == track_slot_q);
      end
    end
  end

endmodule
