`include "abx_assert.svh"

module abx_norm_pack_intake
  import abx_pkg::*;
#(
    localparam int unsigned NodeTakeW = $clog2(NodesPerBeat + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [     NumJobs-1:0] packed_i,
    input  logic         [     NumJobs-1:0] mean_i,
    input  logic         [NodesPerBeat-1:0] node_valid_i,
    output logic         [NodesPerBeat-1:0] node_ready_o,
    input  node_result_t [NodesPerBeat-1:0] node_i,
    input  logic                            pop_i,
    output logic                            head_valid_o,
    output node_result_t [NodesPerBeat-1:0] head_o,
    output logic         [NodesPerBeat-1:0] head_join_o,
    output logic         [   NodeTakeW-1:0] head_take_o,
    output logic         [             6:0] head_release_o,
    output logic                            head_small_o
);

  localparam int unsigned NodeQueueDepth = 8;
  localparam int unsigned NodeCountW = $clog2(NodeQueueDepth + 1);
  localparam int unsigned TableDegrees = 8;

  // table degrees 1 to 8
  function automatic logic table_degree(input logic [31:0] degree);
    return degree != '0 && degree <= 32'(TableDegrees);
  endfunction

  // entry sharing marks
  logic [NodesPerBeat-1:0] node_ready;
  logic [NodeTakeW-1:0] node_push_count;
  logic [NodeCountW-1:0] node_free;
  logic [NodesPerBeat-1:0] node_alone;
  logic [NodesPerBeat-1:0] node_link;
  logic [$clog2(NodesPerBeat)-1:0] last_lane;
  node_result_t last_push_q;
  logic last_alone_q;

  always_comb begin
    node_push_count = '0;
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      node_ready[lane] = 32'(node_free) > lane;
      node_push_count = node_push_count + NodeTakeW'(node_valid_i[lane] && node_ready[lane]);
      node_alone[lane] = node_i[lane].info.kind != ITEM_NODE || node_i[lane].err != ERR_NONE
          || node_i[lane].info.err != ERR_NONE || node_i[lane].partials_used != 4'd1
          || !packed_i[node_i[lane].info.tag]
          || (mean_i[node_i[lane].info.tag] && !table_degree(node_i[lane].info.degree));
    end
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      node_result_t prior;
      logic prior_alone;
      prior = lane == 0 ? last_push_q : node_i[(lane+NodesPerBeat-1)%NodesPerBeat];
      prior_alone = lane == 0 ? last_alone_q : node_alone[(lane+NodesPerBeat-1)%NodesPerBeat];
      node_link[lane] = !node_alone[lane] && !prior_alone
          && node_i[lane].info.tag == prior.info.tag
          && node_i[lane].pool_base == prior.pool_base
          && node_i[lane].lane_base[5] == prior.lane_base[5]
          && prior.release_words == '0
          && node_i[lane].info.node == prior.info.node + node_t'(1);
    end
  end

  assign node_ready_o = node_ready;
  assign last_lane = $bits(last_lane)'(node_push_count - NodeTakeW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_alone_q <= 1'b1;
    end else if (node_push_count != '0) begin
      last_alone_q <= node_alone[last_lane];
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_push_count != '0) begin
      last_push_q <= node_i[last_lane];
    end
  end

  // node results at the reader
  logic [NodesPerBeat-1:0] head_valid;
  node_result_t [NodesPerBeat-1:0] head;
  logic [NodesPerBeat-1:0] head_link;
  logic [NodeTakeW-1:0] head_take;
  // waiver: the fill level is not needed, the free count gives the ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NodeCountW-1:0] node_count;
  /* verilator lint_on UNUSEDSIGNAL */

  abx_reduce_queue #(
      .Depth (NodeQueueDepth),
      .Pushes(NodesPerBeat),
      .Pops  (NodesPerBeat)
  ) u_node_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_count_i(node_push_count),
      .push_data_i (node_i),
      .push_side_i (node_link),
      .free_o      (node_free),
      .pop_valid_o (head_valid),
      .pop_count_i (head_take),
      .pop_data_o  (head),
      .pop_side_o  (head_link),
      .count_o     (node_count)
  );

  // joined single-partial nodes
  logic [NodesPerBeat-1:0] head_join;
  logic [6:0] head_release;

  always_comb begin
    logic chain;
    chain = 1'b1;
    head_join[0] = 1'b1;
    for (int lane = 1; lane < NodesPerBeat; lane++) begin
      chain = chain && head_valid[lane] && head_link[lane];
      head_join[lane] = chain;
    end
    head_take = '0;
    head_release = '0;
    for (int lane = 0; lane < NodesPerBeat; lane++) begin
      head_take = head_take + NodeTakeW'(head_join[lane]);
      head_release = head_release | (head_join[lane] ? head[lane].release_words : '0);
    end
    if (!pop_i) begin
      head_take = '0;
    end
  end

  assign head_valid_o = head_valid[0];
  assign head_o = head;
  assign head_join_o = head_join;
  assign head_take_o = head_take;
  assign head_release_o = head_release;
  assign head_small_o = table_degree(head[0].info.degree);

  `ABX_ASSERT_KNOWN(NodeValidKnown, node_valid_i)
  `ABX_ASSERT_NEVER(NodeValidGaps, ((node_valid_i + 1'b1) & node_valid_i) != '0)
  `ABX_ASSERT_IMPLIES(PopHasHead, pop_i, head_valid[0])
  for (genvar lane = 0; lane < NodesPerBeat; lane++) begin : g_node_check
    `ABX_ASSERT_IMPLIES(PartialsFit, node_valid_i[lane], node_i[lane].partials_used <= 4'd8)
    `ABX_ASSERT_HANDSHAKE(NodeStable, node_valid_i[lane], node_ready_o[0], node_i[lane])
  end
  `ABX_COVER(SeveralRowsShared, pop_i && head_take > NodeTakeW'(2))
  `ABX_COVER(SeveralMeanRowsShared, pop_i && head_take > NodeTakeW'(1) && mean_i[head[0].info.tag])

endmodule
