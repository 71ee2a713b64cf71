`include "abx_assert.svh"

module abx_unpack_intake
  import abx_pkg::*;
  import abx_unpack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    input  logic    [RetireWidth-1:0] retire_valid_i,
    output logic                      retire_ready_o,
    input  retire_t [RetireWidth-1:0] retire_i,

    // placed pieces, oldest beat first
    output logic   [RetireWidth-1:0] beat_valid_o,
    output piece_t [RetireWidth-1:0] beat_o,
    input  logic                     pop_i
);

  localparam int unsigned Width = RetireWidth;

  localparam int unsigned Rows = MaxRowsPerGroup;
  localparam int unsigned ScanLevels = $clog2(Width);

  // the retire beat and its jobs' fields wait one cycle in a register, so
  // that no retire or context input reaches the placement logic. the row slot,
  // the grouping of each lane's job and each lane's row moves are decoded
  // before the register, where the inputs leave time to spare, so that only
  // the scan and the final selects follow it.
  typedef struct packed {
    logic [RowLenW-1:0] row_len;
    in_fmt_e in_fmt;
    logic [5:0] row_slot;
    logic [2:0] rows_case;  // 2, 4 or 8 rows a group, one-hot
    logic fill;
    logic pack;
  } lane_ctx_t;

  // free row after a lane for each free row before it, one-hot, so that
  // the scan composes maps with and-or terms and no decoder
  typedef logic [Rows-1:0] row_hot_t;
  typedef row_hot_t [Rows-1:0] row_map_t;

  // for each free row before the lane: the free row after it and, for packed
  // nodes, the row it takes and whether it completes or breaks the group
  typedef struct packed {
    row_map_t next_row;
    logic [Rows-1:0][2:0] pack_row;
    logic [Rows-1:0] pack_completes;
    logic [Rows-1:0] pack_breaks;
  } lane_moves_t;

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

  // a packed node starts at the next multiple of its first block and, at its end, moves the
  // free row to the end of its last block; a node that does not fit breaks the group
  typedef struct packed {
    row_hot_t next_row;
    logic [2:0] pack_row;
    logic completes;
    logic breaks;
  } row_move_t;

  // first block of 2, 4 or 8 rows, or no node start
  localparam int unsigned StartCases = 4;
  // last block of 2, 4 or 8 rows, a last edge that does not end the node, or no last edge
  localparam int unsigned StepCases = 5;

  function automatic row_move_t pack_move(input int row, input int rows_log2, input int start,
                                          input int step);
    logic [3:0] rows;
    logic [3:0] at;
    logic [3:0] after;
    row_move_t move;
    rows = 4'd1 << rows_log2;
    at = (start < 3) ? round_up(4'(row), 4'd2 << start) : 4'(row);
    move.breaks = row != 0 && at >= rows;
    if (at >= rows) begin
      at = '0;
    end
    after = at;
    if (step < 3) begin
      after = round_up(at + 4'd1, 4'd2 << step);
    end else if (step == 3) begin
      after = at + 4'd1;
    end
    move.completes = step < 4 && after >= rows;
    move.pack_row  = 3'(at);
    move.next_row  = row_hot_t'(1) << ((after >= rows) ? 3'd0 : 3'(after));
    return move;
  endfunction

  // a == b - 1 without a borrow chain: a ^ b must be a low mask that ends one
  // bit above the trailing ones of a. b = 0 never matches, and no data entry has it.
  function automatic logic is_before(input logic [31:0] value, input logic [31:0] next);
    logic [31:0] differ;
    differ = value ^ next;
    return differ[0] && (value & differ) == (differ >> 1);
  endfunction

  // every move is a constant of the row count and the start and step cases, and
  // the cases are formed for each row count, so that the late node end, degree
  // and job fields only select among them
  function automatic lane_moves_t moves_of(input logic valid, input retire_t entry,
                                           input lane_ctx_t ctx);
    lane_moves_t moves;
    logic marker;
    logic node_start;
    logic node_end;
    logic edge_last;
    logic [31:0] degree;
    logic [2:0][StartCases-1:0] start_case;
    logic [2:0][StepCases-1:0] step_case;

    marker = entry.meta.kind == ENT_MARKER;
    edge_last = entry.meta.edge_last;
    node_start = entry.meta.edge_first && entry.meta.pos == '0;
    node_end = edge_last && is_before(entry.meta.pos, entry.info.degree);
    degree = entry.info.degree;

    for (int r = 0; r < 3; r++) begin
      logic [3:0] rows;
      logic [3:0] start_block;
      logic [3:0] end_block;
      logic [3:0] last_rows;
      rows = 4'd2 << r;
      last_rows = 4'((degree - 32'd1) & 32'(rows - 4'd1)) + 4'd1;
      start_block = (degree > 32'(rows >> 1)) ? rows : block_of(4'(degree));
      // a node of more than eight groups adds its last group into a used partial, so it
      // shares no group
      end_block = (degree > (32'(rows) << 3)) ? rows : block_of(last_rows);
      for (int block = 0; block < 3; block++) begin
        start_case[r][block] = node_start && start_block == 4'd2 << block;
        step_case[r][block]  = node_end && end_block == 4'd2 << block;
      end
      start_case[r][3] = !node_start;
      step_case[r][3]  = edge_last && !node_end;
      step_case[r][4]  = !edge_last;
    end

    for (int x = 0; x < Rows; x++) begin
      row_move_t move;
      move = '0;
      for (int r = 0; r < 3; r++) begin
        for (int start = 0; start < StartCases; start++) begin
          for (int step = 0; step < StepCases; step++) begin
            if (ctx.rows_case[r] && start_case[r][start] && step_case[r][step]) begin
              move |= pack_move(x, r + 1, start, step);
            end
          end
        end
      end
      moves.pack_breaks[x] = move.breaks;
      moves.pack_completes[x] = move.completes;
      moves.pack_row[x] = move.pack_row;
      moves.next_row[x] = move.next_row;
      if (!valid || !ctx.pack) begin
        moves.next_row[x] = row_hot_t'(1) << x;
      end
      if (valid && marker) begin
        moves.next_row[x] = row_hot_t'(1);
      end else if (valid && ctx.fill && edge_last) begin
        moves.next_row[x] = '0;
        for (int r = 0; r < 3; r++) begin
          moves.next_row[x] |= ctx.rows_case[r] ? row_hot_t'(1) << ((x + 1) % (2 << r)) : '0;
        end
      end
    end
    return moves;
  endfunction

  logic stage_valid_q;
  logic [Width-1:0] stage_lanes_q;
  retire_t [Width-1:0] stage_q;
  lane_ctx_t [Width-1:0] stage_ctx_q;
  lane_moves_t [Width-1:0] stage_moves_q;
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

  // each job's fields are decoded before the tag selects them, so that the
  // late tag meets only the select
  lane_ctx_t [NumJobs-1:0] job_lane_ctx;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      logic [5:0] row_slot;
      row_slot = row_slot_of(job_ctx_i[j].row_len);
      job_lane_ctx[j].row_len = job_ctx_i[j].row_len;
      job_lane_ctx[j].in_fmt = job_ctx_i[j].in_fmt;
      job_lane_ctx[j].row_slot = row_slot;
      job_lane_ctx[j].rows_case = {
        row_slot == 6'd8, row_slot == 6'd16, row_slot != 6'd8 && row_slot != 6'd16
      };
      job_lane_ctx[j].fill = fills_groups(row_slot, job_ctx_i[j].op);
      job_lane_ctx[j].pack = packs_groups(row_slot, job_ctx_i[j].op);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_q <= retire_i;
      for (int i = 0; i < Width; i++) begin
        stage_ctx_q[i] <= job_lane_ctx[retire_i[i].info.tag];
        stage_moves_q[i] <= moves_of(
            retire_valid_i[i], retire_i[i], job_lane_ctx[retire_i[i].info.tag]
        );
      end
    end
  end

  // intake
  logic   [Width-1:0] lane_valid;
  piece_t [Width-1:0] incoming;

  assign lane_valid = stage_valid_q ? stage_lanes_q : '0;

  for (genvar i = 0; i < Width; i++) begin : g_lane
    assign incoming[i].edge_num = stage_q[i].meta.edge_num;
    assign incoming[i].weight = stage_q[i].meta.weight;
    assign incoming[i].info = stage_q[i].info;
    assign incoming[i].fill = stage_ctx_q[i].fill;
    assign incoming[i].pack = stage_ctx_q[i].pack;
    assign incoming[i].node_start = stage_q[i].meta.edge_first && stage_q[i].meta.pos == '0;
    assign incoming[i].breaks = 1'b0;

    abx_unpack_lane u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .valid_i          (lane_valid[i]),
        .retire_i         (stage_q[i]),
        .row_len_i        (stage_ctx_q[i].row_len),
        .row_slot_i       (stage_ctx_q[i].row_slot),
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

  // row count after a lane as a map of the count before it, so that the lanes
  // combine in a log tree instead of a chain
  function automatic row_hot_t then_row(input row_hot_t first, input row_map_t second);
    row_hot_t row;
    row = '0;
    for (int y = 0; y < Rows; y++) begin
      row |= first[y] ? second[y] : '0;
    end
    return row;
  endfunction

  function automatic row_map_t then_map(input row_map_t first, input row_map_t second);
    row_map_t both;
    for (int x = 0; x < Rows; x++) begin
      both[x] = then_row(first[x], second);
    end
    return both;
  endfunction

  // filled rows are placed at intake, so the group logic sees final rows
  piece_t [Width-1:0] placed;
  row_hot_t fill_q;
  row_hot_t fill_after;
  row_map_t [Width-1:0] upto_map;
  row_hot_t [Width-1:0] filled;

  // the free row before the beat enters the scan as lane 0's map, one that
  // sends every row to it, and lane i takes the map of lane i - 1
  always_comb begin
    upto_map[0] = {Rows{fill_q}};
    for (int i = 1; i < Width; i++) begin
      upto_map[i] = stage_moves_q[i-1].next_row;
    end
    for (int level = 0; level < ScanLevels; level++) begin
      row_map_t [Width-1:0] below;
      below = upto_map;
      for (int i = 0; i < Width; i++) begin
        if (i >= (1 << level)) begin
          upto_map[i] = then_map(below[i-(1<<level)], below[i]);
        end
      end
    end
    for (int i = 0; i < Width; i++) begin
      filled[i] = upto_map[i][0];
    end
    fill_after = then_row(filled[Width-1], stage_moves_q[Width-1].next_row);
  end

  // where a short row's piece sits in its group
  typedef struct packed {
    logic [8:0] start;
    logic [8:0] head_end;
    logic [2:0] word_shift;
    logic [2:0] row_index;
    logic completes;
    logic breaks;
  } row_place_t;

  function automatic row_place_t place_at(input piece_t piece, input logic [2:0] row,
                                          input rob_meta_t meta);
    logic [2:0] slot_shift;
    logic [8:0] row_off;
    row_place_t place;
    unique case (piece.row_slot)
      6'd8: slot_shift = 3'd3;
      6'd16: slot_shift = 3'd4;
      default: slot_shift = 3'd5;
    endcase
    unique case (piece.fmt)
      IN_FP32: slot_shift = slot_shift + 3'd2;
      IN_BF16: slot_shift = slot_shift + 3'd1;
      default: ;
    endcase
    row_off = 9'(meta.row_off);
    place.start = row_off + (9'(row) << slot_shift);
    place.head_end = row_off + 9'(meta.byte_len) + (9'(row) << slot_shift);
    place.word_shift = row << (slot_shift - 3'd3);
    place.row_index = row;
    place.completes = 1'b0;
    place.breaks = 1'b0;
    return place;
  endfunction

  // every lane places its piece for each free row that the scan can hand it, so
  // that the scan's result only selects and no add follows it
  always_comb begin
    placed = incoming;
    for (int i = 0; i < Width; i++) begin
      row_place_t [Rows-1:0] places;
      row_place_t place;
      for (int x = 0; x < Rows; x++) begin
        if (incoming[i].pack) begin
          places[x] = place_at(incoming[i], stage_moves_q[i].pack_row[x], stage_q[i].meta);
          places[x].completes = stage_moves_q[i].pack_completes[x];
          places[x].breaks = stage_moves_q[i].pack_breaks[x];
        end else begin
          places[x] = place_at(incoming[i], 3'(x), stage_q[i].meta);
          places[x].completes = incoming[i].edge_last && 3'(x) == last_row_of(incoming[i].row_slot);
        end
      end
      place = '0;
      for (int x = 0; x < Rows; x++) begin
        place |= filled[i][x] ? places[x] : '0;
      end
      if (stage_lanes_q[i] && !incoming[i].marker && (incoming[i].fill || incoming[i].pack)) begin
        placed[i].start = place.start;
        placed[i].head_end = place.head_end;
        placed[i].word_shift = place.word_shift;
        placed[i].row_index = place.row_index;
        placed[i].completes = place.completes;
        placed[i].breaks = place.breaks;
        if (incoming[i].fill) begin
          placed[i].group = '0;
        end
      end
    end
  end

  // two-beat queue of placed pieces
  logic [1:0][Width-1:0] queue_valid_q;
  piece_t [1:0][Width-1:0] queue_q;
  logic queue_wr_q;
  logic queue_rd_q;
  logic [1:0] queue_count_q;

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
      fill_q <= row_hot_t'(1);
    end else begin
      if (push) begin
        queue_valid_q[queue_wr_q] <= stage_lanes_q;
        queue_wr_q <= !queue_wr_q;
        fill_q <= fill_after;
      end
      if (pop_i) begin
        queue_rd_q <= !queue_rd_q;
      end
      queue_count_q <= queue_count_q + 2'(push) - 2'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[queue_wr_q] <= placed;
    end
  end

  assign beat_valid_o = (queue_count_q != '0) ? queue_valid_q[queue_rd_q] : '0;
  assign beat_o = queue_q[queue_rd_q];

  `ABX_ASSERT_IMPLIES(RetireLanesFromZero, retire_valid_i != '0, retire_valid_i[0])
  `ABX_ASSERT_KNOWN(RetireValidKnown, retire_valid_i)
  `ABX_ASSERT_NEVER(QueueOverflow, queue_count_q == 2'd3)
  `ABX_ASSERT_NEVER(StageOverwritten, accept && stage_valid_q && !push)
  `ABX_ASSERT_NEVER(PopEmpty, pop_i && queue_count_q == '0)
  `ABX_ASSERT(FillRowOneHot, $onehot(fill_q))

endmodule
