`include "abx_assert.svh"

module abx_writeback_combine
  import abx_pkg::*;
#(
    localparam int unsigned LineAddrW = AddrW - 6
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    input  logic       out_valid_i,
    output logic       out_ready_o,
    input  out_piece_t out_i,

    // ordered lines and ends
    output logic                      line_valid_o,
    input  logic                      line_ready_i,
    output logic                      line_end_o,
    output job_tag_t                  line_tag_o,
    output logic      [LineAddrW-1:0] line_addr_o,
    output line_t                     line_data_o,
    output logic      [LineBytes-1:0] line_strb_o,
    output logic      [          5:0] line_rows_o,
    output node_t                     line_node_o,
    output logic                      line_mid_o,
    output status_e                   end_status_o,
    output err_e                      end_err_o,
    output node_t                     end_node_o,
    output edge_idx_t                 end_edge_o
);

  localparam int unsigned PartW = 34;
  localparam int unsigned Digits = 8;
  localparam int unsigned HalfW = AddrW / 2;
  localparam int unsigned CarryW = 4;

  // common stage fields
  typedef struct packed {
    logic       is_end;
    job_tag_t   tag;
    node_t      node;
    logic       row_last;
    logic [1:0] extra_rows;
    logic       row_start;
    logic [6:0] nbytes;
    status_e    status;
    err_e       err;
    node_t      err_node;
    edge_idx_t  err_edge;
  } info_t;

  logic live_q;
  logic advance;
  logic take;

  // stage 1 input
  logic s1_valid_q;
  info_t s1_info_q;
  line_t s1_data_q;
  logic [RowBytesW-1:0] s1_row_off_q;
  addr_t s1_base_q;
  logic [15:0] s1_stride_q;

  // stage 2 partial products
  logic s2_valid_q;
  info_t s2_info_q;
  line_t s2_data_q;
  logic [Digits-1:0][PartW-1:0] s2_part_q;
  addr_t s2_base_q;

  // stage 3 byte address
  logic s3_valid_q;
  info_t s3_info_q;
  line_t s3_data_q;
  logic [HalfW-1:0] s3_low_q;
  logic [CarryW-1:0] s3_carry_q;
  logic [HalfW-1:0] s3_high_q;
  logic [Digits:0][AddrW-1:0] s3_terms;
  logic [HalfW+CarryW-1:0] s3_low_sum;
  logic [HalfW-1:0] s3_high_sum;
  logic [LineAddrW-HalfW:0] s4_low_next;
  logic [HalfW-1:0] s4_high;
  logic [HalfW-1:0] s4_high_next;

  // stage 4 line fragments
  logic s4_valid_q;
  // size unused after strobes
  /* verilator lint_off UNUSEDSIGNAL */
  info_t s4_info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t s4_rot_q;
  logic [LineAddrW-1:0] s4_line_q;
  logic [LineAddrW-1:0] s4_line_next_q;
  logic [LineBytes-1:0] s4_lo_strb_q;
  logic [LineBytes-1:0] s4_hi_strb_q;
  logic s4_has_hi_q;
  logic s4_lo_full_q;

  logic [5:0] frag_off;
  logic [7:0] frag_end;
  logic [LineBytes-1:0][5:0] frag_src;
  line_t frag_rot;
  logic [LineBytes-1:0] frag_lo;
  logic [LineBytes-1:0] frag_hi;

  // open line
  logic open_valid_q;
  job_tag_t open_tag_q;
  logic [LineAddrW-1:0] open_line_q;
  line_t open_data_q;
  logic [LineBytes-1:0] open_strb_q;
  logic [5:0] open_rows_q;
  node_t open_node_q;
  logic open_mid_q;
  logic replay_q;

  logic match;
  line_t lo_data;
  line_t hi_data;
  line_t merged_data;
  logic [LineBytes-1:0] merged_strb;
  logic [5:0] merged_rows;
  logic lo_row_end;
  logic hi_row_end;
  logic [5:0] lo_rows;

  logic emit;
  logic emit_end;
  job_tag_t emit_tag;
  logic [LineAddrW-1:0] emit_line;
  line_t emit_data;
  logic [LineBytes-1:0] emit_strb;
  logic [5:0] emit_rows;
  node_t emit_node;
  logic emit_mid;

  typedef enum logic [2:0] {
    OPEN_KEEP  = 3'd0,
    OPEN_CLEAR = 3'd1,
    OPEN_MERGE = 3'd2,
    OPEN_LO    = 3'd3,
    OPEN_HI    = 3'd4
  } open_next_e;
  open_next_e open_next;
  logic replay_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // pipe moves as one
  assign advance = live_q && (!s4_valid_q || take);
  assign out_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= out_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      // stage 1 load
      s1_info_q.is_end <= out_i.kind == OUT_JOB_END;
      s1_info_q.tag <= out_i.tag;
      s1_info_q.node <= out_i.node;
      s1_info_q.row_last <= out_i.row_last;
      s1_info_q.extra_rows <= out_i.extra_rows;
      s1_info_q.row_start <= out_i.row_off == '0;
      s1_info_q.nbytes <= out_i.nbytes;
      s1_info_q.status <= out_i.status;
      s1_info_q.err <= out_i.err;
      s1_info_q.err_node <= out_i.err_node;
      s1_info_q.err_edge <= out_i.err_edge;
      s1_data_q <= out_i.data;
      s1_row_off_q <= out_i.row_off;
      s1_base_q <= job_ctx_i[out_i.tag].out_base;
      s1_stride_q <= job_ctx_i[out_i.tag].out_stride;

      // stage 2 load
      s2_info_q <= s1_info_q;
      s2_data_q <= s1_data_q;
      for (int k = 0; k < Digits; k++) begin
        s2_part_q[k] <= PartW'(s1_info_q.node) * PartW'(s1_stride_q[2*k+:2]);
      end
      s2_base_q <= s1_base_q + AddrW'(s1_row_off_q);

      // stage 3 load
      s3_info_q <= s2_info_q;
      s3_data_q <= s2_data_q;
      s3_low_q <= s3_low_sum[HalfW-1:0];
      s3_carry_q <= s3_low_sum[HalfW+:CarryW];
      s3_high_q <= s3_high_sum;

      // stage 4 load
      s4_info_q <= s3_info_q;
      s4_rot_q <= frag_rot;
      s4_line_q <= {s4_high, s3_low_q[HalfW-1:6]};
      s4_line_next_q <= {
        s4_low_next[LineAddrW-HalfW] ? s4_high_next : s4_high,
        s4_low_next[LineAddrW-HalfW-1:0]
      };
      s4_lo_strb_q <= frag_lo;
      s4_hi_strb_q <= frag_hi;
      s4_has_hi_q <= frag_end > 8'd64;
      s4_lo_full_q <= frag_end >= 8'd64;
    end
  end

  // split address sum
  always_comb begin
    s3_terms[0] = s2_base_q;
    for (int k = 0; k < Digits; k++) begin
      s3_terms[k+1] = AddrW'(s2_part_q[k]) << (2 * k);
    end
    s3_low_sum = '0;
    s3_high_sum = '0;
    for (int k = 0; k <= Digits; k++) begin
      s3_low_sum = s3_low_sum + (HalfW + CarryW)'(s3_terms[k][HalfW-1:0]);
      s3_high_sum = s3_high_sum + s3_terms[k][AddrW-1:HalfW];
    end
  end

  // line and next line
  assign s4_high = s3_high_q + HalfW'(s3_carry_q);
  assign s4_high_next = s3_high_q + HalfW'(s3_carry_q) + HalfW'(1);
  assign s4_low_next = (LineAddrW - HalfW + 1)'(s3_low_q[HalfW-1:6]) + (LineAddrW - HalfW + 1)'(1);

  // rotation and strobes
  assign frag_off = s3_low_q[5:0];
  assign frag_end = 8'(frag_off) + 8'(s3_info_q.nbytes);

  // the source byte index is formed in its own 6-bit signal, because inside
  // the part-select it would widen to 32 bits and point outside the line
  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      frag_src[i] = 6'(i) - frag_off;
      frag_rot[8*i+:8] = s3_data_q[8*frag_src[i]+:8];
      frag_lo[i] = 8'(i) >= 8'(frag_off) && 8'(i) < frag_end;
      frag_hi[i] = 8'(i) + 8'd64 < frag_end;
    end
  end

  // combine into the open line
  assign match = open_valid_q && open_tag_q == s4_info_q.tag && open_line_q == s4_line_q;
  assign lo_row_end = s4_info_q.row_last && !s4_has_hi_q;
  assign hi_row_end = s4_info_q.row_last;
  assign lo_rows = lo_row_end ? 6'(s4_info_q.extra_rows) + 6'd1 : 6'd0;

  // zero outside the strobes
  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      lo_data[8*i+:8] = s4_lo_strb_q[i] ? s4_rot_q[8*i+:8] : 8'h00;
      hi_data[8*i+:8] = s4_hi_strb_q[i] ? s4_rot_q[8*i+:8] : 8'h00;
      merged_data[8*i+:8] = (s4_lo_strb_q[i] && !replay_q) ? s4_rot_q[8*i+:8] : open_data_q[8*i+:8];
    end
    merged_strb = open_strb_q | s4_lo_strb_q;
    merged_rows = open_rows_q + (replay_q ? 6'd0 : lo_rows);
  end

  // a piece that closes another open line and fills its own first line would
  // emit two lines at once, so it is replayed in a second cycle
  always_comb begin
    emit = 1'b0;
    emit_end = 1'b0;
    emit_tag = open_tag_q;
    emit_line = open_line_q;
    emit_data = open_data_q;
    emit_strb = open_strb_q;
    emit_rows = open_rows_q;
    emit_node = open_node_q;
    emit_mid = open_mid_q;
    open_next = OPEN_KEEP;
    replay_set = 1'b0;
    take = 1'b0;

    if (s4_valid_q) begin
      if (s4_info_q.is_end) begin
        if (open_valid_q) begin
          emit = 1'b1;
          open_next = OPEN_CLEAR;
        end else begin
          emit = 1'b1;
          emit_end = 1'b1;
          emit_tag = s4_info_q.tag;
          take = 1'b1;
        end
      end else if (match) begin
        emit_data = merged_data;
        emit_strb = merged_strb;
        emit_rows = merged_rows;
        take = 1'b1;
        if (s4_has_hi_q) begin
          emit = 1'b1;
          open_next = OPEN_HI;
        end else if (s4_lo_full_q) begin
          emit = 1'b1;
          open_next = OPEN_CLEAR;
        end else begin
          open_next = OPEN_MERGE;
        end
      end else if (open_valid_q) begin
        emit = 1'b1;
        open_next = OPEN_LO;
        if (s4_has_hi_q || s4_lo_full_q) begin
          replay_set = 1'b1;
        end else begin
          take = 1'b1;
        end
      end else begin
        emit_tag = s4_info_q.tag;
        emit_line = s4_line_q;
        emit_data = lo_data;
        emit_strb = s4_lo_strb_q;
        emit_rows = lo_rows;
        emit_node = s4_info_q.node;
        emit_mid = !s4_info_q.row_start;
        take = 1'b1;
        if (s4_has_hi_q) begin
          emit = 1'b1;
          open_next = OPEN_HI;
        end else if (s4_lo_full_q) begin
          emit = 1'b1;
          open_next = OPEN_CLEAR;
        end else begin
          open_next = OPEN_LO;
        end
      end
    end

    // stall on blocked emit
    if (emit && !line_ready_i) begin
      take = 1'b0;
      open_next = OPEN_KEEP;
      replay_set = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_tag_q   <= '0;
      open_line_q  <= '0;
      open_strb_q  <= '0;
      open_rows_q  <= '0;
      open_node_q  <= '0;
      open_mid_q   <= 1'b0;
      replay_q     <= 1'b0;
    end else begin
      if (take) begin
        replay_q <= 1'b0;
      end else if (replay_set) begin
        replay_q <= 1'b1;
      end
      case (open_next)
        OPEN_CLEAR: begin
          open_valid_q <= 1'b0;
          open_strb_q  <= '0;
          open_rows_q  <= '0;
        end
        OPEN_MERGE: begin
          open_strb_q <= merged_strb;
          open_rows_q <= merged_rows;
        end
        OPEN_LO: begin
          open_valid_q <= 1'b1;
          open_tag_q   <= s4_info_q.tag;
          open_line_q  <= s4_line_q;
          open_strb_q  <= s4_lo_strb_q;
          open_rows_q  <= lo_rows;
          open_node_q  <= s4_info_q.node;
          open_mid_q   <= !s4_info_q.row_start;
        end
        OPEN_HI: begin
          open_valid_q <= 1'b1;
          open_tag_q   <= s4_info_q.tag;
          open_line_q  <= s4_line_next_q;
          open_strb_q  <= s4_hi_strb_q;
          open_rows_q  <= 6'(hi_row_end);
          open_node_q  <= s4_info_q.node;
          open_mid_q   <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (open_next)
      OPEN_MERGE: open_data_q <= merged_data;
      OPEN_LO: open_data_q <= lo_data;
      OPEN_HI: open_data_q <= hi_data;
      default: ;
    endcase
  end

  assign line_valid_o = emit;
  assign line_end_o = emit_end;
  assign line_tag_o = emit_tag;
  assign line_addr_o = emit_line;
  assign line_data_o = emit_data;
  assign line_strb_o = emit_strb;
  assign line_rows_o = emit_rows;
  assign line_node_o = emit_node;
  assign line_mid_o = emit_mid;
  assign end_status_o = s4_info_q.status;
  assign end_err_o = s4_info_q.err;
  assign end_node_o = s4_info_q.err_node;
  assign end_edge_o = s4_info_q.err_edge;

  `ABX_ASSERT_HANDSHAKE(PieceHeld, out_valid_i, out_ready_o, out_i)
  `ABX_ASSERT_HANDSHAKE(LineHeld, line_valid_o, line_ready_i, {line_end_o, line_tag_o, line_addr_o,
                                                               line_strb_o})
  `ABX_ASSERT_IMPLIES(PieceSize, out_valid_i && out_i.kind == OUT_ROW,
                      out_i.nbytes != '0 && out_i.nbytes <= 7'd64)
  `ABX_ASSERT_NEVER(EmptyLine, line_valid_o && !line_end_o && line_strb_o == '0)
  `ABX_ASSERT_IMPLIES(SharedRowsInLine, s4_valid_q && !s4_info_q.is_end && s4_info_q.extra_rows != '0,
                      s4_info_q.row_last && s4_info_q.row_start && !s4_has_hi_q)
  `ABX_ASSERT_NEVER(
      OverlapInLine,
      s4_valid_q && match && !replay_q && !s4_info_q.is_end && (open_strb_q & s4_lo_strb_q) != '0)

`ifndef SYNTHESIS
  line_t line_mask;
  line_t open_mask;

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      line_mask[8*i+:8] = {8{line_strb_o[i]}};
      open_mask[8*i+:8] = {8{open_strb_q[i]}};
    end
  end

  `ABX_ASSERT_IMPLIES(LineDataKnown, line_valid_o && !line_end_o, !$isunknown(line_data_o))
  `ABX_ASSERT_NEVER(LineDataOutsideStrobes,
                    line_valid_o && !line_end_o && (line_data_o & ~line_mask) != '0)
  `ABX_ASSERT_NEVER(OpenDataOutsideStrobes, open_valid_q && (open_data_q & ~open_mask) != '0)
`endif

endmodule
