`include "abx_assert.svh"

module abx_reduce_harness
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
    input logic [NumJobs-1:0]              abort_i,

    // lane group
    input  logic                   grp_valid_i,
    output logic                   grp_ready_o,
    input  logic [            1:0] grp_kind_i,
    input  logic [            1:0] grp_info_kind_i,
    input  logic [            1:0] grp_tag_i,
    input  logic [           31:0] grp_node_i,
    input  logic [           31:0] grp_degree_i,
    input  logic [           31:0] grp_zero_run_i,
    input  logic [            7:0] grp_info_err_i,
    input  logic [Lanes*LaneW-1:0] grp_lanes_i,
    input  logic [      Lanes-1:0] grp_lane_valid_i,
    input  logic [           31:0] grp_group_i,
    input  logic [            3:0] grp_chunk_i,
    input  logic [            7:0] grp_row_valid_i,
    input  logic [       8*32-1:0] grp_weight_i,
    input  logic                   grp_node_last_i,
    input  logic [            7:0] grp_err_i,
    input  logic [           31:0] grp_err_edge_i,
    input  logic [            7:0] grp_row_end_i,
    input  logic [       8*32-1:0] grp_row_node_i,
    input  logic [       8*32-1:0] grp_row_degree_i,
    input  logic [        8*8-1:0] grp_row_err_i,
    input  logic [       8*32-1:0] grp_row_err_edge_i,
    input  logic                   grp_marker_tail_i,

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
    output logic [          3:0] out_status_o,
    output logic [          7:0] out_err_o,
    output logic [         31:0] out_err_node_o,
    output logic [         31:0] out_err_edge_o
);

  job_ctx_t [NumJobs-1:0] job_ctx;
  lane_group_t grp;
  logic [NodesPerBeat-1:0] node_valid;
  logic [NodesPerBeat-1:0] node_ready;
  node_result_t [NodesPerBeat-1:0] node;
  logic pool_rd_en;
  logic [5:0] pool_rd_addr;
  logic [Lanes-1:0][LaneW-1:0] pool_rd_data;
  logic pool_release_valid;
  logic [6:0] pool_release_words;
  out_piece_t piece;
  events_t events;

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
    end
  end

  always_comb begin
    grp = '0;
    grp.kind = grp_kind_e'(grp_kind_i);
    grp.info.kind = item_kind_e'(grp_info_kind_i);
    grp.info.tag = grp_tag_i;
    grp.info.node = grp_node_i;
    grp.info.degree = grp_degree_i;
    grp.info.zero_run = grp_zero_run_i;
    grp.info.seg_first = 1'b1;
    grp.info.seg_last = 1'b1;
    grp.info.err = err_e'(grp_info_err_i);
    grp.lanes = grp_lanes_i;
    grp.lane_valid = grp_lane_valid_i;
    grp.group = grp_group_i;
    grp.chunk = grp_chunk_i;
    grp.row_valid = grp_row_valid_i;
    grp.weight = grp_weight_i;
    grp.node_last = grp_node_last_i;
    grp.err = err_e'(grp_err_i);
    grp.err_edge = grp_err_edge_i;
    grp.row_end = grp_row_end_i;
    grp.marker_tail = grp_marker_tail_i;
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      grp.row_info[row].kind = ITEM_NODE;
      grp.row_info[row].tag = grp_tag_i;
      grp.row_info[row].node = grp_row_node_i[32*row+:32];
      grp.row_info[row].degree = grp_row_degree_i[32*row+:32];
      grp.row_info[row].seg_first = 1'b1;
      grp.row_info[row].seg_last = 1'b1;
      grp.row_err[row] = err_e'(grp_row_err_i[8*row+:8]);
      grp.row_err_edge[row] = grp_row_err_edge_i[32*row+:32];
    end
  end

  abx_reduce u_reduce (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx),
      .grp_valid_i         (grp_valid_i),
      .grp_ready_o         (grp_ready_o),
      .grp_i               (grp),
      .node_valid_o        (node_valid),
      .node_ready_i        (node_ready),
      .node_o              (node),
      .pool_rd_en_i        (pool_rd_en),
      .pool_rd_addr_i      (pool_rd_addr),
      .pool_rd_data_o      (pool_rd_data),
      .pool_release_valid_i(pool_release_valid),
      .pool_release_words_i(pool_release_words),
      .events_o            (events)
  );

  abx_norm_pack u_norm_pack (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx),
      .job_abort_i         (abort_i),
      .node_valid_i        (node_valid),
      .node_ready_o        (node_ready),
      .node_i              (node),
      .pool_rd_en_o        (pool_rd_en),
      .pool_rd_addr_o      (pool_rd_addr),
      .pool_rd_data_i      (pool_rd_data),
      .pool_release_valid_o(pool_release_valid),
      .pool_release_words_o(pool_release_words),
      .out_valid_o         (out_valid_o),
      .out_ready_i         (out_ready_i),
      .out_o               (piece)
  );

  // free entries of the node-result queue, watched by the burst test
  logic [5:0] node_queue_free;

  assign node_queue_free = u_reduce.u_core.u_node_queue.free_o;

  assign out_kind_o = piece.kind;
  assign out_tag_o = piece.tag;
  assign out_node_o = piece.node;
  assign out_row_off_o = piece.row_off;
  assign out_nbytes_o = piece.nbytes;
  assign out_data_o = piece.data;
  assign out_row_last_o = piece.row_last;
  assign out_status_o = piece.status;
  assign out_err_o = piece.err;
  assign out_err_node_o = piece.err_node;
  assign out_err_edge_o = piece.err_edge;

endmodule
