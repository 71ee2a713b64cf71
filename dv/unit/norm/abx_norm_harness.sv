`include "abx_assert.svh"

module abx_norm_harness
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // per job, packed by tag
    input logic [NumJobs-1:0][        2:0] ctx_op_i,
    input logic [NumJobs-1:0][        1:0] ctx_in_fmt_i,
    input logic [NumJobs-1:0][        1:0] ctx_out_fmt_i,
    input logic [NumJobs-1:0]              ctx_relu_i,
    input logic [NumJobs-1:0][RowLenW-1:0] ctx_row_len_i,
    input logic [NumJobs-1:0][       31:0] ctx_int8_scale_i,
    input logic [NumJobs-1:0][        3:0] ctx_wfrac_i,
    input logic [NumJobs-1:0][       15:0] ctx_out_stride_i,
    input logic [NumJobs-1:0][        5:0] ctx_out_base_i,
    input logic [NumJobs-1:0]              abort_i,

    // pool words written by the testbench
    input logic                   pool_wr_en_i,
    input logic [            5:0] pool_wr_addr_i,
    input logic [Lanes*LaneW-1:0] pool_wr_data_i,

    // node results, lane 0 first
    input  logic [NodesPerBeat-1:0]       node_valid_i,
    output logic [NodesPerBeat-1:0]       node_ready_o,
    input  logic [NodesPerBeat-1:0][ 1:0] node_kind_i,
    input  logic [NodesPerBeat-1:0][ 1:0] node_tag_i,
    input  logic [NodesPerBeat-1:0][31:0] node_node_i,
    input  logic [NodesPerBeat-1:0][31:0] node_degree_i,
    input  logic [NodesPerBeat-1:0][31:0] node_zero_run_i,
    input  logic [NodesPerBeat-1:0][ 5:0] node_pool_base_i,
    input  logic [NodesPerBeat-1:0][ 5:0] node_lane_base_i,
    input  logic [NodesPerBeat-1:0][ 3:0] node_partials_used_i,
    input  logic [NodesPerBeat-1:0][ 6:0] node_release_words_i,
    input  logic [NodesPerBeat-1:0][ 7:0] node_err_i,

    output logic       pool_release_valid_o,
    output logic [6:0] pool_release_words_o,

    // output pieces
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [          1:0] out_kind_o,
    output logic [          1:0] out_tag_o,
    output logic [         31:0] out_node_o,
    output logic [RowBytesW-1:0] out_row_off_o,
    output logic [          6:0] out_nbytes_o,
    output logic [    LineW-1:0] out_data_o,
    output logic                 out_row_last_o,
    output logic [          1:0] out_extra_rows_o,
    output logic [          3:0] out_status_o,
    output logic [          7:0] out_err_o
);

  job_ctx_t [NumJobs-1:0] job_ctx;
  node_result_t [NodesPerBeat-1:0] node;
  logic pool_rd_en;
  logic [5:0] pool_rd_addr;
  logic [Lanes-1:0][LaneW-1:0] pool_rd_data;
  out_piece_t piece;

  // derived job fields as the command processor forms them
  for (genvar tag = 0; tag < NumJobs; tag++) begin : g_ctx
    always_comb begin
      logic [4:0] chunks;
      logic [5:0] slot;
      job_ctx[tag] = '0;
      chunks = chunks_of(ctx_row_len_i[tag]);
      slot = row_slot_of(ctx_row_len_i[tag]);
      job_ctx[tag].op = op_e'(ctx_op_i[tag]);
      job_ctx[tag].in_fmt = in_fmt_e'(ctx_in_fmt_i[tag]);
      job_ctx[tag].out_fmt = out_fmt_e'(ctx_out_fmt_i[tag]);
      job_ctx[tag].relu = ctx_relu_i[tag];
      job_ctx[tag].row_len = ctx_row_len_i[tag];
      job_ctx[tag].int8_scale = ctx_int8_scale_i[tag];
      job_ctx[tag].wfrac = ctx_wfrac_i[tag];
      job_ctx[tag].chunks = chunks;
      job_ctx[tag].row_slot = slot;
      job_ctx[tag].rows_per_group = (slot == 6'd0) ? 4'd1 : 4'(7'd64 / 7'(slot));
      job_ctx[tag].partials = partials_of(chunks, slot != 6'd0);
      job_ctx[tag].out_row_bytes = RowBytesW'(ctx_row_len_i[tag])
          << (out_fmt_e'(ctx_out_fmt_i[tag]) == OUT_BF16 ? 1 : 2);
      job_ctx[tag].out_stride = ctx_out_stride_i[tag];
      job_ctx[tag].out_base = AddrW'(ctx_out_base_i[tag]);
    end
  end

  always_comb begin
    node = '0;
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      node[lane].info.kind = item_kind_e'(node_kind_i[lane]);
      node[lane].info.tag = node_tag_i[lane];
      node[lane].info.node = node_node_i[lane];
      node[lane].info.degree = node_degree_i[lane];
      node[lane].info.zero_run = node_zero_run_i[lane];
      node[lane].info.seg_first = 1'b1;
      node[lane].info.seg_last = 1'b1;
      node[lane].info.err = err_e'(node_err_i[lane]);
      node[lane].pool_base = node_pool_base_i[lane];
      node[lane].lane_base = node_lane_base_i[lane];
      node[lane].partials_used = node_partials_used_i[lane];
      node[lane].release_words = node_release_words_i[lane];
      node[lane].err = err_e'(node_err_i[lane]);
    end
  end

  abx_ram_1r1w #(
      .Depth(PoolWords),
      .Width(Lanes * LaneW)
  ) u_pool (
      .clk_i    (clk_i),
      .wr_en_i  (pool_wr_en_i),
      .wr_addr_i(pool_wr_addr_i),
      .wr_data_i(pool_wr_data_i),
      .rd_en_i  (pool_rd_en),
      .rd_addr_i(pool_rd_addr),
      .rd_data_o(pool_rd_data)
  );

  abx_norm_pack u_norm_pack (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx),
      .job_abort_i         (abort_i),
      .node_valid_i        (node_valid_i),
      .node_ready_o        (node_ready_o),
      .node_i              (node),
      .pool_rd_en_o        (pool_rd_en),
      .pool_rd_addr_o      (pool_rd_addr),
      .pool_rd_data_i      (pool_rd_data),
      .pool_release_valid_o(pool_release_valid_o),
      .pool_release_words_o(pool_release_words_o),
      .out_valid_o         (out_valid_o),
      .out_ready_i         (out_ready_i),
      .out_o               (piece)
  );

  assign out_kind_o = piece.kind;
  assign out_tag_o = piece.tag;
  assign out_node_o = piece.node;
  assign out_row_off_o = piece.row_off;
  assign out_nbytes_o = piece.nbytes;
  assign out_data_o = piece.data;
  assign out_row_last_o = piece.row_last;
  assign out_extra_rows_o = piece.extra_rows;
  assign out_status_o = piece.status;
  assign out_err_o = piece.err;

  // a word the testbench rewrites must not be read in the same cycle
  `ABX_ASSERT_NEVER(PoolWriteMeetsRead,
                    pool_wr_en_i && pool_rd_en && pool_wr_addr_i == pool_rd_addr)

endmodule
