`include "abx_assert.svh"

module abx_cmd_check
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // held until out_valid_o
    input logic                   in_valid_i,
    input logic [DescDataW*2-1:0] desc_i,
    input logic                   fetch_error_i,
    input logic [            1:0] ring_i,
    input logic [           15:0] ring_index_i,
    input logic [           15:0] cpl_index_i,

    // extension slot
    input logic        ext_pair_i,
    input logic        ext_mark_i,
    input logic        ext_rsvd_i,
    input logic        ext_sample_i,
    input logic        ext_replace_i,
    input logic [ 6:0] ext_fanout_i,
    input logic [63:0] ext_seed_i,

    output logic     out_valid_o,
    output job_ctx_t ctx_o
);

  localparam int unsigned ProdW = 49;
  localparam int unsigned RoomW = 39;

  // fence and invalidate unused
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] elem_shift;
  logic [1:0] out_shift;
  logic [RowBytesW-1:0] row_bytes;
  logic [RowBytesW-1:0] out_row_bytes;
  logic short_row;
  logic [4:0] chunks;
  logic [5:0] row_slot;
  logic int8_job;
  logic int32_ok;
  logic [BadBits-1:0] bad_early;
  logic has_ext;
  logic sample_ext;
  logic sample_op;

  // stage registers
  logic s0_valid_q;
  logic [31:0] rows_q;
  logic [15:0] stride_q;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic [3:0][23:0] part_q;
  logic [39:0] prod_lo_q;
  logic [39:0] prod_hi_q;
  logic [BadBits-1:0] bad_q;
  logic [ProdW-1:0] need_q;
  logic [RoomW-1:0] room_q;
  logic rows_zero_q;
  logic [AddrW:0] table_end_q;
  logic feat_checked;
  logic out_checked;
  job_ctx_t ctx_q;
  job_ctx_t ctx_d;
  logic [3:0] rows_per_group;

  assign desc = desc_t'(desc_i);

  // field decode
  always_comb begin
    case (desc.in_fmt)
      2'd0: elem_shift = 2'd2;
      2'd1: elem_shift = 2'd1;
      default: elem_shift = 2'd0;
    endcase
    case (desc.out_fmt)
      2'd1: out_shift = 2'd1;
      default: out_shift = 2'd2;
    endcase
  end

  assign row_bytes = RowBytesW'(desc.row_len) << elem_shift;
  assign out_row_bytes = RowBytesW'(desc.row_len) << out_shift;
  assign short_row = desc.row_len <= RowLenW'(32);
  assign chunks = chunks_of(desc.row_len);
  assign row_slot = row_slot_of(desc.row_len);
  always_comb begin
    case (row_slot)
      6'd8: rows_per_group = 4'd8;
      6'd16: rows_per_group = 4'd4;
      6'd32: rows_per_group = 4'd2;
      default: rows_per_group = 4'd1;
    endcase
  end

  assign has_ext = desc.ext && ext_pair_i;
  assign sample_ext = has_ext && ext_sample_i;
  assign sample_op = desc.op == 3'(OP_SAMPLE);

  assign feat_checked = desc.in_fmt != 2'd3;
  assign out_checked = desc.out_fmt != 2'd3;

  assign int8_job = desc.in_fmt == 2'(IN_INT8);
  assign int32_ok = int8_job && (desc.op == 3'(OP_SUM) || desc.op == 3'(OP_WSUM)
      || desc.op == 3'(OP_MAX) || desc.op == 3'(OP_MIN));

  // checks that need no product
  always_comb begin
    bad_early = '0;
    bad_early[BAD_ROW_LEN] = desc.row_len == '0 || desc.row_len > RowLenW'(MaxRowLen);
    bad_early[BAD_OP] = desc.op > 3'(OP_SAMPLE) || (sample_op && !sample_ext);
    bad_early[BAD_IN_FMT] = desc.in_fmt > 2'(IN_INT8);
    bad_early[BAD_OUT_FMT] = desc.out_fmt > 2'(OUT_INT32)
        || (desc.out_fmt == 2'(OUT_INT32) && !int32_ok && !(sample_op && sample_ext));
    bad_early[BAD_FEAT_ALIGN] = desc.feat_base_lo[5:0] != '0;
    bad_early[BAD_FEAT_STRIDE] = (desc.feat_stride & ((16'd1 << elem_shift) - 16'd1)) != '0
        || desc.feat_stride < 16'(row_bytes);
    bad_early[BAD_OUT_STRIDE] = (desc.out_stride & ((16'd1 << out_shift) - 16'd1)) != '0
        || desc.out_stride < 16'(out_row_bytes);
    bad_early[BAD_OUT_ALIGN] = (desc.out_base_lo[1:0] & ((2'd1 << out_shift) - 2'd1)) != '0;
    bad_early[BAD_STREAM_ALIGN] = desc.rowptr_base_lo[1:0] != '0 || desc.col_base_lo[1:0] != '0
        || (desc.op == 3'(OP_WSUM) && desc.weight_base_lo[1:0] != '0);
    bad_early[BAD_WFRAC] = desc.wfrac != '0 && !(int8_job && desc.op == 3'(OP_WSUM));
    bad_early[BAD_RESERVED] = desc.rsvd0a != '0 || desc.rsvd0c || desc.rsvd5 != '0
        || desc.rsvd11 != '0 || desc.rsvd15 != '0;

    // element sizes of format 3 are undefined
    if (!feat_checked) begin
      bad_early[BAD_FEAT_STRIDE] = 1'b0;
    end
    if (!out_checked) begin
      bad_early[BAD_OUT_STRIDE] = 1'b0;
      bad_early[BAD_OUT_ALIGN]  = 1'b0;
    end

    // extension checks
    bad_early[BAD_FANOUT] = sample_ext && (ext_fanout_i == '0 || ext_fanout_i > 7'(MaxFanout));
    bad_early[BAD_EXT_RESERVED] = has_ext && (!ext_mark_i || ext_rsvd_i);
    bad_early[BAD_EXT_RING] = desc.ext && !ext_pair_i;
    bad_early[BAD_SAMPLE_OP] = sample_op && sample_ext
        && (desc.row_len != RowLenW'(ext_fanout_i) || desc.out_fmt != 2'(OUT_INT32));
  end

  // the fit test (rows - 1) * stride + row_bytes <= lines * 64 is evaluated as
  // rows * stride + row_bytes <= lines * 64 + stride to keep a decrement off the
  // multiplier. the product is built from four 16 x 8 parts over two stages to
  // meet the clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q  <= 1'b0;
      rows_q      <= '0;
      stride_q    <= '0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      part_q      <= '0;
      prod_lo_q   <= '0;
      prod_hi_q   <= '0;
      bad_q       <= '0;
      need_q      <= '0;
      room_q      <= '0;
      rows_zero_q <= 1'b0;
      table_end_q <= '0;
      ctx_q       <= '0;
    end else begin
      s0_valid_q <= in_valid_i;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;

      if (in_valid_i) begin
        rows_q   <= desc.feat_rows;
        stride_q <= desc.feat_stride;
      end

      // stage 1 partial products
      if (s0_valid_q) begin
        part_q[0]   <= 24'(rows_q[15:0]) * 24'(stride_q[7:0]);
        part_q[1]   <= 24'(rows_q[31:16]) * 24'(stride_q[7:0]);
        part_q[2]   <= 24'(rows_q[15:0]) * 24'(stride_q[15:8]);
        part_q[3]   <= 24'(rows_q[31:16]) * 24'(stride_q[15:8]);
        bad_q       <= bad_early;
        rows_zero_q <= desc.feat_rows == '0;
      end

      // stage 2 halves
      if (s1_valid_q) begin
        prod_lo_q <= 40'(part_q[0]) + (40'(part_q[1]) << 16);
        prod_hi_q <= 40'(part_q[2]) + (40'(part_q[3]) << 16);
      end

      // stage 3 sums
      if (s2_valid_q) begin
        need_q <= ProdW'(prod_lo_q) + (ProdW'(prod_hi_q) << 8) + ProdW'(row_bytes);
        room_q <= (RoomW'(desc.feat_lines) << 6) + RoomW'(desc.feat_stride);
        table_end_q <= (AddrW + 1)'({desc.feat_base_hi, desc.feat_base_lo})
            + ((AddrW + 1)'(desc.feat_lines) << 6);
      end

      // stage 4 context
      if (s3_valid_q) begin
        ctx_q <= ctx_d;
      end
    end
  end

  always_comb begin
    ctx_d = '0;
    ctx_d.ring = ring_i;
    ctx_d.ring_index = ring_index_i;
    ctx_d.cpl_index = cpl_index_i;
    if (fetch_error_i) begin
      ctx_d.fetch_error = 1'b1;
    end else begin
      ctx_d.job_id = desc.job_id;
      ctx_d.op = op_e'(desc.op);
      ctx_d.in_fmt = in_fmt_e'(desc.in_fmt);
      ctx_d.out_fmt = out_fmt_e'(desc.out_fmt);
      ctx_d.relu = desc.relu;
      ctx_d.bypass = desc.bypass;
      ctx_d.irq_en = desc.irq_en;
      ctx_d.int8_scale = desc.int8_scale;
      ctx_d.wfrac = desc.wfrac;
      ctx_d.node_first = desc.node_first;
      ctx_d.node_count = desc.node_count;
      ctx_d.rowptr_base = {desc.rowptr_base_hi, desc.rowptr_base_lo};
      ctx_d.col_base = {desc.col_base_hi, desc.col_base_lo};
      ctx_d.weight_base = {desc.weight_base_hi, desc.weight_base_lo};
      ctx_d.feat_base = {desc.feat_base_hi, desc.feat_base_lo};
      ctx_d.feat_rows = desc.feat_rows;
      ctx_d.feat_stride = desc.feat_stride;
      ctx_d.row_len = desc.row_len;
      ctx_d.row_bytes = row_bytes;
      ctx_d.elem_shift = elem_shift;
      ctx_d.chunks = chunks;
      ctx_d.row_slot = row_slot;
      ctx_d.rows_per_group = rows_per_group;
      ctx_d.partials = partials_of(chunks, short_row);
      ctx_d.out_base = {desc.out_base_hi, desc.out_base_lo};
      ctx_d.out_stride = desc.out_stride;
      ctx_d.out_row_bytes = out_row_bytes;
      ctx_d.bad = bad_q;
      ctx_d.bad[BAD_FEAT_FIT] = feat_checked && (rows_zero_q || need_q > ProdW'(room_q)
          || table_end_q > (AddrW + 1)'(1) << AddrW);
      ctx_d.invalid = ctx_d.bad != '0;
      if (has_ext) begin
        ctx_d.sampled = ext_sample_i && !ctx_d.invalid;
        ctx_d.replace = ext_replace_i;
        ctx_d.fanout = ext_fanout_i;
        ctx_d.seed = ext_seed_i;
      end
    end
  end

  assign out_valid_o = s4_valid_q;
  assign ctx_o = ctx_q;

  `ABX_ASSERT_IMPLIES(ExtPairHeld, s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q,
                      $stable(ext_pair_i))
  `ABX_ASSERT_IMPLIES(
      ExtFieldsHeld, ext_pair_i && (s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q),
      $stable({ext_mark_i, ext_rsvd_i, ext_sample_i, ext_replace_i, ext_fanout_i, ext_seed_i}))
  `ABX_ASSERT_IMPLIES(DescHeld, s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q,
                      $stable({desc_i, fetch_error_i, ring_i, ring_index_i, cpl_index_i}))
  `ABX_ASSERT_IMPLIES(SampleOpOnOpFive, out_valid_o && ctx_o.bad[BAD_SAMPLE_OP],
                      ctx_o.op == OP_SAMPLE)
  `ABX_ASSERT_IMPLIES(SampleJobSampled, out_valid_o && !ctx_o.invalid && ctx_o.op == OP_SAMPLE,
                      ctx_o.sampled && ctx_o.out_fmt == OUT_INT32)
  `ABX_ASSERT_IMPLIES(SampledValid, out_valid_o && ctx_o.sampled,
                      !ctx_o.invalid && ctx_o.fanout != '0 && ctx_o.fanout <= 7'(MaxFanout))
  `ABX_ASSERT_NEVER(OverlappingChecks,
                    in_valid_i && (s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q))

endmodule
