`include "abx_assert.svh"

module abx_reduce_core
  import abx_pkg::*;
  import abx_reduce_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  job_ctx_t     [        NumJobs-1:0]            job_ctx_i,
    input  logic                                          grp_valid_i,
    output logic                                          grp_ready_o,
    input  lane_group_t                                   grp_i,
    output logic         [   NodesPerBeat-1:0]            node_valid_o,
    input  logic         [   NodesPerBeat-1:0]            node_ready_i,
    output node_result_t [   NodesPerBeat-1:0]            node_o,
    input  logic                                          pool_rd_en_i,
    input  logic         [                5:0]            pool_rd_addr_i,
    output logic         [          Lanes-1:0][LaneW-1:0] pool_rd_data_o,
    input  logic                                          pool_release_valid_i,
    input  logic         [                6:0]            pool_release_words_i,
    output events_t                                       events_o,
    output logic                                          tree_valid_o,
    output logic         [                2:0]            tree_kind_o,
    output logic         [          Lanes-1:0][LaneW-1:0] tree_lanes_o,
    output logic         [MaxRowsPerGroup-1:0]            tree_rows_o,
    output logic         [MaxRowsPerGroup-1:0][     31:0] tree_block_weight_o,
    output logic                                          tree_weighted_o,
    output logic         [                3:0]            tree_wfrac_o,
    output logic         [                1:0]            tree_levels_o,
    output logic                                          tree_scan_o,
    output logic         [MaxRowsPerGroup-1:0]            tree_ends_o,
    input  logic         [          Lanes-1:0][LaneW-1:0] tree_lanes_i,
    input  logic         [        Lanes/2-1:0][LaneW-1:0] tree_level1_i,
    input  logic         [        Lanes/4-1:0][LaneW-1:0] tree_level2_i
);

  localparam int unsigned LandedW = 6;

  // group input, registered both ways so that no port path enters the issue logic
  logic grp_valid;
  lane_group_t grp;
  logic grp_ready;

  abx_reduce_skid u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grp_valid_i),
      .in_ready_o (grp_ready_o),
      .in_i       (grp_i),
      .out_valid_o(grp_valid),
      .out_ready_i(grp_ready),
      .out_o      (grp)
  );

  // admission, op forming and node results
  logic [NodeQueueCountW-1:0] queue_free;
  logic [ResultsW-1:0] queue_push_count;
  node_result_t [Results-1:0] queue_push_data;
  acc_meta_t op_meta;
  logic path_weighted;
  logic [1:0] path_levels;
  logic path_fill;
  logic sum_lands;
  logic fill_lands;
  logic [ResultsW:0] land_results;
  logic tree_busy;

  abx_reduce_issue u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx_i),
      .grp_valid_i         (grp_valid),
      .grp_ready_o         (grp_ready),
      .grp_i               (grp),
      .queue_free_i        (queue_free),
      .push_count_o        (queue_push_count),
      .push_data_o         (queue_push_data),
      .pool_release_valid_i(pool_release_valid_i),
      .pool_release_words_i(pool_release_words_i),
      .sum_lands_i         (sum_lands),
      .fill_lands_i        (fill_lands),
      .op_meta_o           (op_meta),
      .op_lanes_o          (tree_lanes_o),
      .op_rows_o           (tree_rows_o),
      .op_ends_o           (tree_ends_o),
      .op_block_weight_o   (tree_block_weight_o),
      .op_wfrac_o          (tree_wfrac_o),
      .path_weighted_o     (path_weighted),
      .path_levels_o       (path_levels),
      .path_fill_o         (path_fill),
      .busy_o              (tree_busy)
  );

  // ops leave for the tree here and return to the accumulation
  assign tree_valid_o = op_meta.has_data;
  assign tree_kind_o = op_meta.kind;
  assign tree_weighted_o = path_weighted;
  assign tree_levels_o = path_levels;
  assign tree_scan_o = path_fill;

  // path timing, blocks and pool
  abx_reduce_accum u_accum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_meta_i      (op_meta),
      .path_weighted_i(path_weighted),
      .path_levels_i  (path_levels),
      .path_fill_i    (path_fill),
      .tree_lanes_i   (tree_lanes_i),
      .tree_level1_i  (tree_level1_i),
      .tree_level2_i  (tree_level2_i),
      .pool_rd_en_i   (pool_rd_en_i),
      .pool_rd_addr_i (pool_rd_addr_i),
      .pool_rd_data_o (pool_rd_data_o),
      .sum_lands_o    (sum_lands),
      .fill_lands_o   (fill_lands),
      .land_results_o (land_results)
  );

  // node results wait here until their last write has landed
  logic [NodesPerBeat-1:0] queue_pop_valid;
  logic [NodesPerBeat-1:0] node_taken;
  logic [$clog2(NodesPerBeat+1)-1:0] node_take_count;
  // waiver: the queue's side bits are used by normalization only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NodesPerBeat-1:0] queue_pop_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NodeQueueCountW-1:0] queue_count;

  // the pushes are registered in the queue, which keeps the result selection
  // off the entry write
  abx_reduce_queue #(
      .Depth  (NodeQueueDepth),
      .Pushes (Results),
      .PushReg(1'b1)
  ) u_node_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_count_i(queue_push_count),
      .push_data_i (queue_push_data),
      .push_side_i ('0),
      .free_o      (queue_free),
      .pop_valid_o (queue_pop_valid),
      .pop_count_i (node_take_count),
      .pop_data_o  (node_o),
      .pop_side_o  (queue_pop_side),
      .count_o     (queue_count)
  );

  logic [LandedW-1:0] landed_q;

  // several results leave per cycle, the first ones that have landed
  always_comb begin
    node_take_count = '0;
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      node_valid_o[lane] = queue_pop_valid[lane] && 32'(landed_q) > lane;
      node_taken[lane] = node_valid_o[lane] && node_ready_i[lane];
      node_take_count = node_take_count + $bits(node_take_count)'(node_taken[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      landed_q <= landed_q + LandedW'(land_results) - LandedW'(node_take_count);
    end
  end

  // the busy event leaves from a register, a cycle late, to keep the issue
  // decision off the output port; the counter it feeds is read between jobs
  logic tree_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_busy_q <= 1'b0;
    end else begin
      tree_busy_q <= tree_busy;
    end
  end

  always_comb begin
    events_o = '0;
    events_o.tree_busy = tree_busy_q;
  end

  `ABX_ASSERT_KNOWN(NodeReadyKnown, node_ready_i)
  `ABX_ASSERT_NEVER(NodeReadyGaps, ((node_ready_i + 1'b1) & node_ready_i) != '0)
  for (genvar lane = 0; lane < NodesPerBeat; lane++) begin : g_node_check
    `ABX_ASSERT_HANDSHAKE(NodeStable, node_valid_o[lane], node_taken[0], node_o[lane])
  end
  `ABX_ASSERT_NEVER(LandedOverrun, landed_q > LandedW'(queue_count))

endmodule
