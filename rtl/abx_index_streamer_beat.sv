`include "abx_assert.svh"

module abx_index_streamer_beat
  import abx_pkg::*;
  import abx_index_streamer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // stream records
    input logic      [Recs-1:0]      rec_valid_i,
    input logic      [Recs-1:0]      rec_lap_i,
    input logic      [Recs-1:0][2:0] rec_cut_i,
    input logic      [Recs-1:0]      rec_weighted_i,
    input job_tag_t  [Recs-1:0]      rec_tag_i,
    input edge_idx_t [Recs-1:0]      rec_edge_first_i,

    input  logic       item_valid_i,
    output logic       item_ready_o,
    input  slot_item_t item_i,

    output logic  beat_valid_o,
    input  logic  beat_ready_i,
    output beat_t beat_o
);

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
  beat_t bg_beat;
  logic [2:0] load_skip;
  logic load_stepped;
  logic [4:0] held_limit;
  logic [2:0] held_count;
  logic held_done;
  logic [2:0] join_take;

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

  // the record is found by job order and a lap bit, not by tag, because a slot can
  // still hold the record of the job four places back, which may have had the same tag.
  assign item_match = rec_valid_i[bg_ptr_q] && rec_lap_i[bg_ptr_q] == bg_lap_q;
  assign item_ok = item_i.kind == ITEM_ZERO || item_match;
  assign wait_match = rec_valid_i[bg_rec_q] && rec_lap_i[bg_rec_q] == bg_rec_lap_q;
  assign bg_held = bg_wait_q && !wait_match;
  assign bg_stream = bg_stream_q || bg_wait_q;

  // empty generator bypass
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
    bg_limit = (bg_fresh_q && src_stream) ? 5'(rec_cut_i[src_rec]) : 5'(EdgesPerBeat);
    if (src_kind != ITEM_NODE) begin
      bg_count = '0;
    end else if (src_left[31:3] == '0 && src_left[2:0] < 3'(bg_limit)) begin
      bg_count = 3'(src_left);
    end else begin
      bg_count = 3'(bg_limit);
    end
  end

  assign bg_done = src_kind != ITEM_NODE || (src_left[31:3] == '0 && src_left[2:0] <= bg_count);
  assign bg_emit = src_valid && beat_ready_i;

  // end edge in carry-select halves
  assign bg_end = {bg_end_high_q[bg_end_low_q[16]], bg_end_low_q[15:0]};

  // join the next node
  assign bg_join = bg_valid_q && bg_kind_q == ITEM_NODE && bg_stream && bg_err_q == ERR_NONE
      && held_count < 3'(held_limit) && item_valid_i && item_i.kind == ITEM_NODE && item_match
      && item_i.err == ERR_NONE && item_i.edge_base == bg_end;

  // held item's beat
  always_comb begin
    held_limit = (bg_fresh_q && bg_stream) ? 5'(rec_cut_i[bg_rec_q]) : 5'(EdgesPerBeat);
    if (bg_kind_q != ITEM_NODE) begin
      held_count = '0;
    end else if (bg_left_q[31:3] == '0 && bg_left_q[2:0] < 3'(held_limit)) begin
      held_count = 3'(bg_left_q);
    end else begin
      held_count = 3'(held_limit);
    end
    join_take = 3'(held_limit) - held_count;
    if (item_i.seg_edges[31:3] == '0 && item_i.seg_edges[2:0] < join_take) begin
      join_take = 3'(item_i.seg_edges);
    end
  end

  assign held_done = bg_kind_q != ITEM_NODE
      || (bg_left_q[31:3] == '0 && bg_left_q[2:0] <= held_count);
  assign bg_take = bg_join ? join_take : '0;

  assign bg_join_done = bg_join && item_i.seg_edges[31:3] == '0
      && item_i.seg_edges[2:0] == join_take;
  assign item_ready_o = !bg_valid_q || (!bg_held && beat_ready_i && held_done);
  assign item_load = item_valid_i && item_ready_o;

  // edges already sent
  assign load_skip = bg_valid_q ? join_take : bg_count;
  assign load_stepped = bg_valid_q ? bg_join : bg_emit;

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
    bg_beat.weighted = src_stream && rec_weighted_i[src_rec];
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
        bg_edge_q <= load_stepped ? step_up(
            item_i.edge_base, item_edge_upper, load_skip
        ) : item_i.edge_base;
        bg_end_low_q <= 17'(item_i.edge_base[15:0]) + 17'(item_i.seg_edges[15:0]);
        bg_end_high_q[0] <= item_i.edge_base[31:16] + item_i.seg_edges[31:16];
        bg_end_high_q[1] <= item_i.edge_base[31:16] + item_i.seg_edges[31:16] + 16'd1;
        bg_pos_q <= load_stepped ? step_up(
            item_i.seg_pos, item_pos_upper, load_skip
        ) : item_i.seg_pos;
        bg_left_q <= load_stepped ? step_down(
            item_i.seg_edges, item_left_upper, load_skip
        ) : item_i.seg_edges;
        bg_first_q <= !load_stepped || load_skip == '0;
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

  assign beat_valid_o = src_valid;
  assign beat_o = bg_beat;

  `ABX_ASSERT_HANDSHAKE(ItemStable, item_valid_i, item_ready_o, item_i)
  `ABX_ASSERT_KNOWN(ItemReadyKnown, item_ready_o)
  `ABX_ASSERT_IMPLIES(NodeHasEdges, item_valid_i && item_i.kind == ITEM_NODE,
                      item_i.seg_edges != '0)
  `ABX_ASSERT_IMPLIES(StreamStartsAtFirstEdge,
                      bg_emit && bg_fresh_q && src_stream && src_kind == ITEM_NODE,
                      src_edge == rec_edge_first_i[src_rec])
  `ABX_ASSERT_NEVER(HeldWithoutRecordItem, bg_wait_q && (!bg_valid_q || bg_kind_q == ITEM_ZERO))
  `ABX_ASSERT_IMPLIES(RecordOfItemJob, item_valid_i && item_match && item_i.kind != ITEM_ZERO,
                      rec_tag_i[bg_ptr_q] == item_i.tag)
  `ABX_ASSERT_IMPLIES(RecordOfHeldJob, bg_wait_q && wait_match, rec_tag_i[bg_rec_q] == bg_tag_q)
  `ABX_ASSERT_IMPLIES(JobEndCloses, bg_emit && src_kind == ITEM_JOB_END, src_stream)
  `ABX_ASSERT_NEVER(BeatTooWide, bg_emit && bg_beat.count > 3'(EdgesPerBeat))
  `ABX_ASSERT_IMPLIES(JoinEndsFirstSlot, bg_emit && bg_join, bg_done && bg_count != '0)

endmodule
