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

  // the retire beat and its jobs' fields wait one cycle in a register, so
  // that no retire or context input reaches the placement logic. the row slot
  // and the grouping of each lane's job are decoded before the register,
  // where the inputs leave time to spare.
  typedef struct packed {
    logic [RowLenW-1:0] row_len;
    in_fmt_e in_fmt;
    logic [5:0] row_slot;
    logic fill;
    logic pack;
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
        job_ctx_t ctx;
        ctx = job_ctx_i[retire_i[i].info.tag];
        stage_ctx_q[i] <= '{
            row_len: ctx.row_len,
            in_fmt: ctx.in_fmt,
            row_slot: row_slot_of(ctx.row_len),
            fill: fills_groups(row_slot_of(ctx.row_len), ctx.op),
            pack: packs_groups(row_slot_of(ctx.row_len), ctx.op)
        };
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
      logic [ 3:0] rows;
      logic [ 3:0] start_block;
      logic [ 3:0] end_block;
      logic [ 3:0] last_rows;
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
      for (int x = 0; x < Rows; x++) begin
        if (incoming[i].pack) begin
          places[x] = place_at(incoming[i], pack_row[i][x], stage_q[i].meta);
          places[x].completes = pack_completes[i][x];
          places[x].breaks = pack_breaks[i][x];
        end else begin
          places[x] = place_at(incoming[i], 3'(x), stage_q[i].meta);
          places[x].completes = incoming[i].edge_last && 3'(x) == last_row_of(incoming[i].row_slot);
        end
      end
      if (stage_lanes_q[i] && !incoming[i].marker && (incoming[i].fill || incoming[i].pack)) begin
        placed[i].start = places[filled[i]].start;
        placed[i].head_end = places[filled[i]].head_end;
        placed[i].word_shift = places[filled[i]].word_shift;
        placed[i].row_index = places[filled[i]].row_index;
        placed[i].completes = places[filled[i]].completes;
        placed[i].breaks = places[filled[i]].breaks;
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
      fill_q <= '0;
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

endmodule
