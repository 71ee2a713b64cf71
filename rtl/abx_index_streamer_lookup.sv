`include "abx_assert.svh"

module abx_index_streamer_lookup
  import abx_pkg::*;
  import abx_index_streamer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0] job_abort_i,

    input  logic                 lines_valid_i,
    output logic                 lines_ready_o,
    input  beat_t                lines_beat_i,
    input  lines_t [Streams-1:0] lines_i,

    // stream unit lookups and reads
    output logic   [Streams-1:0]            dm_valid_o,
    output logic   [   RecW-1:0]            dm_rec_o,
    output lines_t [Streams-1:0]            dm_lines_o,
    output logic                            dm_classify_o,
    input  logic   [Streams-1:0]            dm_ready_i,
    input  logic   [Streams-1:0]            dm_arrived_i,
    input  logic   [Streams-1:0]            dm_err_first_i,
    input  logic   [Streams-1:0]            dm_err_second_i,
    output logic                            dm_read_o,
    output logic                            dm_close_o,
    output logic   [Streams-1:0]            dm_advance_o,
    input  logic   [Streams-1:0]            dm_settled_i,
    input  logic   [Streams-1:0][LineW-1:0] rd_data_i,

    // run-ahead consumption
    output logic       busy_o,
    output logic [2:0] edges_o,
    output logic       index_stall_o,

    output logic       edge_valid_o,
    input  logic       edge_ready_i,
    output edge_beat_t edge_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // stage c: demand lookup
  logic c_valid_q;
  beat_t c_beat_q;
  lines_t [Streams-1:0] c_lines_q;
  logic c_classified_q;
  logic c_ready;
  logic c_aborted;
  logic [Streams-1:0] need;
  logic end_wait;
  logic classify;
  logic [Streams-1:0] stream_ok;
  logic all_ok;
  logic [OutCountW-1:0] out_count;
  logic d_valid_q;
  logic out_room;
  logic [EdgesPerBeat-1:0] lane_err;
  logic [EdgesPerBeat-1:0][Streams-1:0] lane_stream_err;
  logic [2:0] fail_lane;
  logic split;
  logic [Streams-1:0] split_cross;
  logic c_fire;
  logic c_close;
  logic data_wait;
  logic index_stall;
  beat_t fire_beat;

  assign c_aborted = job_abort_i[c_beat_q.tag];
  assign need[StreamIndex] = c_valid_q && c_beat_q.stream && c_beat_q.count != '0 && !c_aborted;
  assign need[StreamWeight] = need[StreamIndex] && c_beat_q.weighted;
  assign classify = need[StreamIndex] && !c_classified_q && dm_ready_i[StreamIndex]
      && (!need[StreamWeight] || dm_ready_i[StreamWeight]);

  for (genvar s = 0; s < Streams; s++) begin : g_ok
    assign stream_ok[s] = !need[s]
        || (dm_ready_i[s] && (c_classified_q || classify) && dm_arrived_i[s]);
  end

  assign all_ok   = &stream_ok;
  assign out_room = 32'(out_count) + 32'(d_valid_q) < 32'(OutDepth);

  // failing edge leads a beat
  always_comb begin
    lane_err = '0;
    lane_stream_err = '0;
    for (int i = 0; i < EdgesPerBeat; i++) begin
      for (int s = 0; s < Streams; s++) begin
        if (need[s] && 3'(i) < c_beat_q.count) begin
          if (5'(c_lines_q[s].word) + 5'(i) >= 5'(WordsPerLine)) begin
            lane_stream_err[i][s] = dm_err_second_i[s];
          end else begin
            lane_stream_err[i][s] = dm_err_first_i[s];
          end
        end
      end
      lane_err[i] = |lane_stream_err[i];
    end
    fail_lane = 3'(EdgesPerBeat);
    for (int i = EdgesPerBeat - 1; i >= 0; i--) begin
      if (lane_err[i]) begin
        fail_lane = 3'(i);
      end
    end
  end

  assign split = fail_lane != '0 && fail_lane < c_beat_q.count;

  for (genvar s = 0; s < Streams; s++) begin : g_cross
    assign split_cross[s] = 5'(c_lines_q[s].word) + 5'(fail_lane) >= 5'(WordsPerLine);
  end

  // a job end leaves only once every line its streams requested has returned
  assign end_wait = c_valid_q && c_beat_q.stream && c_beat_q.kind == ITEM_JOB_END
      && !(&dm_settled_i);
  assign c_fire = c_valid_q && all_ok && out_room && !end_wait;
  assign c_ready = !c_valid_q || (c_fire && !split);
  assign c_close = c_fire && c_beat_q.stream && c_beat_q.kind == ITEM_JOB_END;
  assign data_wait = c_valid_q && out_room && !all_ok;
  assign index_stall = data_wait && edge_ready_i && !edge_valid_o;

  logic [28:0] c_edge_upper;
  logic [28:0] c_pos_upper;
  logic [28:0] c_next_pos_upper;

  assign c_edge_upper = upper_up(c_beat_q.edge_num[31:3]);
  assign c_pos_upper = upper_up(c_beat_q.pos[31:3]);
  assign c_next_pos_upper = upper_up(c_beat_q.next_pos[31:3]);

  // split point cut
  always_comb begin
    fire_beat = c_beat_q;
    if (split) begin
      fire_beat.count = fail_lane;
      fire_beat.last  = fail_lane == c_beat_q.split;
      if (fail_lane < c_beat_q.split) begin
        fire_beat.split = fail_lane;
      end
    end else if (lane_err[0]) begin
      fire_beat.err = lane_stream_err[0][StreamIndex] ? ERR_INDEX_READ : ERR_WEIGHT_READ;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_beat_q <= '0;
      c_lines_q <= '0;
      c_classified_q <= 1'b0;
    end else if (c_ready) begin
      c_valid_q <= lines_valid_i;
      c_classified_q <= 1'b0;
      if (lines_valid_i) begin
        c_beat_q  <= lines_beat_i;
        c_lines_q <= lines_i;
      end
    end else begin
      if (classify) begin
        c_classified_q <= 1'b1;
      end
      if (c_fire && split) begin
        c_beat_q.edge_num <= step_up(c_beat_q.edge_num, c_edge_upper, fail_lane);
        c_beat_q.count <= c_beat_q.count - fail_lane;
        if (fail_lane < c_beat_q.split) begin
          c_beat_q.pos   <= step_up(c_beat_q.pos, c_pos_upper, fail_lane);
          c_beat_q.split <= c_beat_q.split - fail_lane;
          c_beat_q.first <= 1'b0;
        end else begin
          c_beat_q.slot <= c_beat_q.next_slot;
          c_beat_q.pos <= step_up(c_beat_q.next_pos, c_next_pos_upper, fail_lane - c_beat_q.split);
          c_beat_q.next_slot <= '0;
          c_beat_q.next_pos <= '0;
          c_beat_q.split <= c_beat_q.count - fail_lane;
          c_beat_q.first <= fail_lane == c_beat_q.split;
        end
        for (int s = 0; s < Streams; s++) begin
          if (split_cross[s]) begin
            c_lines_q[s].first_line <= c_lines_q[s].last_line;
            c_lines_q[s].straddle   <= 1'b0;
          end
          c_lines_q[s].word <= c_lines_q[s].word + 4'(fail_lane);
        end
      end
    end
  end

  // stage d: edge lanes
  beat_t d_beat_q;
  logic [Streams-1:0][3:0] d_word_q;
  logic [Streams-1:0] d_read_q;
  edge_beat_t out_push;
  logic out_push_ready;
  logic [Streams-1:0][LineW-1:0] window;
  logic [Streams-1:0][EdgesPerBeat-1:0][31:0] lanes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_beat_q  <= '0;
      d_word_q  <= '0;
      d_read_q  <= '0;
    end else begin
      // unqualified field load
      d_valid_q <= c_fire;
      d_beat_q  <= fire_beat;
      d_read_q  <= need;
      for (int s = 0; s < Streams; s++) begin
        d_word_q[s] <= c_lines_q[s].word;
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_window
    assign window[s] = d_word_q[s][3] ? {rd_data_i[s][LineW/2-1:0], rd_data_i[s][LineW-1:LineW/2]}
        : rd_data_i[s];

    for (genvar i = 0; i < EdgesPerBeat; i++) begin : g_lane
      logic [3:0] word;

      assign word = 4'(d_word_q[s][2:0]) + 4'(i);
      assign lanes[s][i] = (d_read_q[s] && 3'(i) < d_beat_q.count) ? window[s][32*word+:32] : '0;
    end
  end

  always_comb begin
    out_push.kind = d_beat_q.kind;
    out_push.tag = d_beat_q.tag;
    out_push.slot = d_beat_q.slot;
    out_push.pos = d_beat_q.pos;
    out_push.next_slot = d_beat_q.next_slot;
    out_push.next_pos = d_beat_q.next_pos;
    out_push.split = d_beat_q.split;
    out_push.edge_num = d_beat_q.edge_num;
    out_push.lane_edge = '0;
    out_push.count = d_beat_q.count;
    out_push.run = '0;
    out_push.index = lanes[StreamIndex];
    out_push.weight = lanes[StreamWeight];
    out_push.first = d_beat_q.kind != ITEM_NODE || d_beat_q.first;
    out_push.last = d_beat_q.kind != ITEM_NODE || d_beat_q.last;
    out_push.err = d_beat_q.err;
  end

  logic unused_beat;

  assign unused_beat = ^{d_beat_q.rec, d_beat_q.stream, d_beat_q.weighted};

  abx_fifo #(
      .Width($bits(edge_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(d_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_push),
      .pop_valid_o (edge_valid_o),
      .pop_ready_i (edge_ready_i),
      .pop_data_o  (edge_o),
      .count_o     (out_count)
  );

  // stream unit ports
  assign lines_ready_o = c_ready;
  assign dm_valid_o = need;
  assign dm_rec_o = c_beat_q.rec;
  assign dm_lines_o = c_lines_q;
  assign dm_classify_o = classify;
  assign dm_read_o = c_fire;
  assign dm_close_o = c_close;

  for (genvar s = 0; s < Streams; s++) begin : g_advance
    assign dm_advance_o[s] = c_fire && split && split_cross[s];
  end

  assign busy_o = c_valid_q && !data_wait;
  assign edges_o = c_fire ? fire_beat.count : 3'd0;
  assign index_stall_o = index_stall;

  `ABX_ASSERT_HANDSHAKE(EdgeStable, edge_valid_o, edge_ready_i, edge_o)
  `ABX_ASSERT_NEVER(OutOverflow, d_valid_q && !out_push_ready)
  `ABX_ASSERT_IMPLIES(SplitWithinCount, edge_valid_o, edge_o.split <= edge_o.count)
  `ABX_ASSERT_IMPLIES(SplitOnlyOnNodes, edge_valid_o && edge_o.split != edge_o.count,
                      edge_o.kind == ITEM_NODE && edge_o.split != '0)
  `ABX_ASSERT_KNOWN(EdgeValidKnown, edge_valid_o)
  `ABX_ASSERT_IMPLIES(EdgeKnown, edge_valid_o, !$isunknown(edge_o))

endmodule
