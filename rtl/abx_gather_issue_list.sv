`include "abx_assert.svh"

module abx_gather_issue_list
  import abx_pkg::*;
  import abx_gather_issue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  addressed_t queue_head_i,
    input  logic       load_i,
    output logic       room_o,

    output logic      list_valid_o,
    input  logic      list_ready_i,
    output list_rec_t list_o
);

  localparam int unsigned ListDepth = 4;
  localparam int unsigned ListCountW = $clog2(ListDepth + 1);

  // the record is formed a cycle after the pop, so that the pop, which ends
  // the walk's longest path, loads one flop here
  logic r_load_q;
  head_t r_head_q;
  logic [ListPicks-1:0] r_range_q;
  logic [ListPicks-1:0][31:0] r_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_load_q <= 1'b0;
    end else begin
      r_load_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_head_q <= queue_head_i.head;
    for (int l = 0; l < ListPicks; l++) begin
      r_range_q[l] <= queue_head_i.in_range[l];
      r_index_q[l] <= queue_head_i.row_addr[l][31:0];
    end
  end

  // job state
  logic fresh_q;
  node_t node_q;
  logic failed_q;
  err_e fail_err_q;
  node_t fail_node_q;
  edge_idx_t fail_edge_q;

  head_t head;
  job_ctx_t ctx;
  logic sample_job;
  logic aborted;
  node_t node;

  assign head = r_head_q;
  assign ctx = job_ctx_i[head.tag];
  assign sample_job = ctx.sampled && ctx.op == OP_SAMPLE;
  assign aborted = job_abort_i[head.tag];
  assign node = fresh_q ? ctx.node_first : node_q;

  // read error is on lane 0
  err_e pick_err;
  edge_idx_t pick_edge;

  always_comb begin
    pick_err  = ERR_NONE;
    pick_edge = '0;
    if (head.err != ERR_NONE) begin
      pick_err  = head.err;
      pick_edge = lane_edge_of(head, 0);
    end else if (head.count != '0 && !r_range_q[0]) begin
      pick_err  = ERR_INDEX_RANGE;
      pick_edge = lane_edge_of(head, 0);
    end else if (head.count == 3'd2 && !r_range_q[1]) begin
      pick_err  = ERR_INDEX_RANGE;
      pick_edge = lane_edge_of(head, 1);
    end
  end

  // head record
  list_rec_t record;
  logic push;

  always_comb begin
    record = '0;
    record.tag = head.tag;
    unique case (head.kind)
      ITEM_NODE: begin
        record.kind = LIST_PICKS;
        record.node = node;
        record.pos = head.pos[6:0];
        record.picks = head.count[1:0];
        record.last = head.last;
        record.err = pick_err;
        record.err_edge = pick_edge;
        for (int l = 0; l < ListPicks; l++) begin
          if (3'(l) < head.count) begin
            record.index[l] = r_index_q[l];
          end
        end
      end
      ITEM_ZERO: begin
        record.kind = LIST_ZERO;
        record.node = node;
        record.run  = head.edge_num;
      end
      default: begin
        record.kind = sample_job ? LIST_END : LIST_JOB;
        if (sample_job && failed_q) begin
          record.err = fail_err_q;
          record.node = fail_node_q;
          record.err_edge = fail_edge_q;
        end
      end
    endcase
  end

  // nothing written after a failure
  assign push = r_load_q && (head.kind == ITEM_JOB_END || (head.listed && !aborted && !failed_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      node_q <= '0;
      failed_q <= 1'b0;
      fail_err_q <= ERR_NONE;
      fail_node_q <= '0;
      fail_edge_q <= '0;
    end else if (r_load_q) begin
      if (head.kind == ITEM_JOB_END) begin
        fresh_q  <= 1'b1;
        failed_q <= 1'b0;
      end else if (head.listed) begin
        fresh_q <= 1'b0;
        node_q  <= node + (head.kind == ITEM_ZERO ? head.edge_num : 32'(head.last));
        if (push && record.err != ERR_NONE) begin
          failed_q <= 1'b1;
          fail_err_q <= record.err;
          fail_node_q <= node;
          fail_edge_q <= record.err_edge;
        end
      end
    end
  end

  // record queue; a pop needs room for the record still to be formed
  logic push_ready;
  logic [ListCountW-1:0] list_count;
  logic r_pending;

  assign r_pending = r_load_q && (r_head_q.kind == ITEM_JOB_END || r_head_q.listed);
  assign room_o = 32'(list_count) + 32'(r_pending) < 32'(ListDepth);

  abx_fifo #(
      .Width($bits(list_rec_t)),
      .Depth(ListDepth)
  ) u_list_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (record),
      .pop_valid_o (list_valid_o),
      .pop_ready_i (list_ready_i),
      .pop_data_o  (list_o),
      .count_o     (list_count)
  );

  `ABX_ASSERT_NEVER(ListOverflow, push && !push_ready)
  `ABX_ASSERT_IMPLIES(OneRecordPerJobEnd, r_load_q && head.kind == ITEM_JOB_END,
                      push && (record.kind == LIST_END || record.kind == LIST_JOB))
  `ABX_ASSERT_IMPLIES(RecordsOnlyOfSampleJobs, push && head.kind != ITEM_JOB_END,
                      sample_job && head.listed)
  `ABX_ASSERT_IMPLIES(ListEndOnlyOfSampleJobs, push && record.kind == LIST_END, sample_job)
  `ABX_ASSERT_IMPLIES(ListedOnlyOfSampleJobs, r_load_q && head.listed, sample_job)
  `ABX_ASSERT_IMPLIES(TwoPicksAtMost, r_load_q && head.listed && head.kind == ITEM_NODE,
                      head.count <= 3'(ListPicks))
  `ABX_ASSERT_HANDSHAKE(ListStable, list_valid_o, list_ready_i, list_o)
  `ABX_ASSERT_KNOWN(ListValidKnown, list_valid_o)
  `ABX_ASSERT_IMPLIES(ListKnown, list_valid_o, !$isunknown(list_o))

endmodule
