`include "abx_assert.svh"

module abx_reduce
  import abx_pkg::*;
  import abx_reduce_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  job_ctx_t     [     NumJobs-1:0]            job_ctx_i,
    input  logic                                       grp_valid_i,
    output logic                                       grp_ready_o,
    input  lane_group_t                                grp_i,
    output logic         [NodesPerBeat-1:0]            node_valid_o,
    input  logic         [NodesPerBeat-1:0]            node_ready_i,
    output node_result_t [NodesPerBeat-1:0]            node_o,
    input  logic                                       pool_rd_en_i,
    input  logic         [             5:0]            pool_rd_addr_i,
    output logic         [       Lanes-1:0][LaneW-1:0] pool_rd_data_o,
    input  logic                                       pool_release_valid_i,
    input  logic         [             6:0]            pool_release_words_i,
    output events_t                                    events_o
);

  // ops and path setting to the tree
  logic op_valid;
  logic [2:0] op_kind;
  logic [Lanes-1:0][LaneW-1:0] op_lanes;
  logic [MaxRowsPerGroup-1:0] op_rows;
  logic [MaxRowsPerGroup-1:0][31:0] op_block_weight;
  logic path_weighted;
  logic [3:0] op_wfrac;
  logic [1:0] path_levels;
  logic path_fill;
  logic [MaxRowsPerGroup-1:0] op_ends;

  // results back from the tree
  logic [Lanes-1:0][LaneW-1:0] exit_lanes;
  logic [Lanes/2-1:0][LaneW-1:0] exit_level1;
  logic [Lanes/4-1:0][LaneW-1:0] exit_level2;

  abx_reduce_core u_core (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx_i),
      .grp_valid_i         (grp_valid_i),
      .grp_ready_o         (grp_ready_o),
      .grp_i               (grp_i),
      .node_valid_o        (node_valid_o),
      .node_ready_i        (node_ready_i),
      .node_o              (node_o),
      .pool_rd_en_i        (pool_rd_en_i),
      .pool_rd_addr_i      (pool_rd_addr_i),
      .pool_rd_data_o      (pool_rd_data_o),
      .pool_release_valid_i(pool_release_valid_i),
      .pool_release_words_i(pool_release_words_i),
      .events_o            (events_o),
      .tree_valid_o        (op_valid),
      .tree_kind_o         (op_kind),
      .tree_lanes_o        (op_lanes),
      .tree_rows_o         (op_rows),
      .tree_block_weight_o (op_block_weight),
      .tree_weighted_o     (path_weighted),
      .tree_wfrac_o        (op_wfrac),
      .tree_levels_o       (path_levels),
      .tree_scan_o         (path_fill),
      .tree_ends_o         (op_ends),
      .tree_lanes_i        (exit_lanes),
      .tree_level1_i       (exit_level1),
      .tree_level2_i       (exit_level2)
  );

  abx_reduce_tree u_tree (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (op_valid),
      .kind_i        (op_kind),
      .lanes_i       (op_lanes),
      .row_valid_i   (op_rows),
      .block_weight_i(op_block_weight),
      .weighted_i    (path_weighted),
      .wfrac_i       (op_wfrac),
      .levels_i      (path_levels),
      .scan_i        (path_fill),
      .row_end_i     (op_ends),
      .lanes_o       (exit_lanes),
      .level1_o      (exit_level1),
      .level2_o      (exit_level2)
  );

  `ABX_ASSERT_KNOWN(TreePathKnown, {path_weighted, path_levels, path_fill})

endmodule
