`include "abx_assert.svh"

module abx_unpack_lane
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  valid_i,
    input retire_t               retire_i,
    input logic    [RowLenW-1:0] row_len_i,
    input logic    [        5:0] row_slot_i,
    input in_fmt_e               in_fmt_i,

    output logic           marker_o,
    output logic           completes_o,
    output logic           node_end_o,
    output logic           edge_last_o,
    output logic           straddle_o,
    output logic    [ 8:0] start_o,
    output logic    [ 8:0] head_end_o,
    output logic    [ 6:0] tail_end_o,
    output logic           half_reach_o,
    output logic           tail_half_reach_o,
    output logic           short_row_o,
    output in_fmt_e        fmt_o,
    output logic    [31:0] group_o,
    output logic    [ 3:0] chunk_o,
    output logic    [ 2:0] row_index_o,
    output logic    [ 6:0] lane_count_o,
    output logic    [ 6:0] tail_lanes_o,
    output logic    [ 5:0] row_slot_o,
    output logic    [ 2:0] word_shift_o,
    output err_e           err_o,
    output line_t          data_o
);

  localparam int unsigned PosW = 10;
  localparam logic [31:0] CanonNan32 = 32'h7FC0_0000;
  localparam logic [15:0] CanonNan16 = 16'h7FC0;

  rob_meta_t meta;
  logic [1:0] elem_shift;
  logic [RowLenW-1:0] row_len;
  logic [5:0] row_slot;
  logic [1:0] rows_log2;
  logic [2:0] slot_log2;
  logic [PosW-1:0] chunk_bytes;
  logic [PosW-1:0] start;
  logic [PosW-1:0] stop;
  logic [2:0] row_index;
  logic unused_meta;
  logic [RowLenW-1:0] lanes_left;
  logic last_edge;

  assign meta = retire_i.meta;
  assign row_len = row_len_i;
  assign row_slot = row_slot_i;
  assign short_row_o = row_slot != '0;
  assign fmt_o = in_fmt_i;
  assign marker_o = meta.kind == ENT_MARKER;

  // element size and row slot geometry
  always_comb begin
    unique case (in_fmt_i)
      IN_FP32: elem_shift = 2'd2;
      IN_BF16: elem_shift = 2'd1;
      default: elem_shift = 2'd0;
    endcase
    unique case (row_slot)
      6'd8: begin
        slot_log2 = 3'd3;
        rows_log2 = 2'd3;
      end
      6'd16: begin
        slot_log2 = 3'd4;
        rows_log2 = 2'd2;
      end
      default: begin
        slot_log2 = 3'd5;
        rows_log2 = 2'd1;
      end
    endcase
  end

  assign chunk_bytes = PosW'(64) << elem_shift;
  assign row_index   = 3'(meta.pos) & 3'((1 << rows_log2) - 1);
  assign last_edge   = meta.pos == retire_i.info.degree - 1;

  // position in the group
  always_comb begin
    if (short_row_o) begin
      start = ((PosW'(row_index) << slot_log2) << elem_shift) + PosW'(meta.row_off);
    end else begin
      start = PosW'(meta.row_off) & (chunk_bytes - 1'b1);
    end
  end

  assign stop = start + PosW'(meta.byte_len);
  assign start_o = 9'(start);
  assign straddle_o = !short_row_o && stop > chunk_bytes;
  assign head_end_o = straddle_o ? 9'(chunk_bytes) : 9'(stop);
  assign tail_end_o = straddle_o ? 7'(stop - chunk_bytes) : '0;
  assign half_reach_o = !short_row_o && stop >= (chunk_bytes >> 1);
  assign tail_half_reach_o = straddle_o && (stop - chunk_bytes) >= (chunk_bytes >> 1);

  always_comb begin
    if (short_row_o) begin
      completes_o = meta.edge_last && (row_index == 3'((1 << rows_log2) - 1) || last_edge);
    end else begin
      completes_o = meta.edge_last || stop >= chunk_bytes;
    end
  end

  assign node_end_o = meta.edge_last && last_edge;
  assign edge_last_o = meta.edge_last;
  assign tail_lanes_o = tail_end_o >> elem_shift;
  assign row_index_o = row_index;
  assign row_slot_o = row_slot;
  assign group_o = short_row_o ? meta.pos >> rows_log2 : meta.pos;
  assign chunk_o = short_row_o ? '0 : 4'(meta.row_off >> (4'd6 + 4'(elem_shift)));
  assign lanes_left = row_len - (RowLenW'(chunk_o) << 6);
  assign unused_meta = ^{meta.weight, meta.edge_num, meta.slot, meta.edge_first, meta.slot_last};
  assign lane_count_o = (short_row_o || lanes_left < RowLenW'(Lanes)) ? 7'(lanes_left) : 7'(Lanes);

  always_comb begin
    if (meta.err != ERR_NONE) begin
      err_o = meta.err;
    end else if (retire_i.data_err && !marker_o) begin
      err_o = ERR_FEAT_READ;
    end else begin
      err_o = ERR_NONE;
    end
  end

  // rotate so that byte x holds group byte x mod 64, all but the row's place
  // in a short-row group, which is whole words and turns after the queue
  logic [5:0] rotate;
  logic [2*LineW-1:0] doubled;
  line_t rotated;

  assign rotate = 6'(meta.row_off) - meta.byte_lo;
  assign word_shift_o = short_row_o ? 3'(((PosW'(row_index) << slot_log2) << elem_shift) >> 3) : '0;
  assign doubled = {retire_i.data, retire_i.data};
  assign rotated = doubled[(7'd64-7'(rotate))*8+:LineW];

  // canonical NaN per element
  always_comb begin
    data_o = rotated;
    if (in_fmt_i == IN_FP32) begin
      for (int w = 0; w < LineW / 32; w++) begin
        if (rotated[32*w+23+:8] == 8'hFF && rotated[32*w+:23] != '0) begin
          data_o[32*w+:32] = CanonNan32;
        end
      end
    end else if (in_fmt_i == IN_BF16) begin
      for (int h = 0; h < LineW / 16; h++) begin
        if (rotated[16*h+7+:8] == 8'hFF && rotated[16*h+:7] != '0) begin
          data_o[16*h+:16] = CanonNan16;
        end
      end
    end
  end

  `ABX_ASSERT_IMPLIES(PieceInsideLine, valid_i && !marker_o,
                      32'(meta.byte_lo) + 32'(meta.byte_len) <= LineBytes)
  `ABX_ASSERT_IMPLIES(PieceNotEmpty, valid_i && !marker_o, meta.byte_len != '0)
  `ABX_ASSERT_IMPLIES(ShortRowFitsSlot, valid_i && !marker_o && short_row_o,
                      stop <= PosW'(Lanes) << elem_shift)
  `ABX_ASSERT_IMPLIES(ElementAligned, valid_i && !marker_o,
                      (start & ((PosW'(1) << elem_shift) - 1'b1)) == '0)

endmodule
