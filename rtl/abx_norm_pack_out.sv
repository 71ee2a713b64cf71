`include "abx_assert.svh"

module abx_norm_pack_out
  import abx_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  job_ctx_t   [NumJobs-1:0]            job_ctx_i,
    input  logic       [NumJobs-1:0]            job_abort_i,
    input  logic                                entry_valid_i,
    output logic                                entry_ready_o,
    input  logic       [        1:0]            entry_kind_i,
    input  job_tag_t                            entry_tag_i,
    input  node_t                               entry_node_i,
    input  logic       [RowLenW-1:0]            entry_elem_i,
    input  logic       [        5:0]            entry_lanes_i,
    input  logic       [        1:0]            entry_extra_rows_i,
    input  logic                                entry_row_first_i,
    input  logic                                entry_row_last_i,
    input  logic       [       31:0]            entry_count_i,
    input  status_e                             entry_status_i,
    input  err_e                                entry_err_i,
    input  node_t                               entry_err_node_i,
    input  edge_idx_t                           entry_err_edge_i,
    input  logic       [Lanes/2-1:0][LaneW-1:0] entry_payload_i,
    output logic                                out_valid_o,
    input  logic                                out_ready_i,
    output out_piece_t                          out_o
);

  localparam logic [1:0] EntryChunk = 2'd0;
  localparam logic [1:0] EntryZeros = 2'd1;
  localparam logic [1:0] EntryEnd = 2'd2;
  localparam int unsigned PieceBytes = LineBytes;
  localparam int unsigned EntryLanes = Lanes / 2;
  localparam int unsigned PieceUnits = LineBytes / 16;

  // waiver: only the output settings of the job are read here
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] elem_bytes;
  logic [RowBytesW-1:0] span_bytes;
  logic [RowBytesW-1:0] left_bytes;
  logic [RowBytesW-1:0] offset_q;
  logic shared;
  logic [2:0] rows_done_q;
  logic [1:0] row_node_low;
  logic [5:0] line_off;
  logic [RowBytesW-1:0] room_bytes;
  logic [RowBytesW-1:0] piece_bytes;
  logic [2:0] piece_rows;
  logic [2:0] room_rows;
  logic [31:0] zero_index_q;
  logic skip_q;
  logic row_start;
  logic drop;
  logic span_end;
  logic load;
  logic advance;

  assign ctx = job_ctx_i[entry_tag_i];
  assign elem_bytes = (ctx.out_fmt == OUT_BF16) ? 3'd2 : 3'd4;

  // entry span in bytes
  assign span_bytes = (entry_kind_i == EntryChunk)
      ? RowBytesW'(entry_lanes_i) * RowBytesW'(elem_bytes)
      : RowBytesW'(ctx.row_len) * RowBytesW'(elem_bytes);
  assign left_bytes = span_bytes - offset_q;

  // rows that share an entry are 16 or 32 bytes and start at a multiple of their
  // size, so the line offset needs only the low node bits.
  assign shared = entry_kind_i == EntryChunk && entry_extra_rows_i != '0;
  assign row_node_low = entry_node_i[1:0] + rows_done_q[1:0];
  assign line_off = ctx.out_base[5:0]
      + (ctx.out_row_bytes[4] ? {row_node_low, 4'd0} : {row_node_low[0], 5'd0});
  assign room_bytes = shared ? RowBytesW'(PieceBytes) - RowBytesW'(line_off) : RowBytesW'(PieceBytes);
  assign span_end = left_bytes <= room_bytes;
  assign piece_bytes = span_end ? left_bytes : room_bytes;
  assign piece_rows = ctx.out_row_bytes[4] ? piece_bytes[6:4] : {1'b0, piece_bytes[6:5]};
  assign room_rows = ctx.out_row_bytes[4] ? room_bytes[6:4] : {1'b0, room_bytes[6:5]};

  // the abort is sampled only where a row begins, so no row is cut short
  assign row_start = offset_q == '0 && (entry_kind_i == EntryZeros || entry_row_first_i);
  assign drop = entry_kind_i != EntryEnd && (row_start ? job_abort_i[entry_tag_i] : skip_q);

  assign load = !out_valid_o || out_ready_i;
  assign advance = entry_valid_i && (drop || load);

  always_comb begin
    entry_ready_o = 1'b0;
    if (advance) begin
      unique case (entry_kind_i)
        EntryChunk: entry_ready_o = drop || span_end;
        EntryZeros: entry_ready_o = drop || (span_end && zero_index_q + 32'd1 >= entry_count_i);
        default: entry_ready_o = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      zero_index_q <= '0;
      rows_done_q <= '0;
      skip_q <= 1'b0;
    end else if (advance) begin
      // row count by room
      rows_done_q <= entry_ready_o ? '0 : rows_done_q + room_rows;
      if (entry_ready_o) begin
        offset_q <= '0;
        zero_index_q <= '0;
      end else if (span_end) begin
        offset_q <= '0;
        zero_index_q <= zero_index_q + 32'd1;
      end else begin
        offset_q <= offset_q + piece_bytes;
      end
      // skip at every row start
      if (row_start) begin
        skip_q <= drop && entry_kind_i == EntryChunk && !entry_row_last_i;
      end else if (entry_kind_i == EntryChunk && entry_row_last_i && entry_ready_o) begin
        skip_q <= 1'b0;
      end
    end
  end

  // piece register
  out_piece_t piece;
  node_t zero_node_q;

  // next zero-run node
  always_ff @(posedge clk_i) begin
    if (advance && span_end && !entry_ready_o) begin
      zero_node_q <= piece.node + node_t'(1);
    end
  end

  always_comb begin
    piece = '0;
    piece.tag = entry_tag_i;
    piece.node = entry_node_i;
    piece.nbytes = 7'(piece_bytes);
    piece.status = STATUS_OK;
    piece.err = ERR_NONE;
    // piece payload
    for (int unit = 0; unit < PieceUnits; unit++) begin
      logic [2:0] source;
      source = offset_q[6:4] + 3'(unit);
      piece.data[128*unit+:128] = entry_payload_i[4*source+:4];
    end
    unique case (entry_kind_i)
      EntryChunk: begin
        piece.kind = OUT_ROW;
        piece.row_off = RowBytesW'(entry_elem_i) * RowBytesW'(elem_bytes) + offset_q;
        piece.row_last = entry_row_last_i && span_end;
        if (shared) begin
          piece.node = entry_node_i + node_t'(rows_done_q);
          piece.row_off = '0;
          piece.row_last = 1'b1;
          piece.extra_rows = 2'(piece_rows - 3'd1);
        end
      end
      EntryZeros: begin
        piece.kind = OUT_ROW;
        piece.node = (zero_index_q == '0) ? entry_node_i : zero_node_q;
        piece.row_off = offset_q;
        piece.row_last = span_end;
      end
      default: begin
        piece.kind = OUT_JOB_END;
        piece.nbytes = '0;
        piece.status = entry_status_i;
        piece.err = entry_err_i;
        piece.err_node = entry_err_node_i;
        piece.err_edge = entry_err_edge_i;
      end
    endcase
  end

  logic out_valid_q;
  out_piece_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= entry_valid_i && !drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && entry_valid_i && !drop) begin
      out_q <= piece;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  `ABX_ASSERT_KNOWN(EntryValidKnown, entry_valid_i)
  `ABX_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `ABX_ASSERT_HANDSHAKE(OutStable, out_valid_o, out_ready_i, out_o)
  `ABX_ASSERT_IMPLIES(PieceSize, out_valid_o && out_o.kind == OUT_ROW,
                      out_o.nbytes != '0 && out_o.nbytes <= 7'(PieceBytes))
  `ABX_ASSERT_IMPLIES(EntryKindLegal, entry_valid_i, entry_kind_i != 2'd3)
  `ABX_ASSERT_IMPLIES(OnlyChunksCarryData, entry_valid_i && entry_kind_i != EntryChunk,
                      entry_payload_i == '0)
  `ABX_ASSERT_NEVER(ZeroRowCut,
                    entry_valid_i && entry_kind_i == EntryZeros && offset_q != '0 && drop)
  `ABX_ASSERT_IMPLIES(ZeroRunNotEmpty, entry_valid_i && entry_kind_i == EntryZeros,
                      entry_count_i != '0)
  `ABX_ASSERT_IMPLIES(ChunkNotEmpty, entry_valid_i && entry_kind_i == EntryChunk,
                      entry_lanes_i != '0 && entry_lanes_i <= 6'(EntryLanes))
  `ABX_ASSERT_IMPLIES(SharedRowsWhole, entry_valid_i && shared,
                      (ctx.out_row_bytes == RowBytesW'(16) || ctx.out_row_bytes == RowBytesW'(32))
                      && line_off[3:0] == '0 && (ctx.out_row_bytes[4] || !line_off[4])
                      && (piece_bytes & (ctx.out_row_bytes - RowBytesW'(1))) == '0
                      && 32'(span_bytes) == 32'(ctx.out_row_bytes) * (32'(entry_extra_rows_i) + 1))
  `ABX_COVER(SharedRowsSplitAtLine, entry_valid_i && shared && !span_end)

endmodule
