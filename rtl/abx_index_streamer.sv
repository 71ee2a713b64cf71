`include "abx_assert.svh"

module abx_index_streamer
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic         so_valid_i,
    output logic         so_ready_o,
    input  stream_open_t so_i,

    input  logic       item_valid_i,
    output logic       item_ready_o,
    input  slot_item_t item_i,

    output logic      ix_req_valid_o,
    input  logic      ix_req_ready_i,
    output desc_req_t ix_req_o,
    input  logic      ix_rsp_valid_i,
    output logic      wt_req_valid_o,
    input  logic      wt_req_ready_i,
    output desc_req_t wt_req_o,
    input  logic      wt_rsp_valid_i,
    input  desc_rsp_t rsp_i,

    output logic       edge_valid_o,
    input  logic       edge_ready_i,
    output edge_beat_t edge_o,

    output events_t events_o
);

  localparam int unsigned Recs = NumJobs;
  localparam int unsigned RecW = $clog2(Recs);
  localparam int unsigned PosW = $clog2(IndexLines);
  localparam int unsigned LineNumW = 30;
  localparam int unsigned Streams = 2;
  localparam int unsigned StreamIndex = 0;
  localparam int unsigned StreamWeight = 1;
  localparam int unsigned WordsPerLine = LineBytes / 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    slot_t next_slot;
    logic [31:0] next_pos;
    logic [2:0] split;
    edge_idx_t edge_num;
    logic [2:0] count;
    logic first;
    logic last;
    err_e err;
    logic [RecW-1:0] rec;
    logic stream;
    logic weighted;
  } beat_t;

  typedef struct packed {
    logic [3:0] word;
    logic [LineNumW-1:0] first_line;
    logic [LineNumW-1:0] last_line;
    logic straddle;
    logic enter;
    logic [LineNumW-1:0] target;
  } lines_t;

  logic [PosW-1:0] distance;

  // stream records, in job order
  logic [Recs-1:0] rec_valid_q;
  logic [Recs-1:0][Streams-1:0] rec_busy_q;
  job_tag_t [Recs-1:0] rec_tag_q;
  edge_idx_t [Recs-1:0] rec_edge_first_q;
  logic [Recs-1:0][Streams-1:0][3:0] rec_word_q;
  logic [Recs-1:0] rec_weighted_q;
  logic [Recs-1:0][2:0] rec_cut_q;
  logic [Recs-1:0] rec_lap_q;
  logic [RecW-1:0] rec_wr_ptr_q;
  logic rec_wr_lap_q;
  logic [Streams-1:0][Recs-1:0] rec_pop;

  logic so_fire;
  addr_t so_col_base;
  addr_t so_weight_base;
  logic so_weighted;

  assign so_ready_o = !rec_valid_q[rec_wr_ptr_q];
  assign so_fire = so_valid_i && so_ready_o;
  assign so_col_base = job_ctx_i[so_i.tag].col_base;
  assign so_weight_base = job_ctx_i[so_i.tag].weight_base;
  assign so_weighted = job_ctx_i[so_i.tag].op == OP_WSUM;

  // edges of the first beat of a stream, which ends at the first line end of
  // either stream, and at most a beat
  logic [Streams-1:0][3:0] so_word;
  logic [Streams-1:0][4:0] so_room;
  logic [2:0] so_cut;

  assign so_word[StreamIndex] = so_col_base[5:2] + so_i.edge_first[3:0];
  assign so_word[StreamWeight] = so_weight_base[5:2] + so_i.edge_first[3:0];

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      so_room[s] = 5'(WordsPerLine) - 5'(so_word[s]);
    end
    so_cut = 3'(EdgesPerBeat);
    if (so_room[StreamIndex] < 5'(so_cut)) begin
      so_cut = 3'(so_room[StreamIndex]);
    end
    if (so_weighted && so_room[StreamWeight] < 5'(so_cut)) begin
      so_cut = 3'(so_room[StreamWeight]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_busy_q <= '0;
      rec_tag_q <= '0;
      rec_edge_first_q <= '0;
      rec_word_q <= '0;
      rec_weighted_q <= '0;
      rec_cut_q <= '0;
      rec_lap_q <= '0;
      rec_wr_ptr_q <= '0;
      rec_wr_lap_q <= 1'b0;
    end else begin
      for (int r = 0; r < Recs; r++) begin
        for (int s = 0; s < Streams; s++) begin
          if (rec_pop[s][r]) begin
            rec_busy_q[r][s] <= 1'b0;
          end
        end
        if (rec_valid_q[r] && rec_busy_q[r] == '0) begin
          rec_valid_q[r] <= 1'b0;
        end
      end
      if (so_fire) begin
        rec_valid_q[rec_wr_ptr_q] <= 1'b1;
        rec_busy_q[rec_wr_ptr_q] <= '1;
        rec_tag_q[rec_wr_ptr_q] <= so_i.tag;
        rec_edge_first_q[rec_wr_ptr_q] <= so_i.edge_first;
        rec_word_q[rec_wr_ptr_q] <= so_word;
        rec_weighted_q[rec_wr_ptr_q] <= so_weighted;
        rec_cut_q[rec_wr_ptr_q] <= so_cut;
        rec_lap_q[rec_wr_ptr_q] <= rec_wr_lap_q;
        {rec_wr_lap_q, rec_wr_ptr_q} <= {rec_wr_lap_q, rec_wr_ptr_q} + (RecW + 1)'(1);
      end
    end
  end

  // beat generator
  logic bg_valid_q;
  item_kind_e bg_kind_q;
  job_tag_t bg_tag_q;
  slot_t bg_slot_q;
  err_e bg_err_q;
  edge_idx_t bg_edge_q;
  logic [16:0] bg_end_low_q;
  logic [1:0][15:0] bg_end_high_q;
  edge_idx_t bg_end;
  logic [31:0] bg_pos_q;
  logic [31:0] bg_left_q;
  logic bg_first_q;
  logic [RecW-1:0] bg_rec_q;
  logic bg_rec_lap_q;
  logic bg_stream_q;
  logic [RecW-1:0] bg_ptr_q;
  logic bg_lap_q;
  logic bg_fresh_q;
  logic bg_wait_q;

  logic item_match;
  logic item_ok;
  logic item_load;
  logic wait_match;
  logic bg_held;
  logic bg_stream;
  logic src_valid;
  item_kind_e src_kind;
  job_tag_t src_tag;
  slot_t src_slot;
  err_e src_err;
  edge_idx_t src_edge;
  logic [31:0] src_pos;
  logic [31:0] src_left;
  logic src_first;
  logic [RecW-1:0] src_rec;
  logic src_stream;
  logic bg_emit;
  logic bg_done;
  logic [4:0] bg_limit;
  logic [2:0] bg_count;
  logic bg_join;
  logic [2:0] bg_take;
  logic bg_join_done;
  logic [2:0] load_skip;
  logic load_whole;
  beat_t bg_beat;
  logic a_ready;

  // counts of at most 7 are added to the low three bits late and pick one of
  // two upper parts made ahead, so that no carry chain follows the beat count
  function automatic logic [31:0] step_up(input logic [31:0] value, input logic [28:0] upper_next,
                                          input logic [2:0] step);
    logic [3:0] low;
    low = {1'b0, value[2:0]} + {1'b0, step};
    return {low[3] ? upper_next : value[31:3], low[2:0]};
  endfunction

  function automatic logic [31:0] step_down(input logic [31:0] value,
                                            input logic [28:0] upper_prev, input logic [2:0] step);
    logic [3:0] low;
    low = {1'b0, value[2:0]} - {1'b0, step};
    return {low[3] ? upper_prev : value[31:3], low[2:0]};
  endfunction

  // the upper parts are stepped by plain gates and not by an adder, so that
  // synthesis does not share one adder behind the late load select. the carry
  // into each bit is a prefix AND of five levels, since a written chain stays
  // 29 gates deep.
  function automatic logic [28:0] ones_below(input logic [28:0] value);
    logic [28:0] prefix;
    prefix = value;
    for (int span = 1; span < 29; span *= 2) begin
      prefix = prefix & ((prefix << span) | ((29'(1) << span) - 29'(1)));
    end
    return {prefix[27:0], 1'b1};
  endfunction

  function automatic logic [28:0] upper_up(input logic [28:0] value);
    return value ^ ones_below(value);
  endfunction

  function automatic logic [28:0] upper_down(input logic [28:0] value);
    return value ^ ones_below(~value);
  endfunction

  logic [28:0] bg_edge_upper;
  logic [28:0] bg_pos_upper;
  logic [28:0] bg_left_upper;
  logic [28:0] item_edge_upper;
  logic [28:0] item_pos_upper;
  logic [28:0] item_left_upper;

  assign bg_edge_upper = upper_up(bg_edge_q[31:3]);
  assign bg_pos_upper = upper_up(bg_pos_q[31:3]);
  assign bg_left_upper = upper_down(bg_left_q[31:3]);
  assign item_edge_upper = upper_up(item_i.edge_base[31:3]);
  assign item_pos_upper = upper_up(item_i.seg_pos[31:3]);
  assign item_left_upper = upper_down(item_i.seg_edges[31:3]);

  // a node or job end whose stream record is not open yet is taken into the
  // generator and held there, so that the item ready depends on flops alone.
  // the record is found by job order and a lap bit, not by tag, because a slot
  // can still hold the record of the job four places back, which may have had
  // the same tag.
  assign item_match = rec_valid_q[bg_ptr_q] && rec_lap_q[bg_ptr_q] == bg_lap_q;
  assign item_ok = item_i.kind == ITEM_ZERO || item_match;
  assign wait_match = rec_valid_q[bg_rec_q] && rec_lap_q[bg_rec_q] == bg_rec_lap_q;
  assign bg_held = bg_wait_q && !wait_match;
  assign bg_stream = bg_stream_q || bg_wait_q;

  // an item that finds the generator empty is beaten out in the cycle it arrives
  assign src_valid = bg_valid_q ? !bg_held : item_valid_i && item_ok;
  assign src_kind = bg_valid_q ? bg_kind_q : item_i.kind;
  assign src_tag = bg_valid_q ? bg_tag_q : item_i.tag;
  assign src_slot = bg_valid_q ? bg_slot_q : item_i.slot;
  assign src_err = bg_valid_q ? bg_err_q : item_i.err;
  assign src_edge = bg_valid_q ? bg_edge_q : item_i.edge_base;
  assign src_pos = bg_valid_q ? bg_pos_q : item_i.seg_pos;
  assign src_left = bg_valid_q ? bg_left_q : item_i.seg_edges;
  assign src_first = bg_valid_q ? bg_first_q : 1'b1;
  assign src_rec = bg_valid_q ? bg_rec_q : bg_ptr_q;
  assign src_stream = bg_valid_q ? bg_stream : item_match;

  // the first beat of a stream ends at its first line end, so that a beat
  // never enters two new lines of one stream
  always_comb begin
    bg_limit = (bg_fresh_q && src_stream) ? 5'(rec_cut_q[src_rec]) : 5'(EdgesPerBeat);
    if (src_kind != ITEM_NODE) begin
      bg_count = '0;
    end else if (src_left[31:3] == '0 && src_left[2:0] < 3'(bg_limit)) begin
      bg_count = 3'(src_left);
    end else begin
      bg_count = 3'(bg_limit);
    end
  end

  assign bg_done = src_kind != ITEM_NODE || (src_left[31:3] == '0 && src_left[2:0] <= bg_count);
  assign bg_emit = src_valid && a_ready;

  // the item's end edge is kept as two halves, the upper one formed for both
  // carries, so that no 32-bit add follows the item port
  assign bg_end = {bg_end_high_q[bg_end_low_q[16]], bg_end_low_q[15:0]};

  // the next node of the same job fills the lanes the current one leaves free
  assign bg_join = bg_valid_q && bg_kind_q == ITEM_NODE && bg_stream && bg_err_q == ERR_NONE
      && bg_count < 3'(bg_limit) && item_valid_i && item_i.kind == ITEM_NODE && item_match
      && item_i.err == ERR_NONE && item_i.edge_base == bg_end;

  always_comb begin
    bg_take = 3'(bg_limit) - bg_count;
    if (item_i.seg_edges[31:3] == '0 && item_i.seg_edges[2:0] < bg_take) begin
      bg_take = 3'(item_i.seg_edges);
    end
    if (!bg_join) begin
      bg_take = '0;
    end
  end

  assign bg_join_done = bg_join && item_i.seg_edges[31:3] == '0 && item_i.seg_edges[2:0] == bg_take;
  assign item_ready_o = !bg_valid_q || (bg_emit && bg_done);
  assign item_load = item_valid_i && item_ready_o;

  // edges of the loaded item already sent, by a join or by the empty-generator
  // path; an item not sent on arrival is loaded whole, picked behind the step
  // adders so that the record check stays off them
  assign load_skip  = bg_valid_q ? bg_take : bg_count;
  assign load_whole = !bg_valid_q && !bg_emit;

  always_comb begin
    bg_beat.kind = src_kind;
    bg_beat.tag = src_tag;
    bg_beat.slot = src_slot;
    bg_beat.pos = src_pos;
    bg_beat.next_slot = bg_join ? item_i.slot : '0;
    bg_beat.next_pos = bg_join ? item_i.seg_pos : '0;
    bg_beat.split = bg_count;
    bg_beat.edge_num = src_edge;
    bg_beat.count = bg_count + bg_take;
    bg_beat.first = src_first;
    bg_beat.last = bg_join ? bg_join_done : bg_done;
    bg_beat.err = src_err;
    bg_beat.rec = src_rec;
    bg_beat.stream = src_stream;
    bg_beat.weighted = src_stream && rec_weighted_q[src_rec];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_valid_q <= 1'b0;
      bg_kind_q <= ITEM_NODE;
      bg_tag_q <= '0;
      bg_slot_q <= '0;
      bg_err_q <= ERR_NONE;
      bg_edge_q <= '0;
      bg_end_low_q <= '0;
      bg_end_high_q <= '0;
      bg_pos_q <= '0;
      bg_left_q <= '0;
      bg_first_q <= 1'b0;
      bg_rec_q <= '0;
      bg_rec_lap_q <= 1'b0;
      bg_stream_q <= 1'b0;
      bg_ptr_q <= '0;
      bg_lap_q <= 1'b0;
      bg_fresh_q <= 1'b1;
      bg_wait_q <= 1'b0;
    end else begin
      if (bg_emit) begin
        bg_edge_q <= step_up(bg_edge_q, bg_edge_upper, bg_count);
        bg_pos_q <= step_up(bg_pos_q, bg_pos_upper, bg_count);
        bg_left_q <= step_down(bg_left_q, bg_left_upper, bg_count);
        bg_first_q <= 1'b0;
        bg_stream_q <= src_stream;
        bg_wait_q <= 1'b0;
        if (src_kind == ITEM_NODE && src_stream) begin
          bg_fresh_q <= 1'b0;
        end
        if (bg_done) begin
          bg_valid_q <= 1'b0;
        end
      end
      if (item_load) begin
        bg_valid_q <= !(bg_join ? bg_join_done : !bg_valid_q && bg_emit && bg_done);
        bg_kind_q <= item_i.kind;
        bg_tag_q <= item_i.tag;
        bg_slot_q <= item_i.slot;
        bg_err_q <= item_i.err;
        bg_edge_q <= load_whole ? item_i.edge_base
            : step_up(item_i.edge_base, item_edge_upper, load_skip);
        bg_end_low_q <= 17'(item_i.edge_base[15:0]) + 17'(item_i.seg_edges[15:0]);
        bg_end_high_q[0] <= item_i.edge_base[31:16] + item_i.seg_edges[31:16];
        bg_end_high_q[1] <= item_i.edge_base[31:16] + item_i.seg_edges[31:16] + 16'd1;
        bg_pos_q <= load_whole ? item_i.seg_pos : step_up(item_i.seg_pos, item_pos_upper, load_skip);
        bg_left_q <= load_whole ? item_i.seg_edges
            : step_down(item_i.seg_edges, item_left_upper, load_skip);
        bg_first_q <= load_whole || load_skip == '0;
        bg_rec_q <= bg_ptr_q;
        bg_rec_lap_q <= bg_lap_q;
        bg_stream_q <= item_match;
        bg_wait_q <= !item_ok;
        if (item_i.kind == ITEM_JOB_END) begin
          {bg_lap_q, bg_ptr_q} <= {bg_lap_q, bg_ptr_q} + (RecW + 1)'(1);
          bg_fresh_q <= 1'b1;
        end
      end
    end
  end

  // stage a: word offsets within each stream
  logic a_valid_q;
  beat_t a_beat_q;
  edge_idx_t a_edge_first_q;
  logic [Streams-1:0][3:0] a_word_q;
  logic b_ready;
  logic [Streams-1:0][32:0] a_offset;

  assign a_ready = !a_valid_q || b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_beat_q <= '0;
      a_edge_first_q <= '0;
      a_word_q <= '0;
    end else if (a_ready) begin
      a_valid_q <= bg_emit;
      if (bg_emit) begin
        a_beat_q <= bg_beat;
        a_edge_first_q <= rec_edge_first_q[src_rec];
        a_word_q <= rec_word_q[src_rec];
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_offset
    assign a_offset[s] = {1'b0, a_beat_q.edge_num - a_edge_first_q} + 33'(a_word_q[s]);
  end

  // stage b: lines touched and line entry
  logic b_valid_q;
  beat_t b_beat_q;
  logic [Streams-1:0][32:0] b_offset_q;
  logic b_spare_valid_q;
  beat_t b_spare_beat_q;
  logic [Streams-1:0][32:0] b_spare_offset_q;
  logic b_take;
  logic b_free;
  logic c_ready;
  lines_t [Streams-1:0] b_lines;
  logic [Streams-1:0] prev_valid_q;
  logic [Streams-1:0][LineNumW-1:0] prev_line_q;

  // a spare entry takes the beat from stage a while stage c stalls, so that
  // the ready into stage a and the generator is a flop and not the lookup
  assign b_ready = !b_spare_valid_q;
  assign b_take  = a_valid_q && b_ready;
  assign b_free  = !b_valid_q || c_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_beat_q <= '0;
      b_offset_q <= '0;
      b_spare_valid_q <= 1'b0;
      b_spare_beat_q <= '0;
      b_spare_offset_q <= '0;
    end else if (b_free) begin
      if (b_spare_valid_q) begin
        b_valid_q <= 1'b1;
        b_beat_q <= b_spare_beat_q;
        b_offset_q <= b_spare_offset_q;
        b_spare_valid_q <= 1'b0;
      end else begin
        b_valid_q <= b_take;
        if (b_take) begin
          b_beat_q   <= a_beat_q;
          b_offset_q <= a_offset;
        end
      end
    end else if (b_take) begin
      b_spare_valid_q <= 1'b1;
      b_spare_beat_q <= a_beat_q;
      b_spare_offset_q <= a_offset;
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_lines
    logic [4:0] span;

    assign span = {1'b0, b_offset_q[s][3:0]} + 5'(b_beat_q.count);
    assign b_lines[s].word = b_offset_q[s][3:0];
    assign b_lines[s].first_line = LineNumW'(b_offset_q[s][32:4]);
    assign b_lines[s].straddle = span > 5'(WordsPerLine);
    assign b_lines[s].last_line = b_lines[s].first_line + LineNumW'(b_lines[s].straddle);
    assign b_lines[s].enter = !prev_valid_q[s] || b_lines[s].last_line != prev_line_q[s];
    assign b_lines[s].target = b_lines[s].last_line + LineNumW'(distance);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= '0;
      prev_line_q  <= '0;
    end else if (b_valid_q && c_ready && b_beat_q.stream) begin
      if (b_beat_q.kind == ITEM_JOB_END) begin
        prev_valid_q <= '0;
      end else if (b_beat_q.count != '0) begin
        for (int s = 0; s < Streams; s++) begin
          prev_valid_q[s] <= 1'b1;
          prev_line_q[s]  <= b_lines[s].last_line;
        end
      end
    end
  end

  // stage c: demand lookup, wait for the lines, read
  logic c_valid_q;
  beat_t c_beat_q;
  lines_t [Streams-1:0] c_lines_q;
  logic c_classified_q;
  logic c_aborted;
  logic [Streams-1:0] need;
  logic [Streams-1:0] unit_ready;
  logic [Streams-1:0] unit_arrived;
  logic [Streams-1:0] unit_err_first;
  logic [Streams-1:0] unit_err_second;
  logic [Streams-1:0] unit_settled;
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
  assign classify = need[StreamIndex] && !c_classified_q && unit_ready[StreamIndex]
      && (!need[StreamWeight] || unit_ready[StreamWeight]);

  for (genvar s = 0; s < Streams; s++) begin : g_ok
    assign stream_ok[s] = !need[s]
        || (unit_ready[s] && (c_classified_q || classify) && unit_arrived[s]);
  end

  assign all_ok   = &stream_ok;
  assign out_room = 32'(out_count) + 32'(d_valid_q) < 32'(OutDepth);

  // lane errors, so that the failing edge leads its own beat
  always_comb begin
    lane_err = '0;
    lane_stream_err = '0;
    for (int i = 0; i < EdgesPerBeat; i++) begin
      for (int s = 0; s < Streams; s++) begin
        if (need[s] && 3'(i) < c_beat_q.count) begin
          if (5'(c_lines_q[s].word) + 5'(i) >= 5'(WordsPerLine)) begin
            lane_stream_err[i][s] = unit_err_second[s];
          end else begin
            lane_stream_err[i][s] = unit_err_first[s];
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
      && !(&unit_settled);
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

  // a beat cut at the split point ends its first slot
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
      c_valid_q <= b_valid_q;
      c_classified_q <= 1'b0;
      if (b_valid_q) begin
        c_beat_q  <= b_beat_q;
        c_lines_q <= b_lines;
      end
    end else begin
      if (classify) begin
        c_classified_q <= 1'b1;
      end
      if (c_fire && split) begin
        c_beat_q.edge_num <= step_up(c_beat_q.edge_num, c_edge_upper, fail_lane);
        c_beat_q.count <= c_beat_q.count - fail_lane;
        if (fail_lane < c_beat_q.split) begin
          c_beat_q.pos <= step_up(c_beat_q.pos, c_pos_upper, fail_lane);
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

  // stream units
  logic [Streams-1:0] req_valid;
  logic [Streams-1:0] req_ready;
  desc_req_t [Streams-1:0] req;
  logic [Streams-1:0] rsp_valid;
  logic [Streams-1:0][LineW-1:0] rd_data;
  logic [Streams-1:0] probe_alloc;
  logic [Streams-1:0][PosW-1:0] probe_alloc_pos;
  logic [Streams-1:0] probe_arrive;
  logic [Streams-1:0][PosW-1:0] probe_arrive_pos;
  logic [Streams-1:0] ev_n;
  logic [Streams-1:0] ev_p;
  logic [Streams-1:0] ev_a;
  logic [Streams-1:0] ev_alpha;
  logic [Streams-1:0] ev_b;
  logic [Streams-1:0] ev_beta;
  logic [Streams-1:0] ev_d;
  logic [Streams-1:0] ev_delta;
  logic [Streams-1:0] ev_md;
  logic [Streams-1:0] ev_mf;
  logic [Streams-1:0] ev_mp;
  logic [Streams-1:0] ev_m;

  assign rsp_valid[StreamIndex] = ix_rsp_valid_i;
  assign rsp_valid[StreamWeight] = wt_rsp_valid_i;
  assign ix_req_valid_o = req_valid[StreamIndex];
  assign ix_req_o = req[StreamIndex];
  assign req_ready[StreamIndex] = ix_req_ready_i;
  assign wt_req_valid_o = req_valid[StreamWeight];
  assign wt_req_o = req[StreamWeight];
  assign req_ready[StreamWeight] = wt_req_ready_i;

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    abx_index_streamer_stream #(
        .Recs(Recs)
    ) u_stream (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .open_valid_i     (so_fire),
        .open_rec_i       (rec_wr_ptr_q),
        .open_tag_i       (so_i.tag),
        .open_used_i      (s == StreamIndex || so_weighted),
        .open_base_i      ((s == StreamIndex) ? so_col_base : so_weight_base),
        .open_edge_first_i(so_i.edge_first),
        .open_edge_end_i  (so_i.edge_end),
        .rec_pop_o        (rec_pop[s]),
        .job_abort_i      (job_abort_i),
        .distance_i       (distance),
        .ld_valid_i       (b_valid_q && c_ready),
        .ld_rec_i         (b_beat_q.rec),
        .ld_first_line_i  (b_lines[s].first_line),
        .ld_last_line_i   (b_lines[s].last_line),
        .ld_target_i      (b_lines[s].target),
        .dm_valid_i       (need[s]),
        .dm_rec_i         (c_beat_q.rec),
        .dm_first_line_i  (c_lines_q[s].first_line),
        .dm_last_line_i   (c_lines_q[s].last_line),
        .dm_cross_i       (c_lines_q[s].straddle),
        .dm_enter_i       (c_lines_q[s].enter),
        .dm_target_i      (c_lines_q[s].target),
        .dm_classify_i    (classify),
        .dm_ready_o       (unit_ready[s]),
        .dm_arrived_o     (unit_arrived[s]),
        .dm_err_first_o   (unit_err_first[s]),
        .dm_err_second_o  (unit_err_second[s]),
        .dm_read_i        (c_fire),
        .dm_half_i        (c_lines_q[s].word[3]),
        .dm_close_i       (c_close),
        .dm_advance_i     (c_fire && split && split_cross[s]),
        .dm_settled_o     (unit_settled[s]),
        .rd_data_o        (rd_data[s]),
        .req_valid_o      (req_valid[s]),
        .req_ready_i      (req_ready[s]),
        .req_o            (req[s]),
        .rsp_valid_i      (rsp_valid[s]),
        .rsp_i            (rsp_i),
        .alloc_o          (probe_alloc[s]),
        .alloc_pos_o      (probe_alloc_pos[s]),
        .arrive_o         (probe_arrive[s]),
        .arrive_pos_o     (probe_arrive_pos[s]),
        .ev_n_o           (ev_n[s]),
        .ev_p_o           (ev_p[s]),
        .ev_a_o           (ev_a[s]),
        .ev_alpha_o       (ev_alpha[s]),
        .ev_b_o           (ev_b[s]),
        .ev_beta_o        (ev_beta[s]),
        .ev_d_o           (ev_d[s]),
        .ev_delta_o       (ev_delta[s]),
        .ev_md_o          (ev_md[s]),
        .ev_mf_o          (ev_mf[s]),
        .ev_mp_o          (ev_mp[s]),
        .ev_m_o           (ev_m[s])
    );
  end

  // run-ahead distance, measured on the index stream
  abx_index_streamer_distance u_distance (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (probe_alloc[StreamIndex]),
      .alloc_pos_i (probe_alloc_pos[StreamIndex]),
      .arrive_i    (probe_arrive[StreamIndex]),
      .arrive_pos_i(probe_arrive_pos[StreamIndex]),
      .busy_i      (c_valid_q && !data_wait),
      .edges_i     (c_fire ? fire_beat.count : 3'd0),
      .distance_o  (distance)
  );

  // stage d: read data to edge lanes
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
      // the fields load in every cycle and count only under the valid, which
      // keeps them off the fire net
      d_valid_q <= c_fire;
      d_beat_q  <= fire_beat;
      d_read_q  <= need;
      for (int s = 0; s < Streams; s++) begin
        d_word_q[s] <= c_lines_q[s].word;
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_window
    assign window[s] = d_word_q[s][3] ? {rd_data[s][LineW/2-1:0], rd_data[s][LineW-1:LineW/2]}
        : rd_data[s];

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
    out_push.count = d_beat_q.count;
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

  // events, both streams summed; they leave a cycle late from flops because
  // they come off the lookup and the counters sit across the block
  events_t events;
  events_t events_q;

  always_comb begin
    events = '0;
    events.pf_n = 2'(ev_n[0]) + 2'(ev_n[1]);
    events.pf_p = 2'(ev_p[0]) + 2'(ev_p[1]);
    events.pf_a = 2'(ev_a[0]) + 2'(ev_a[1]);
    events.pf_alpha = 2'(ev_alpha[0]) + 2'(ev_alpha[1]);
    events.pf_b = 2'(ev_b[0]) + 2'(ev_b[1]);
    events.pf_beta = 2'(ev_beta[0]) + 2'(ev_beta[1]);
    events.pf_d = 2'(ev_d[0]) + 2'(ev_d[1]);
    events.pf_delta = 2'(ev_delta[0]) + 2'(ev_delta[1]);
    events.pf_md = 2'(ev_md[0]) + 2'(ev_md[1]);
    events.pf_mf = 2'(ev_mf[0]) + 2'(ev_mf[1]);
    events.pf_mp = 2'(ev_mp[0]) + 2'(ev_mp[1]);
    events.pf_m = 2'(ev_m[0]) + 2'(ev_m[1]);
    events.index_stall = index_stall;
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
  `ABX_ASSERT_HANDSHAKE(SoStable, so_valid_i, so_ready_o, so_i)
  `ABX_ASSERT_HANDSHAKE(ItemStable, item_valid_i, item_ready_o, item_i)
  `ABX_ASSERT_HANDSHAKE(EdgeStable, edge_valid_o, edge_ready_i, edge_o)
  `ABX_ASSERT_NEVER(OutOverflow, d_valid_q && !out_push_ready)
  `ABX_ASSERT_IMPLIES(NodeHasEdges, item_valid_i && item_i.kind == ITEM_NODE,
                      item_i.seg_edges != '0)
  `ABX_ASSERT_IMPLIES(StreamStartsAtFirstEdge,
                      bg_emit && bg_fresh_q && src_stream && src_kind == ITEM_NODE,
                      src_edge == rec_edge_first_q[src_rec])
  `ABX_ASSERT_NEVER(
      TwoLinesEntered,
      b_valid_q && b_beat_q.stream && b_beat_q.count != '0 && !prev_valid_q[0] && b_lines[0].straddle)
  `ABX_ASSERT_IMPLIES(
      EdgesInOrder,
      b_valid_q && c_ready && b_beat_q.stream && b_beat_q.count != '0 && prev_valid_q[0],
      b_lines[0].last_line == prev_line_q[0] || b_lines[0].last_line == prev_line_q[0] + LineNumW'(1))
  `ABX_ASSERT_NEVER(SpareWithoutBeat, b_spare_valid_q && !b_valid_q)
  `ABX_ASSERT_NEVER(HeldWithoutRecordItem, bg_wait_q && (!bg_valid_q || bg_kind_q == ITEM_ZERO))
  `ABX_ASSERT_IMPLIES(RecordOfItemJob, item_valid_i && item_match && item_i.kind != ITEM_ZERO,
                      rec_tag_q[bg_ptr_q] == item_i.tag)
  `ABX_ASSERT_IMPLIES(RecordOfHeldJob, bg_wait_q && wait_match, rec_tag_q[bg_rec_q] == bg_tag_q)
  `ABX_ASSERT_IMPLIES(JobEndCloses, bg_emit && src_kind == ITEM_JOB_END, src_stream)
  `ABX_ASSERT_NEVER(BeatTooWide, bg_emit && bg_beat.count > 3'(EdgesPerBeat))
  `ABX_ASSERT_IMPLIES(JoinEndsFirstSlot, bg_emit && bg_join, bg_done && bg_count != '0)
  `ABX_ASSERT_IMPLIES(SplitWithinCount, edge_valid_o, edge_o.split <= edge_o.count)
  `ABX_ASSERT_IMPLIES(SplitOnlyOnNodes, edge_valid_o && edge_o.split != edge_o.count,
                      edge_o.kind == ITEM_NODE && edge_o.split != '0)
  `ABX_ASSERT_KNOWN(EdgeValidKnown, edge_valid_o)
  `ABX_ASSERT_KNOWN(ItemReadyKnown, item_ready_o)
  `ABX_ASSERT_KNOWN(SoReadyKnown, so_ready_o)
  `ABX_ASSERT_KNOWN(IxReqValidKnown, ix_req_valid_o)
  `ABX_ASSERT_KNOWN(WtReqValidKnown, wt_req_valid_o)
  `ABX_ASSERT_IMPLIES(EdgeKnown, edge_valid_o, !$isunknown(edge_o))

endmodule
