`include "abx_assert.svh"

module abx_unpack
  import abx_pkg::*;
  import abx_unpack_pkg::*;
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

  // facts of the open group, for a half chunk sent with no new piece
  typedef struct packed {
    slot_info_t info;
    logic [31:0] group;
    logic [3:0] chunk;
    logic [31:0] weight;
    in_fmt_e fmt;
  } header_t;

  function automatic line_t rotate_up(input line_t data, input logic [5:0] bytes);
    logic [2*LineW-1:0] doubled;
    doubled = {data, data};
    return doubled[(7'd64-7'(bytes))*8+:LineW];
  endfunction

  logic [Width-1:0] beat_valid;
  piece_t [Width-1:0] queued;
  piece_t [Width-1:0] beat;
  logic pop;
  logic replay_q;
  logic [2:0] start_lane_q;

  // intake and placement
  abx_unpack_intake u_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_ctx_i     (job_ctx_i),
      .retire_valid_i(retire_valid_i),
      .retire_ready_o(retire_ready_o),
      .retire_i      (retire_i),
      .beat_valid_o  (beat_valid),
      .beat_o        (queued),
      .pop_i         (pop)
  );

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
  header_t header_q;
  err_e node_err_q;
  edge_idx_t node_err_edge_q;

  logic out_valid_q;
  logic advance;

  assign advance = !out_valid_q || grp_ready_i;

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

  // row slots of short rows
  logic [MaxRowsPerGroup-1:0] rows_now;
  logic [MaxRowsPerGroup-1:0][31:0] weights_now;
  logic [MaxRowsPerGroup-1:0] ends_now;
  slot_info_t [MaxRowsPerGroup-1:0] infos_now;
  err_e [MaxRowsPerGroup-1:0] row_errs_now;
  edge_idx_t [MaxRowsPerGroup-1:0] row_err_edges_now;
  logic [31:0] lead_group_now;
  err_e open_rows_err;
  edge_idx_t open_rows_err_edge;

  abx_unpack_rows u_rows (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .advance_i       (advance),
      .close_i         (first_found),
      .to_current_i    (to_current),
      .to_next_i       (to_next),
      .has_err_i       (has_err),
      .beat_i          (beat),
      .rows_o          (rows_now),
      .weights_o       (weights_now),
      .ends_o          (ends_now),
      .infos_o         (infos_now),
      .errs_o          (row_errs_now),
      .err_edges_o     (row_err_edges_now),
      .lead_group_o    (lead_group_now),
      .first_err_o     (open_rows_err),
      .first_err_edge_o(open_rows_err_edge)
  );

  assign flushes_rows = closes_marker
      && (closing.fill ? rows_now != '0 : closing.pack && ends_now != '0);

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
      header_q <= '0;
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
  `ABX_ASSERT_KNOWN(GroupReadyKnown, grp_ready_i)
  `ABX_ASSERT_NEVER(HalfWithoutContent, send_half && !open_q && !any_current)
  `ABX_ASSERT_IMPLIES(HalfOnlyOnce, advance && send_half, !half_sent_q)
  `ABX_ASSERT_IMPLIES(ShortRowsFromZero, grp_valid_o && grp_o.kind == GRP_SHORT,
                      grp_o.row_valid[0])
  `ABX_COVER(PackedBreak, advance && first_found && closing.breaks)
  `ABX_ASSERT_IMPLIES(EndsOnRows, grp_valid_o, (grp_o.row_end & ~grp_o.row_valid) == '0)
  `ABX_COVER(FlushBeforeMarker, advance && flushes_rows)
  `ABX_COVER(SeveralNodesInGroup, grp_valid_o && grp_o.row_end[2:0] == 3'b111)

endmodule
