`include "abx_assert.svh"

module abx_gather_issue_lanes
  import abx_pkg::*;
  import abx_gather_issue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input addressed_t queue_head_i,
    input logic       load_i,

    output logic      [Lanes4-1:0]               lane_active_o,
    output logic      [Lanes4-1:0][EntriesW-1:0] lane_entries_o,
    output logic      [Lanes4-1:0]               lane_marker_o,
    output logic      [Lanes4-1:0]               lane_closes_o,
    output err_e                                 err_o,
    output edge_idx_t                            err_edge_o,
    output logic                                 abort_o
);

  // job state
  logic [NumJobs-1:0] failed_q;
  err_e [NumJobs-1:0] fail_err_q;
  edge_idx_t [NumJobs-1:0] fail_edge_q;
  logic dropping_q;

  // lane entries and markers
  logic [RowBytesW-1:0] head_row_bytes;
  logic head_abort;
  logic [Lanes4-1:0] lane_last;
  logic [Lanes4-1:0] lane_active;
  logic [Lanes4-1:0][EntriesW-1:0] lane_entries;
  logic [Lanes4-1:0] lane_marker;
  logic [Lanes4-1:0] lane_closes;
  err_e decide_err;
  edge_idx_t decide_err_edge;
  logic decide_fail;
  logic decide_abort;
  logic decide_dropping;

  assign head_row_bytes = job_ctx_i[queue_head_i.head.tag].row_bytes;
  assign head_abort = job_abort_i[queue_head_i.head.tag];

  // slot end per lane
  for (genvar i = 0; i < Lanes4; i++) begin : g_lane_last
    assign lane_last[i] = (3'(i + 1) == queue_head_i.head.split
                           && queue_head_i.head.split != queue_head_i.head.count)
        || (3'(i + 1) == queue_head_i.head.count && queue_head_i.head.last);
  end

  // lanes in CSR order, since a failure in one slot fails the slots after it
  always_comb begin
    logic dropping;
    logic failed;
    lane_active = '0;
    lane_entries = '0;
    lane_marker = '0;
    lane_closes = '0;
    decide_err = ERR_NONE;
    decide_err_edge = '0;
    decide_fail = 1'b0;
    decide_abort = 1'b0;
    decide_dropping = dropping_q;
    dropping = dropping_q;
    failed = failed_q[queue_head_i.head.tag];
    case (queue_head_i.head.kind)
      ITEM_NODE: begin
        decide_abort = head_abort;
        if (head_abort) begin
          decide_err = ERR_ABORT;
        end else if (failed) begin
          decide_err = fail_err_q[queue_head_i.head.tag];
          decide_err_edge = fail_edge_q[queue_head_i.head.tag];
        end
        for (int i = 0; i < Lanes4; i++) begin
          logic [RowBytesW:0] span;
          logic bad;
          span = (RowBytesW + 1)'(queue_head_i.row_addr[i][5:0]) + (RowBytesW + 1)'(head_row_bytes)
              + (RowBytesW + 1)'(LineBytes - 1);
          bad = (i == 0 && queue_head_i.head.err != ERR_NONE) || !queue_head_i.in_range[i];
          if (3'(i) >= queue_head_i.head.count) begin
            lane_entries[i] = '0;
          end else if (dropping) begin
            dropping = !lane_last[i];
          end else if (head_abort || failed || bad) begin
            lane_active[i] = 1'b1;
            lane_entries[i] = EntriesW'(1);
            lane_marker[i] = 1'b1;
            lane_closes[i] = 1'b1;
            dropping = !lane_last[i];
            if (!head_abort && !failed) begin
              failed = 1'b1;
              decide_fail = 1'b1;
              decide_err = (i == 0 && queue_head_i.head.err != ERR_NONE) ? queue_head_i.head.err
                  : ERR_INDEX_RANGE;
              decide_err_edge = lane_edge_of(queue_head_i.head, i);
            end
          end else begin
            lane_active[i]  = 1'b1;
            lane_entries[i] = EntriesW'(span >> 6);
            lane_closes[i]  = lane_last[i];
          end
        end
        // a node beat without picks, sent by the sampler after an abort, ends its
        // slot with one marker unless an earlier marker of the node already did
        if (queue_head_i.head.count == '0) begin
          if (!dropping) begin
            lane_active[0]  = 1'b1;
            lane_entries[0] = EntriesW'(1);
            lane_marker[0]  = 1'b1;
            lane_closes[0]  = 1'b1;
            if (!head_abort && !failed && queue_head_i.head.err != ERR_NONE) begin
              decide_fail = 1'b1;
              decide_err = queue_head_i.head.err;
              decide_err_edge = lane_edge_of(queue_head_i.head, 0);
            end
          end
          dropping = !queue_head_i.head.last;
        end
        decide_dropping = dropping;
      end
      ITEM_ZERO: begin
        lane_active[0]  = 1'b1;
        lane_entries[0] = EntriesW'(1);
        lane_marker[0]  = 1'b1;
        lane_closes[0]  = 1'b1;
        if (head_abort) begin
          decide_err = ERR_ABORT;
        end else if (failed) begin
          decide_err = fail_err_q[queue_head_i.head.tag];
          decide_err_edge = fail_edge_q[queue_head_i.head.tag];
        end
      end
      default: begin
        lane_active[0] = 1'b1;
        lane_entries[0] = EntriesW'(1);
        lane_marker[0] = 1'b1;
        lane_closes[0] = 1'b1;
        decide_err = queue_head_i.head.err;
      end
    endcase
    // listed beats take no entry
    if (queue_head_i.head.listed) begin
      lane_active = '0;
      lane_entries = '0;
      lane_marker = '0;
      lane_closes = '0;
      decide_err = ERR_NONE;
      decide_err_edge = '0;
      decide_fail = 1'b0;
      decide_abort = 1'b0;
      decide_dropping = dropping_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
      fail_err_q <= {NumJobs{ERR_NONE}};
      fail_edge_q <= '0;
      dropping_q <= 1'b0;
    end else if (load_i) begin
      dropping_q <= decide_dropping;
      if (queue_head_i.head.kind == ITEM_JOB_END) begin
        failed_q[queue_head_i.head.tag] <= 1'b0;
      end else if (decide_fail) begin
        failed_q[queue_head_i.head.tag] <= 1'b1;
        fail_err_q[queue_head_i.head.tag] <= decide_err;
        fail_edge_q[queue_head_i.head.tag] <= decide_err_edge;
      end
    end
  end

  assign lane_active_o = lane_active;
  assign lane_entries_o = lane_entries;
  assign lane_marker_o = lane_marker;
  assign lane_closes_o = lane_closes;
  assign err_o = decide_err;
  assign err_edge_o = decide_err_edge;
  assign abort_o = decide_abort;

  for (genvar i = 0; i < Lanes4; i++) begin : g_lane_check
    `ABX_ASSERT_NEVER(
        DataLaneOutOfRange,
        load_i && lane_entries[i] != '0 && !lane_marker[i] && !queue_head_i.in_range[i])
    `ABX_ASSERT_NEVER(ActiveLaneWithoutEntries, load_i && lane_active[i] && lane_entries[i] == '0)
  end

endmodule
