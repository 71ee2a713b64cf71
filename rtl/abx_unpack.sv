`include "abx_assert.svh"

module abx_unpack
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    // in-order retire stream
    input  logic    [RetireWidth-1:0] retire_valid_i,
    output logic                      retire_ready_o,
    input  retire_t [RetireWidth-1:0] retire_i,

    // lane groups to the reduction
    output logic        grp_valid_o,
    input  logic        grp_ready_i,
    output lane_group_t grp_o
);

  localparam int unsigned Width = RetireWidth;
  localparam int unsigned GroupBytes = Lanes * 4;
  localparam int unsigned HalfLanes = Lanes / 2;

  // one retired entry after intake
  typedef struct packed {
    logic marker;
    logic completes;
    logic node_end;
    logic edge_last;
    logic straddle;
    logic [8:0] start;
    logic [8:0] head_end;
    logic [6:0] tail_end;
    logic half_reach;
    logic tail_half_reach;
    logic short_row;
    logic fill;
    logic pack;
    logic node_start;
    logic breaks;
    in_fmt_e fmt;
    logic [31:0] group;
    logic [3:0] chunk;
    logic [2:0] row_index;
    logic [6:0] lane_count;
    logic [6:0] tail_lanes;
    logic [5:0] row_slot;
    logic [2:0] word_shift;
    err_e err;
    edge_idx_t edge_num;
    logic [31:0] weight;
    slot_info_t info;
    line_t data;
  } piece_t;

  // facts of the open group, for a half chunk sent with no new piece
  typedef struct packed {
    slot_info_t info;
    logic [31:0] group;
    logic [3:0] chunk;
    logic [31:0] weight;
    in_fmt_e fmt;
  } header_t;

  // the retire beat and its jobs' fields wait one cycle in a register, so
  // that no retire or context input reaches the placement logic
  typedef struct packed {
    logic [RowLenW-1:0] row_len;
    in_fmt_e in_fmt;
    op_e op;
  } lane_ctx_t;

  logic stage_valid_q;
  logic [Width-1:0] stage_lanes_q;
  retire_t [Width-1:0] stage_q;
  lane_ctx_t [Width-1:0] stage_ctx_q;
  logic accept;
  logic push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_lanes_q <= '0;
    end else if (accept) begin
      stage_valid_q <= 1'b1;
      stage_lanes_q <= retire_valid_i;
    end else if (push) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_q <= retire_i;
      for (int i = 0; i < Width; i++) begin
        stage_ctx_q[i] <= '{
            row_len: job_ctx_i[retire_i[i].info.tag].row_len,
            in_fmt: job_ctx_i[retire_i[i].info.tag].in_fmt,
            op: job_ctx_i[retire_i[i].info.tag].op
        };
      end
    end
  end

  // intake
  logic [Width-1:0] lane_valid;
  piece_t [Width-1:0] incoming;

  assign lane_valid = stage_valid_q ? stage_lanes_q : '0;

  for (genvar i = 0; i < Width; i++) begin : g_lane
    assign incoming[i].edge_num = stage_q[i].meta.edge_num;
    assign incoming[i].weight = stage_q[i].meta.weight;
    assign incoming[i].info = stage_q[i].info;
    assign incoming[i].fill = fills_groups(incoming[i].row_slot, stage_ctx_q[i].op);
    assign incoming[i].pack = packs_groups(incoming[i].row_slot, stage_ctx_q[i].op);
    assign incoming[i].node_start = stage_q[i].meta.edge_first && stage_q[i].meta.pos == '0;
    assign incoming[i].breaks = 1'b0;

    abx_unpack_lane u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .valid_i          (lane_valid[i]),
        .retire_i         (stage_q[i]),
        .row_len_i        (stage_ctx_q[i].row_len),
        .in_fmt_i         (stage_ctx_q[i].in_fmt),
        .marker_o         (incoming[i].marker),
        .completes_o      (incoming[i].completes),
        .node_end_o       (incoming[i].node_end),
        .edge_last_o      (incoming[i].edge_last),
        .straddle_o       (incoming[i].straddle),
        .start_o          (incoming[i].start),
        .head_end_o       (incoming[i].head_end),
        .tail_end_o       (incoming[i].tail_end),
        .half_reach_o     (incoming[i].half_reach),
        .tail_half_reach_o(incoming[i].tail_half_reach),
        .short_row_o      (incoming[i].short_row),
        .fmt_o            (incoming[i].fmt),
        .group_o          (incoming[i].group),
        .chunk_o          (incoming[i].chunk),
        .row_index_o      (incoming[i].row_index),
        .lane_count_o     (incoming[i].lane_count),
        .tail_lanes_o     (incoming[i].tail_lanes),
        .row_slot_o       (incoming[i].row_slot),
        .word_shift_o     (incoming[i].word_shift),
        .err_o            (incoming[i].err),
        .data_o           (incoming[i].data)
    );
  end

  // max and min rows take the next free row, whatever their node
  function automatic logic [2:0] last_row_of(input logic [5:0] row_slot);
    unique case (row_slot)
      6'd8: return 3'd7;
      6'd16: return 3'd3;
      default: return 3'd1;
    endcase
  endfunction

  // sums of 8 and 16-lane rows share groups in aligned blocks of at least two rows
  function automatic logic packs_groups(input logic [5:0] row_slot, input op_e op);
    return (row_slot == 6'd8 || row_slot == 6'd16) && (op == OP_SUM || op == OP_WSUM || op == OP_MEAN);
  endfunction

  // block of r rows, r from 1 to k
  function automatic logic [3:0] block_of(input logic [3:0] rows);
    if (rows <= 4'd2) return 4'd2;
    if (rows <= 4'd4) return 4'd4;
    return 4'd8;
  endfunction

  function automatic logic [3:0] round_up(input logic [3:0] position, input logic [3:0] block);
    return (position + block - 4'd1) & ~(block - 4'd1);
  endfunction

  function automatic line_t rotate_up(input line_t data, input logic [5:0] bytes);
    logic [2*LineW-1:0] doubled;
    doubled = {data, data};
    return doubled[(7'd64-7'(bytes))*8+:LineW];
  endfunction

  // filled rows are placed at intake, so the group logic sees final rows
  localparam int unsigned Rows = MaxRowsPerGroup;
  localparam int unsigned ScanLevels = $clog2(Width);

  typedef logic [Rows-1:0][2:0] row_map_t;

  // row count after a lane as a map of the count before it, so that the lanes
  // combine in a log tree instead of a chain
  function automatic row_map_t then_map(input row_map_t first, input row_map_t second);
    row_map_t both;
    for (int x = 0; x < Rows; x++) begin
      both[x] = second[first[x]];
    end
    return both;
  endfunction

  piece_t [Width-1:0] placed;
  logic [2:0] fill_q;
  logic [2:0] fill_after;
  row_map_t [Width-1:0] lane_map;
  row_map_t [Width-1:0] upto_map;
  logic [Width-1:0][2:0] filled;

  // a packed node starts at the next multiple of its first block and, at its end, moves the
  // free row to the end of its last block; a node that does not fit breaks the group
  row_map_t [Width-1:0] pack_row;
  logic [Width-1:0][Rows-1:0] pack_completes;
  logic [Width-1:0][Rows-1:0] pack_breaks;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      logic [3:0] rows;
      logic [3:0] start_block;
      logic [3:0] end_block;
      logic [3:0] last_rows;
      logic [31:0] degree;
      rows = 4'(last_row_of(incoming[i].row_slot)) + 4'd1;
      degree = incoming[i].info.degree;
      last_rows = 4'((degree - 32'd1) & 32'(rows - 4'd1)) + 4'd1;
      start_block = (degree > 32'(rows >> 1)) ? rows : block_of(4'(degree));
      // a node of more than eight groups adds its last group into a used partial, so it
      // shares no group
      end_block = (degree > (32'(rows) << 3)) ? rows : block_of(last_rows);
      for (int x = 0; x < Rows; x++) begin
        logic [3:0] at;
        logic [3:0] after;
        at = incoming[i].node_start ? round_up(4'(x), start_block) : 4'(x);
        pack_breaks[i][x] = x != 0 && at >= rows;
        if (at >= rows) begin
          at = '0;
        end
        after = at;
        if (incoming[i].edge_last) begin
          after = incoming[i].node_end ? round_up(at + 4'd1, end_block) : at + 4'd1;
        end
        pack_completes[i][x] = incoming[i].edge_last && after >= rows;
        pack_row[i][x] = 3'(at);
        lane_map[i][x] = (after >= rows) ? 3'd0 : 3'(after);
        if (!stage_lanes_q[i] || !incoming[i].pack) begin
          lane_map[i][x] = 3'(x);
        end
        if (stage_lanes_q[i] && incoming[i].marker) begin
          lane_map[i][x] = '0;
        end else if (stage_lanes_q[i] && incoming[i].fill && incoming[i].edge_last) begin
          lane_map[i][x] = (3'(x) + 3'd1) & last_row_of(incoming[i].row_slot);
        end
      end
    end
  end

  always_comb begin
    upto_map = lane_map;
    for (int level = 0; level < ScanLevels; level++) begin
      row_map_t [Width-1:0] below;
      below = upto_map;
      for (int i = 0; i < Width; i++) begin
        if (i >= (1 << level)) begin
          upto_map[i] = then_map(below[i-(1<<level)], below[i]);
        end
      end
    end
    filled[0] = fill_q;
    for (int i = 1; i < Width; i++) begin
      filled[i] = upto_map[i-1][fill_q];
    end
    fill_after = upto_map[Width-1][fill_q];
  end

  always_comb begin
    placed = incoming;
    for (int i = 0; i < Width; i++) begin
      if (stage_lanes_q[i] && !incoming[i].marker && incoming[i].fill) begin
        logic [2:0] slot_shift;
        logic [8:0] row_off;
        logic [8:0] row_stop;
        unique case (incoming[i].row_slot)
          6'd8: slot_shift = 3'd3;
          6'd16: slot_shift = 3'd4;
          default: slot_shift = 3'd5;
        endcase
        unique case (incoming[i].fmt)
          IN_FP32: slot_shift = slot_shift + 3'd2;
          IN_BF16: slot_shift = slot_shift + 3'd1;
          default: ;
        endcase
        row_off = 9'(stage_q[i].meta.row_off);
        row_stop = row_off + 9'(stage_q[i].meta.byte_len);
        placed[i].start = row_off + (9'(filled[i]) << slot_shift);
        placed[i].head_end = row_stop + (9'(filled[i]) << slot_shift);
        placed[i].word_shift = filled[i] << (slot_shift - 3'd3);
        placed[i].row_index = filled[i];
        placed[i].group = '0;
        placed[i].completes = incoming[i].edge_last &&
            filled[i] == last_row_of(incoming[i].row_slot);
      end
      if (stage_lanes_q[i] && !incoming[i].marker && incoming[i].pack) begin
        logic [2:0] row;
        logic [2:0] slot_shift;
        logic [8:0] row_off;
        logic [8:0] row_stop;
        row = pack_row[i][filled[i]];
        slot_shift = (incoming[i].row_slot == 6'd8) ? 3'd3 : 3'd4;
        unique case (incoming[i].fmt)
          IN_FP32: slot_shift = slot_shift + 3'd2;
          IN_BF16: slot_shift = slot_shift + 3'd1;
          default: ;
        endcase
        row_off = 9'(stage_q[i].meta.row_off);
        row_stop = row_off + 9'(stage_q[i].meta.byte_len);
        placed[i].start = row_off + (9'(row) << slot_shift);
        placed[i].head_end = row_stop + (9'(row) << slot_shift);
        placed[i].word_shift = row << (slot_shift - 3'd3);
        placed[i].row_index = row;
        placed[i].completes = pack_completes[i][filled[i]];
        placed[i].breaks = pack_breaks[i][filled[i]];
      end
    end
  end

  // two-beat queue of placed pieces
  logic [1:0][Width-1:0] queue_valid_q;
  piece_t [1:0][Width-1:0] queue_q;
  logic queue_wr_q;
  logic queue_rd_q;
  logic [1:0] queue_count_q;
  logic pop;

  // no intake before the first cycle out of reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // the stage and the queue hold three beats, so that a ready from flops keeps full rate
  assign retire_ready_o = active_q && !(stage_valid_q && queue_count_q == 2'd2);
  assign accept = retire_ready_o && retire_valid_i[0];
  assign push = stage_valid_q && queue_count_q != 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_wr_q <= 1'b0;
      queue_rd_q <= 1'b0;
      queue_count_q <= '0;
      fill_q <= '0;
    end else begin
      if (push) begin
        queue_valid_q[queue_wr_q] <= stage_lanes_q;
        queue_wr_q <= !queue_wr_q;
        fill_q <= fill_after;
      end
      if (pop) begin
        queue_rd_q <= !queue_rd_q;
      end
      queue_count_q <= queue_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[queue_wr_q] <= placed;
    end
  end

  logic [Width-1:0] beat_valid;
  piece_t [Width-1:0] queued;
  piece_t [Width-1:0] beat;
  logic replay_q;
  logic [2:0] start_lane_q;

  assign beat_valid = (queue_count_q != '0) ? queue_valid_q[queue_rd_q] : '0;
  assign queued = queue_q[queue_rd_q];

  // the last piece of a row can close two chunks, so it closes the first,
  // stays in the queue and comes back holding only its tail
  always_comb begin
    beat = queued;
    for (int i = 0; i < Width; i++) begin
      // short rows move to their row in eight-byte steps
      beat[i].data = rotate_up(queued[i].data, {queued[i].word_shift, 3'b000});
      if (replay_q && 3'(i) == start_lane_q) begin
        beat[i].start = '0;
        beat[i].head_end = 9'(queued[i].tail_end);
        beat[i].tail_end = '0;
        beat[i].straddle = 1'b0;
        beat[i].completes = 1'b1;
        beat[i].chunk = queued[i].chunk + 1'b1;
        beat[i].half_reach = queued[i].tail_half_reach;
        beat[i].lane_count = queued[i].tail_lanes;
      end
    end
  end

  // group state
  logic [GroupBytes-1:0][7:0] group_bytes_q;
  logic open_q;
  logic half_sent_q;
  logic half_full_q;
  logic [MaxRowsPerGroup-1:0] rows_q;
  logic [MaxRowsPerGroup-1:0][31:0] weights_q;
  logic [MaxRowsPerGroup-1:0] ends_q;
  slot_info_t [MaxRowsPerGroup-1:0] infos_q;
  err_e [MaxRowsPerGroup-1:0] row_errs_q;
  edge_idx_t [MaxRowsPerGroup-1:0] row_err_edges_q;
  header_t header_q;
  err_e node_err_q;
  edge_idx_t node_err_edge_q;

  logic out_valid_q;
  logic advance;

  assign advance = !out_valid_q || grp_ready_i;

  // lowest and highest set lane, each bit from an or of the lanes beside it
  function automatic logic [Width-1:0] lowest_one(input logic [Width-1:0] bits);
    logic [Width-1:0] hot;
    for (int i = 0; i < Width; i++) begin
      hot[i] = bits[i] && (bits & ((Width'(1) << i) - 1'b1)) == '0;
    end
    return hot;
  endfunction

  function automatic logic [Width-1:0] highest_one(input logic [Width-1:0] bits);
    logic [Width-1:0] hot;
    for (int i = 0; i < Width; i++) begin
      hot[i] = bits[i] && (bits >> i) == Width'(1);
    end
    return hot;
  endfunction

  function automatic logic [2:0] lane_of(input logic [Width-1:0] hot);
    logic [2:0] lane;
    lane = '0;
    for (int i = 0; i < Width; i++) begin
      lane |= hot[i] ? 3'(i) : 3'd0;
    end
    return lane;
  endfunction

  // which pieces go where this cycle
  logic [Width-1:0] avail;
  logic [Width-1:0] event_lane;
  logic [Width-1:0] first_hot;
  logic [Width-1:0] second_hot;
  logic [Width-1:0] upto_first;
  logic [Width-1:0] after_first;
  logic [Width-1:0] before_second;
  logic first_found;
  logic second_found;
  logic [2:0] first_event;
  logic [2:0] second_event;
  logic [Width-1:0] consume;
  logic [Width-1:0] to_current;
  logic [Width-1:0] to_next;
  logic [Width-1:0] tail_lane;
  logic double_close;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      avail[i] = beat_valid[i] && 3'(i) >= start_lane_q;
      event_lane[i] = avail[i] && (beat[i].marker || beat[i].completes || beat[i].breaks);
    end
    first_hot = lowest_one(event_lane);
    second_hot = lowest_one(event_lane & ~first_hot);
    first_found = event_lane != '0;
    second_found = second_hot != '0;
    first_event = lane_of(first_hot);
    second_event = lane_of(second_hot);
    double_close = 1'b0;
    for (int i = 0; i < Width; i++) begin
      upto_first[i] = (first_hot >> i) != '0;
      after_first[i] = (first_hot & ((Width'(1) << i) - 1'b1)) != '0;
      before_second[i] = (second_hot >> i) > Width'(1);
      double_close |= first_hot[i] && beat[i].straddle && beat[i].edge_last;
    end
    for (int i = 0; i < Width; i++) begin
      consume[i] = avail[i] && (!second_found || before_second[i])
          && (!double_close || upto_first[i]);
      // a piece that breaks the group opens the next one
      to_current[i] = consume[i] && !beat[i].marker && (!first_found || upto_first[i])
          && !(first_hot[i] && beat[i].breaks);
      to_next[i] = consume[i] && (after_first[i] || (first_hot[i] && beat[i].breaks));
      tail_lane[i] = first_hot[i] && beat[i].straddle && !double_close;
    end
  end

  assign pop = advance && beat_valid != '0 && !second_found && !double_close;

  piece_t closing;
  logic   closes_group;
  logic   closes_marker;
  logic   flushes_rows;

  logic   unused_closing;

  always_comb begin
    closing = '0;
    for (int i = 0; i < Width; i++) begin
      closing |= first_hot[i] ? beat[i] : '0;
    end
  end

  assign unused_closing = ^closing;
  assign closes_group   = first_found && !closing.marker;
  assign closes_marker  = first_found && closing.marker;

  // latest piece of the open group and of the next one
  logic any_current;
  logic any_next;
  logic [Width-1:0] last_current_hot;
  logic [Width-1:0] last_next_hot;
  piece_t last_current;
  piece_t last_next;

  assign any_current = to_current != '0;
  assign any_next = to_next != '0;
  assign last_current_hot = highest_one(to_current);
  assign last_next_hot = highest_one(to_next);

  always_comb begin
    last_current = '0;
    last_next = '0;
    for (int i = 0; i < Width; i++) begin
      last_current |= last_current_hot[i] ? beat[i] : '0;
      last_next |= last_next_hot[i] ? beat[i] : '0;
    end
  end

  // first error of the node
  logic [Width-1:0] has_err;
  logic [Width-1:0] current_err_hot;
  logic [Width-1:0] next_err_hot;
  err_e current_err;
  edge_idx_t current_err_edge;
  err_e next_err;
  edge_idx_t next_err_edge;
  err_e lane_err;
  edge_idx_t lane_err_edge;
  err_e tail_err;
  edge_idx_t tail_err_edge;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      has_err[i] = beat[i].err != ERR_NONE;
    end
    current_err_hot = lowest_one(consume & (first_found ? upto_first : '1) & has_err);
    next_err_hot = lowest_one(to_next & has_err);
    lane_err = ERR_NONE;
    lane_err_edge = '0;
    tail_err = ERR_NONE;
    tail_err_edge = '0;
    for (int i = 0; i < Width; i++) begin
      lane_err = err_e'(lane_err | (current_err_hot[i] ? beat[i].err : ERR_NONE));
      lane_err_edge |= current_err_hot[i] ? beat[i].edge_num : '0;
      tail_err = err_e'(tail_err | (next_err_hot[i] ? beat[i].err : ERR_NONE));
      tail_err_edge |= next_err_hot[i] ? beat[i].edge_num : '0;
    end
    if (node_err_q != ERR_NONE || current_err_hot == '0) begin
      current_err = node_err_q;
      current_err_edge = node_err_edge_q;
    end else begin
      current_err = lane_err;
      current_err_edge = lane_err_edge;
    end
    if (first_found && (closing.marker || (closing.node_end && !double_close))) begin
      next_err = ERR_NONE;
      next_err_edge = '0;
    end else begin
      next_err = current_err;
      next_err_edge = current_err_edge;
    end
    if (next_err == ERR_NONE && next_err_hot != '0) begin
      next_err = tail_err;
      next_err_edge = tail_err_edge;
    end
  end

  // byte placement
  logic [GroupBytes-1:0][7:0] merged;
  logic [GroupBytes-1:0][7:0] next_bytes;

  abx_unpack_merge u_merge (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .to_current_i(to_current),
      .to_next_i(to_next),
      .tail_i(tail_lane),
      .start_i({
        beat[7].start,
        beat[6].start,
        beat[5].start,
        beat[4].start,
        beat[3].start,
        beat[2].start,
        beat[1].start,
        beat[0].start
      }),
      .head_end_i({
        beat[7].head_end,
        beat[6].head_end,
        beat[5].head_end,
        beat[4].head_end,
        beat[3].head_end,
        beat[2].head_end,
        beat[1].head_end,
        beat[0].head_end
      }),
      .tail_end_i({
        beat[7].tail_end,
        beat[6].tail_end,
        beat[5].tail_end,
        beat[4].tail_end,
        beat[3].tail_end,
        beat[2].tail_end,
        beat[1].tail_end,
        beat[0].tail_end
      }),
      .data_i({
        beat[7].data,
        beat[6].data,
        beat[5].data,
        beat[4].data,
        beat[3].data,
        beat[2].data,
        beat[1].data,
        beat[0].data
      }),
      .held_i(group_bytes_q),
      .merged_o(merged),
      .next_o(next_bytes)
  );

  // row slots of short rows, the latest piece of a row giving its weight and facts
  // and the earliest its error
  logic [MaxRowsPerGroup-1:0] rows_now;
  logic [MaxRowsPerGroup-1:0][31:0] weights_now;
  logic [MaxRowsPerGroup-1:0] rows_next;
  logic [MaxRowsPerGroup-1:0][31:0] weights_next;
  logic [MaxRowsPerGroup-1:0] ends_now;
  slot_info_t [MaxRowsPerGroup-1:0] infos_now;
  err_e [MaxRowsPerGroup-1:0] row_errs_now;
  edge_idx_t [MaxRowsPerGroup-1:0] row_err_edges_now;
  logic [MaxRowsPerGroup-1:0] ends_next;
  slot_info_t [MaxRowsPerGroup-1:0] infos_next;
  err_e [MaxRowsPerGroup-1:0] row_errs_next;
  edge_idx_t [MaxRowsPerGroup-1:0] row_err_edges_next;
  logic [MaxRowsPerGroup-1:0][Width-1:0] on_row;
  logic [Width-1:0] fill_lane;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      fill_lane[i] = beat[i].fill || beat[i].pack;
      for (int r = 0; r < MaxRowsPerGroup; r++) begin
        on_row[r][i] = beat[i].row_index == 3'(r);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < MaxRowsPerGroup; r++) begin
      logic [Width-1:0] now_hit;
      logic [Width-1:0] next_hit;
      logic [Width-1:0] now_last;
      logic [Width-1:0] next_last;
      logic [Width-1:0] now_fill_last;
      logic [Width-1:0] next_fill_last;
      logic [Width-1:0] now_err_first;
      logic [Width-1:0] next_err_first;
      logic [31:0] now_weight;
      logic [31:0] next_weight;
      slot_info_t now_info;
      slot_info_t next_info;
      err_e now_err;
      err_e next_err_row;
      edge_idx_t now_edge;
      edge_idx_t next_edge;

      now_hit = to_current & on_row[r];
      next_hit = to_next & on_row[r];
      now_last = highest_one(now_hit);
      next_last = highest_one(next_hit);
      now_fill_last = highest_one(now_hit & fill_lane);
      next_fill_last = highest_one(next_hit & fill_lane);
      now_err_first = lowest_one(now_hit & fill_lane & has_err);
      next_err_first = lowest_one(next_hit & fill_lane & has_err);

      now_weight = '0;
      next_weight = '0;
      now_info = '0;
      next_info = '0;
      now_err = ERR_NONE;
      next_err_row = ERR_NONE;
      now_edge = '0;
      next_edge = '0;
      ends_now[r] = ends_q[r];
      ends_next[r] = 1'b0;
      for (int i = 0; i < Width; i++) begin
        now_weight |= now_last[i] ? beat[i].weight : '0;
        next_weight |= next_last[i] ? beat[i].weight : '0;
        now_info |= now_fill_last[i] ? beat[i].info : '0;
        next_info |= next_fill_last[i] ? beat[i].info : '0;
        now_err = err_e'(now_err | (now_err_first[i] ? beat[i].err : ERR_NONE));
        next_err_row = err_e'(next_err_row | (next_err_first[i] ? beat[i].err : ERR_NONE));
        now_edge |= now_err_first[i] ? beat[i].edge_num : '0;
        next_edge |= next_err_first[i] ? beat[i].edge_num : '0;
        ends_now[r] |= now_hit[i] && fill_lane[i] && beat[i].node_end;
        ends_next[r] |= next_hit[i] && fill_lane[i] && beat[i].node_end;
      end

      rows_now[r] = rows_q[r] || now_hit != '0;
      weights_now[r] = now_hit != '0 ? now_weight : weights_q[r];
      rows_next[r] = next_hit != '0;
      weights_next[r] = next_weight;
      infos_now[r] = (now_hit & fill_lane) != '0 ? now_info : infos_q[r];
      infos_next[r] = next_info;
      if (row_errs_q[r] == ERR_NONE && now_err_first != '0) begin
        row_errs_now[r] = now_err;
        row_err_edges_now[r] = now_edge;
      end else begin
        row_errs_now[r] = row_errs_q[r];
        row_err_edges_now[r] = row_err_edges_q[r];
      end
      row_errs_next[r] = next_err_row;
      row_err_edges_next[r] = next_edge;
    end
  end

  assign flushes_rows = closes_marker
      && (closing.fill ? rows_now != '0 : closing.pack && ends_now != '0);

  // group of the node on row 0, the one packed node that can continue from earlier groups
  logic [31:0] lead_group_q;
  logic [31:0] lead_group_now;
  logic [31:0] lead_group_next;

  always_comb begin
    lead_group_now  = lead_group_q;
    lead_group_next = '0;
    for (int i = 0; i < Width; i++) begin
      if (to_current[i] && on_row[0][i]) begin
        lead_group_now = beat[i].group;
      end
      if (to_next[i] && on_row[0][i]) begin
        lead_group_next = beat[i].group;
      end
    end
  end

  // first error of the rows of a packed group, for a marker that meets a failed node's rows
  err_e open_rows_err;
  edge_idx_t open_rows_err_edge;

  always_comb begin
    open_rows_err = ERR_NONE;
    open_rows_err_edge = '0;
    for (int r = MaxRowsPerGroup - 1; r >= 0; r--) begin
      if (rows_now[r] && row_errs_now[r] != ERR_NONE) begin
        open_rows_err = row_errs_now[r];
        open_rows_err_edge = row_err_edges_now[r];
      end
    end
  end

  // half chunk when its first half is complete and nothing closes
  header_t header_now;
  logic half_full_now;
  logic [Width-1:0] half_reach_lane;
  logic long_open;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      half_reach_lane[i] = beat[i].half_reach;
    end
  end

  logic send_half;

  assign header_now = any_current ?
      '{
          info: last_current.info,
          group: last_current.group,
          chunk: last_current.chunk,
          weight: last_current.weight,
          fmt: last_current.fmt
      }
      : header_q;

  assign half_full_now = half_full_q || (to_current & half_reach_lane) != '0;
  assign long_open = any_current ? !last_current.short_row : open_q;
  assign send_half = !first_found && long_open && half_full_now && !half_sent_q;

  // lanes from bytes
  function automatic logic [Lanes-1:0][LaneW-1:0] to_lanes(input logic [GroupBytes-1:0][7:0] bytes,
                                                           input in_fmt_e fmt);
    logic [Lanes-1:0][LaneW-1:0] lanes;
    for (int l = 0; l < Lanes; l++) begin
      unique case (fmt)
        IN_FP32: lanes[l] = {bytes[4*l+3], bytes[4*l+2], bytes[4*l+1], bytes[4*l]};
        IN_BF16: lanes[l] = {bytes[2*l+1], bytes[2*l], 16'h0000};
        default: lanes[l] = {{24{bytes[l][7]}}, bytes[l]};
      endcase
    end
    return lanes;
  endfunction

  logic [Lanes-1:0] close_lanes;
  logic [Lanes-1:0] half_lanes;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (closing.short_row) begin
        logic [2:0] row;
        logic [5:0] offset;
        unique case (closing.row_slot)
          6'd8: begin
            row = 3'(l >> 3);
            offset = 6'(l & 7);
          end
          6'd16: begin
            row = 3'(l >> 4);
            offset = 6'(l & 15);
          end
          default: begin
            row = 3'(l >> 5);
            offset = 6'(l & 31);
          end
        endcase
        close_lanes[l] = rows_now[row] && 7'(offset) < closing.lane_count;
      end else begin
        close_lanes[l] = 7'(l) < closing.lane_count && (!half_sent_q || l >= HalfLanes);
      end
      half_lanes[l] = l < HalfLanes;
    end
  end

  // output register
  lane_group_t out_q;
  lane_group_t out_d;
  logic emit;

  assign emit = first_found || send_half;

  always_comb begin
    logic [Lanes-1:0] valid_lanes;
    logic [Lanes-1:0][LaneW-1:0] lanes;
    out_d = '0;
    valid_lanes = '0;
    lanes = '0;
    if (closes_marker && !flushes_rows) begin
      out_d.kind = GRP_MARKER;
      out_d.info = closing.info;
      out_d.node_last = 1'b1;
    end else if (closes_group || flushes_rows) begin
      out_d.kind = closing.short_row ? GRP_SHORT : GRP_LONG;
      out_d.info = closing.info;
      out_d.group = closing.group;
      out_d.chunk = closing.chunk;
      out_d.node_last = closing.node_end && !double_close;
      valid_lanes = close_lanes;
      lanes = to_lanes(merged, closing.fmt);
      if (closing.short_row) begin
        out_d.row_valid = rows_now;
        out_d.weight = weights_now;
      end else begin
        out_d.row_valid = 8'b1;
        out_d.weight[0] = closing.weight;
      end
    end else begin
      out_d.kind = GRP_LONG;
      out_d.info = header_now.info;
      out_d.group = header_now.group;
      out_d.chunk = header_now.chunk;
      out_d.row_valid = 8'b1;
      out_d.weight[0] = header_now.weight;
      valid_lanes = half_lanes;
      lanes = to_lanes(merged, header_now.fmt);
    end
    if (!closes_marker || flushes_rows) begin
      for (int l = 0; l < Lanes; l++) begin
        out_d.lanes[l] = valid_lanes[l] ? lanes[l] : '0;
      end
    end
    out_d.lane_valid = valid_lanes;
    out_d.err = current_err;
    out_d.err_edge = (current_err == ERR_NONE) ? '0 : current_err_edge;

    // filled groups carry errors per row, so a marker carries only its own
    if (first_found && closing.fill) begin
      out_d.group = '0;
      out_d.node_last = closes_marker || closing.node_end;
      out_d.row_end = flushes_rows || closes_group ? ends_now : '0;
      out_d.row_info = flushes_rows || closes_group ? infos_now : '0;
      out_d.row_err = flushes_rows || closes_group ? row_errs_now : '{default: ERR_NONE};
      out_d.row_err_edge = flushes_rows || closes_group ? row_err_edges_now : '0;
      out_d.marker_tail = flushes_rows;
      out_d.err = closes_marker ? closing.err : ERR_NONE;
      out_d.err_edge = (closes_marker && closing.err != ERR_NONE) ? closing.edge_num : '0;
    end

    // packed groups name the node on row 0 and carry the rest per row, like filled ones
    if (first_found && closing.pack) begin
      out_d.node_last = closes_marker || ends_now != '0;
      out_d.row_end = flushes_rows || closes_group ? ends_now : '0;
      out_d.row_info = flushes_rows || closes_group ? infos_now : '0;
      out_d.row_err = flushes_rows || closes_group ? row_errs_now : '{default: ERR_NONE};
      out_d.row_err_edge = flushes_rows || closes_group ? row_err_edges_now : '0;
      out_d.marker_tail = flushes_rows;
      if (closes_group) begin
        out_d.info  = infos_now[0];
        out_d.group = lead_group_now;
      end
      if (closes_marker) begin
        out_d.group = lead_group_now;
        out_d.err = closing.err;
        out_d.err_edge = (closing.err != ERR_NONE) ? closing.edge_num : '0;
      end
      // the rows of a failed node are dropped, so the marker takes their first error
      if (closes_marker && !flushes_rows && open_rows_err != ERR_NONE) begin
        out_d.err = open_rows_err;
        out_d.err_edge = open_rows_err_edge;
      end
      if (!closes_marker) begin
        out_d.err = ERR_NONE;
        out_d.err_edge = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && emit) begin
      out_q <= out_d;
    end
  end

  assign grp_valid_o = out_valid_q;
  assign grp_o = out_q;

  // state update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      half_sent_q <= 1'b0;
      half_full_q <= 1'b0;
      rows_q <= '0;
      weights_q <= '0;
      ends_q <= '0;
      infos_q <= '0;
      row_errs_q <= '{default: ERR_NONE};
      row_err_edges_q <= '0;
      header_q <= '0;
      lead_group_q <= '0;
      node_err_q <= ERR_NONE;
      node_err_edge_q <= '0;
      start_lane_q <= '0;
      replay_q <= 1'b0;
    end else if (advance) begin
      replay_q <= double_close;
      if (pop) begin
        start_lane_q <= '0;
      end else if (double_close) begin
        start_lane_q <= first_event;
      end else if (second_found) begin
        start_lane_q <= second_event;
      end
      if (first_found) begin
        open_q <= any_next || (closing.straddle && !double_close);
        half_sent_q <= 1'b0;
        half_full_q <= (closing.straddle && !double_close && closing.tail_half_reach)
            || (to_next & half_reach_lane) != '0;
        rows_q <= rows_next;
        weights_q <= weights_next;
        ends_q <= ends_next;
        infos_q <= infos_next;
        row_errs_q <= row_errs_next;
        row_err_edges_q <= row_err_edges_next;
        lead_group_q <= lead_group_next;
        if (any_next) begin
          header_q <= '{
              info: last_next.info,
              group: last_next.group,
              chunk: last_next.chunk,
              weight: last_next.weight,
              fmt: last_next.fmt
          };
        end else begin
          header_q <= '{
              info: closing.info,
              group: closing.group,
              chunk: closing.chunk + 1'b1,
              weight: closing.weight,
              fmt: closing.fmt
          };
        end
        node_err_q <= next_err;
        node_err_edge_q <= next_err_edge;
      end else begin
        open_q <= open_q || any_current;
        half_sent_q <= half_sent_q || send_half;
        half_full_q <= half_full_now;
        rows_q <= rows_now;
        weights_q <= weights_now;
        ends_q <= ends_now;
        infos_q <= infos_now;
        row_errs_q <= row_errs_now;
        row_err_edges_q <= row_err_edges_now;
        lead_group_q <= lead_group_now;
        header_q <= header_now;
        node_err_q <= current_err;
        node_err_edge_q <= current_err_edge;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      group_bytes_q <= first_found ? next_bytes : merged;
    end
  end

  `ABX_ASSERT_HANDSHAKE(GroupStable, grp_valid_o, grp_ready_i, grp_o)
  `ABX_ASSERT_IMPLIES(RetireLanesFromZero, retire_valid_i != '0, retire_valid_i[0])
  `ABX_ASSERT_KNOWN(GroupReadyKnown, grp_ready_i)
  `ABX_ASSERT_KNOWN(RetireValidKnown, retire_valid_i)
  `ABX_ASSERT_NEVER(QueueOverflow, queue_count_q == 2'd3)
  `ABX_ASSERT_NEVER(StageOverwritten, accept && stage_valid_q && !push)
  `ABX_ASSERT_NEVER(HalfWithoutContent, send_half && !open_q && !any_current)
  `ABX_ASSERT_IMPLIES(HalfOnlyOnce, advance && send_half, !half_sent_q)
  `ABX_ASSERT_IMPLIES(ShortRowsFromZero, grp_valid_o && grp_o.kind == GRP_SHORT,
                      grp_o.row_valid[0])
  `ABX_COVER(PackedBreak, advance && first_found && closing.breaks)
  `ABX_ASSERT_IMPLIES(EndsOnRows, grp_valid_o, (grp_o.row_end & ~grp_o.row_valid) == '0)
  `ABX_COVER(FlushBeforeMarker, advance && flushes_rows)
  `ABX_COVER(SeveralNodesInGroup, grp_valid_o && grp_o.row_end[2:0] == 3'b111)

endmodule
