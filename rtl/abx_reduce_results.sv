`include "abx_assert.svh"

module abx_reduce_results
  import abx_pkg::*;
  import abx_reduce_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  lane_group_t                             grp_i,
    input  logic         [                5:0]      row_slot_i,
    input  logic         [                1:0]      levels_i,
    input  logic                                    fill_i,
    input  logic                                    pack_i,
    input  logic         [      PoolAddrW-1:0]      alloc_i,
    input  slot_info_t                              lead_info_i,
    input  logic         [      PoolAddrW-1:0]      lead_base_i,
    input  logic         [                3:0]      lead_used_i,
    input  first_err_t                              lead_err_i,
    input  logic         [                4:0]      chunks_i,
    input  logic         [      PoolAddrW-1:0]      shared_word_i,
    input  logic                                    fill_issue_i,
    input  logic                                    last_issue_i,
    output logic         [MaxRowsPerGroup-1:0]      fill_rows_o,
    output logic         [MaxRowsPerGroup-1:0]      fill_ends_o,
    output logic                                    fill_word_o,
    output logic                                    fill_open_o,
    output logic         [       ResultsW-1:0]      fill_count_o,
    output logic         [       ResultsW-1:0]      pack_count_o,
    output logic         [       ResultsW-1:0]      pack_followers_o,
    output logic         [MaxRowsPerGroup-1:0][1:0] pack_blocks_o,
    output first_err_t                              pack_lead_err_o,
    output logic         [       ResultsW-1:0]      push_count_o,
    output node_result_t [        Results-1:0]      push_data_o
);

  // first error of every row's node, the open node of a filled group carried in
  logic fill_open_q;
  first_err_t fill_err_q;
  first_err_t carried;
  first_err_t [MaxRowsPerGroup-1:0] row_first_err;

  assign fill_rows_o = (grp_i.kind == GRP_SHORT) ? grp_i.row_valid : '0;
  assign fill_ends_o = fill_rows_o & grp_i.row_end;
  assign fill_word_o = fill_ends_o != '0;
  assign fill_open_o = fill_open_q;
  assign carried = (fill_i && fill_open_q) ? fill_err_q : '{err: ERR_NONE, edge_num: '0};
  assign row_first_err = node_errors(
      fill_rows_o, grp_i.row_end, grp_i.row_err, grp_i.row_err_edge, carried
  );

  // max and min groups of several nodes, one result per node that ends
  node_result_t [Results-1:0] fill_results;
  logic fill_open_next;
  first_err_t fill_err_next;

  always_comb begin
    logic open;
    first_err_t err;
    logic [ResultsW-1:0] count;
    logic [ResultsW-1:0] last_end;
    open = fill_open_q;
    err = carried;
    count = '0;
    last_end = '0;
    fill_results = '0;

    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (fill_rows_o[row]) begin
        err  = row_first_err[row];
        open = !fill_ends_o[row];
        if (fill_ends_o[row]) begin
          fill_results[count].info = grp_i.row_info[row];
          fill_results[count].pool_base = alloc_i;
          fill_results[count].lane_base = 6'(row * 32'(row_slot_i));
          fill_results[count].partials_used = 4'd1;
          fill_results[count].err = err.err;
          fill_results[count].err_edge = err.edge_num;
          last_end = count;
          count = count + 1'b1;
        end
      end
    end
    if (fill_word_o) begin
      fill_results[last_end].release_words = 7'd1;
    end

    // a marker closes the open node and reports its first error
    if (grp_i.kind == GRP_MARKER || grp_i.marker_tail) begin
      fill_results[count].info = grp_i.info;
      if (open && err.err != ERR_NONE) begin
        fill_results[count].err = err.err;
        fill_results[count].err_edge = err.edge_num;
      end else begin
        fill_results[count].err = grp_i.err;
        fill_results[count].err_edge = grp_i.err_edge;
      end
      count = count + 1'b1;
      open  = 1'b0;
    end
    fill_count_o   = count;
    fill_open_next = open;
    fill_err_next  = open ? err : '{err: ERR_NONE, edge_num: '0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_open_q <= 1'b0;
      fill_err_q  <= '{err: ERR_NONE, edge_num: '0};
    end else if (fill_issue_i) begin
      fill_open_q <= fill_open_next;
      fill_err_q  <= fill_err_next;
    end
  end

  // packed sums: the node on row 0 takes the usual path, and the nodes after it
  // (followers) end in the group and read its word at their own row
  always_comb begin
    logic lead_done;
    logic open;
    logic [3:0] start;
    lead_done = 1'b0;
    open = 1'b0;
    start = '0;
    pack_lead_err_o = '{err: ERR_NONE, edge_num: '0};
    pack_followers_o = '0;
    pack_blocks_o = '0;
    pack_blocks_o[0] = levels_i;
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (grp_i.row_valid[row]) begin
        if (!lead_done) begin
          pack_lead_err_o = row_first_err[row];
          if (grp_i.row_end[row]) begin
            lead_done = 1'b1;
            pack_blocks_o[0] = block_level(4'(row) + 4'd1);
          end
        end else begin
          if (!open) begin
            open  = 1'b1;
            start = 4'(row);
          end
          if (grp_i.row_end[row]) begin
            pack_blocks_o[start[2:0]] = block_level(4'(row) - start + 4'd1);
            pack_followers_o = pack_followers_o + 1'b1;
            open = 1'b0;
          end
        end
      end
    end
    pack_count_o = pack_followers_o + ResultsW'(grp_i.node_last) + ResultsW'(grp_i.marker_tail);
  end

  // results of a packed group in row order, the last follower releasing the shared word
  node_result_t [Results-1:0] pack_results;

  always_comb begin
    logic open;
    logic [3:0] start;
    logic lead_done;
    first_err_t err;
    logic [ResultsW-1:0] count;
    pack_results = '0;
    pack_results[0].info = lead_info_i;
    pack_results[0].pool_base = lead_base_i;
    pack_results[0].partials_used = lead_used_i;
    pack_results[0].release_words = 7'(lead_used_i) - 7'(pack_followers_o != '0);
    pack_results[0].err = lead_err_i.err;
    pack_results[0].err_edge = lead_err_i.edge_num;
    count = ResultsW'(1);
    open = 1'b0;
    start = '0;
    lead_done = 1'b0;
    err = '{err: ERR_NONE, edge_num: '0};
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (grp_i.row_valid[row]) begin
        if (!lead_done) begin
          lead_done = grp_i.row_end[row];
          if (lead_done) begin
            pack_results[0].info = grp_i.row_info[row];
          end
        end else begin
          if (!open) begin
            open  = 1'b1;
            start = 4'(row);
          end
          err = row_first_err[row];
          if (grp_i.row_end[row]) begin
            pack_results[count].info = grp_i.row_info[row];
            pack_results[count].pool_base = shared_word_i;
            pack_results[count].lane_base = 6'(32'(start) * 32'(row_slot_i));
            pack_results[count].partials_used = 4'd1;
            pack_results[count].release_words = 7'(count == pack_followers_o);
            pack_results[count].err = err.err;
            pack_results[count].err_edge = err.edge_num;
            count = count + 1'b1;
            open = 1'b0;
          end
        end
      end
    end
    // a marker closes a follower cut short and reports its first error
    if (grp_i.marker_tail) begin
      pack_results[count].info = grp_i.info;
      pack_results[count].err = (open && err.err != ERR_NONE) ? err.err : grp_i.err;
      pack_results[count].err_edge = (open && err.err != ERR_NONE) ? err.edge_num : grp_i.err_edge;
    end
  end

  // results of the group whether or not it issues, so that only the count
  // waits for the decision. entries past the count are never written.
  always_comb begin
    push_data_o = '0;
    if (fill_i) begin
      push_data_o = fill_results;
    end else if (pack_i) begin
      push_data_o = pack_results;
    end else begin
      push_data_o[0].info = grp_i.info;
      push_data_o[0].pool_base = lead_base_i;
      push_data_o[0].partials_used = lead_used_i;
      push_data_o[0].lane_base = '0;
      push_data_o[0].release_words = 7'(lead_used_i) * 7'(chunks_i);
      push_data_o[0].err = lead_err_i.err;
      push_data_o[0].err_edge = lead_err_i.edge_num;
    end
  end

  always_comb begin
    push_count_o = '0;
    if (fill_issue_i) begin
      push_count_o = fill_count_o;
    end else if (last_issue_i && pack_i) begin
      push_count_o = pack_count_o;
    end else if (last_issue_i) begin
      push_count_o = ResultsW'(1);
    end
  end

  `ABX_ASSERT_NEVER(FillAndPack, fill_issue_i && pack_i)
  `ABX_ASSERT_NEVER(FillAndLast, fill_issue_i && last_issue_i)
  `ABX_ASSERT_IMPLIES(FillRowsFromZero, fill_issue_i, ((fill_rows_o + 8'd1) & fill_rows_o) == '0)
  `ABX_ASSERT_IMPLIES(FillErrorCleared, !fill_open_q, fill_err_q.err == ERR_NONE)
  `ABX_COVER(FillSeveralNodes, fill_issue_i && fill_count_o > ResultsW'(2))

endmodule
