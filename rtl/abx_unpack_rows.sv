`include "abx_assert.svh"

module abx_unpack_rows
  import abx_pkg::*;
  import abx_unpack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     advance_i,
    input logic                     close_i,
    input logic   [RetireWidth-1:0] to_current_i,
    input logic   [RetireWidth-1:0] to_next_i,
    input logic   [RetireWidth-1:0] has_err_i,
    input piece_t [RetireWidth-1:0] beat_i,

    // rows of the open group with this cycle's pieces
    output logic       [MaxRowsPerGroup-1:0]       rows_o,
    output logic       [MaxRowsPerGroup-1:0][31:0] weights_o,
    output logic       [MaxRowsPerGroup-1:0]       ends_o,
    output slot_info_t [MaxRowsPerGroup-1:0]       infos_o,
    output err_e       [MaxRowsPerGroup-1:0]       errs_o,
    output edge_idx_t  [MaxRowsPerGroup-1:0]       err_edges_o,
    output logic       [               31:0]       lead_group_o,
    output err_e                                   first_err_o,
    output edge_idx_t                              first_err_edge_o
);

  localparam int unsigned Width = RetireWidth;

  logic [MaxRowsPerGroup-1:0] rows_q;
  logic [MaxRowsPerGroup-1:0][31:0] weights_q;
  logic [MaxRowsPerGroup-1:0] ends_q;
  slot_info_t [MaxRowsPerGroup-1:0] infos_q;
  err_e [MaxRowsPerGroup-1:0] row_errs_q;
  edge_idx_t [MaxRowsPerGroup-1:0] row_err_edges_q;
  logic [31:0] lead_group_q;
  err_e open_rows_err;
  edge_idx_t open_rows_err_edge;

  // the latest piece of a row gives its weight and facts, and the earliest its error
  logic [MaxRowsPerGroup-1:0] rows_now;
  logic [MaxRowsPerGroup-1:0][31:0] weights_now;
  logic [MaxRowsPerGroup-1:0] rows_next;
  logic [MaxRowsPerGroup-1:0][31:0] weights_next;
  logic [MaxRowsPerGroup-1:0] ends_now;
  slot_info_t [MaxRowsPerGroup-1:0] infos_now;
  err_e [MaxRowsPerGroup-1:0] row_errs_now;
  edge_idx_t [MaxRowsPerGroup-1:0] row_err_edges_now;
  logic [MaxRowsPerGroup-1:0] ends_next;
  slot_info_t [MaxRowsPerGroup-1:0] infos_next;
  err_e [MaxRowsPerGroup-1:0] row_errs_next;
  edge_idx_t [MaxRowsPerGroup-1:0] row_err_edges_next;
  logic [MaxRowsPerGroup-1:0][Width-1:0] on_row;
  logic [Width-1:0] fill_lane;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      fill_lane[i] = beat_i[i].fill || beat_i[i].pack;
      for (int r = 0; r < MaxRowsPerGroup; r++) begin
        on_row[r][i] = beat_i[i].row_index == 3'(r);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < MaxRowsPerGroup; r++) begin
      logic [Width-1:0] now_hit;
      logic [Width-1:0] next_hit;
      logic [Width-1:0] now_last;
      logic [Width-1:0] next_last;
      logic [Width-1:0] now_fill_last;
      logic [Width-1:0] next_fill_last;
      logic [Width-1:0] now_err_first;
      logic [Width-1:0] next_err_first;
      logic [31:0] now_weight;
      logic [31:0] next_weight;
      slot_info_t now_info;
      slot_info_t next_info;
      err_e now_err;
      err_e next_err_row;
      edge_idx_t now_edge;
      edge_idx_t next_edge;

      now_hit = to_current_i & on_row[r];
      next_hit = to_next_i & on_row[r];
      now_last = highest_one(now_hit);
      next_last = highest_one(next_hit);
      now_fill_last = highest_one(now_hit & fill_lane);
      next_fill_last = highest_one(next_hit & fill_lane);
      now_err_first = lowest_one(now_hit & fill_lane & has_err_i);
      next_err_first = lowest_one(next_hit & fill_lane & has_err_i);

      now_weight = '0;
      next_weight = '0;
      now_info = '0;
      next_info = '0;
      now_err = ERR_NONE;
      next_err_row = ERR_NONE;
      now_edge = '0;
      next_edge = '0;
      ends_now[r] = ends_q[r];
      ends_next[r] = 1'b0;
      for (int i = 0; i < Width; i++) begin
        now_weight |= now_last[i] ? beat_i[i].weight : '0;
        next_weight |= next_last[i] ? beat_i[i].weight : '0;
        now_info |= now_fill_last[i] ? beat_i[i].info : '0;
        next_info |= next_fill_last[i] ? beat_i[i].info : '0;
        now_err = err_e'(now_err | (now_err_first[i] ? beat_i[i].err : ERR_NONE));
        next_err_row = err_e'(next_err_row | (next_err_first[i] ? beat_i[i].err : ERR_NONE));
        now_edge |= now_err_first[i] ? beat_i[i].edge_num : '0;
        next_edge |= next_err_first[i] ? beat_i[i].edge_num : '0;
        ends_now[r] |= now_hit[i] && fill_lane[i] && beat_i[i].node_end;
        ends_next[r] |= next_hit[i] && fill_lane[i] && beat_i[i].node_end;
      end

      rows_now[r] = rows_q[r] || now_hit != '0;
      weights_now[r] = now_hit != '0 ? now_weight : weights_q[r];
      rows_next[r] = next_hit != '0;
      weights_next[r] = next_weight;
      infos_now[r] = (now_hit & fill_lane) != '0 ? now_info : infos_q[r];
      infos_next[r] = next_info;
      if (row_errs_q[r] == ERR_NONE && now_err_first != '0) begin
        row_errs_now[r] = now_err;
        row_err_edges_now[r] = now_edge;
      end else begin
        row_errs_now[r] = row_errs_q[r];
        row_err_edges_now[r] = row_err_edges_q[r];
      end
      row_errs_next[r] = next_err_row;
      row_err_edges_next[r] = next_edge;
    end
  end

  // group of the node on row 0, the one packed node that can continue from earlier groups
  logic [31:0] lead_group_now;
  logic [31:0] lead_group_next;

  always_comb begin
    lead_group_now  = lead_group_q;
    lead_group_next = '0;
    for (int i = 0; i < Width; i++) begin
      if (to_current_i[i] && on_row[0][i]) begin
        lead_group_now = beat_i[i].group;
      end
      if (to_next_i[i] && on_row[0][i]) begin
        lead_group_next = beat_i[i].group;
      end
    end
  end

  // first error of the rows of a packed group, for a marker that meets a failed node's rows

  always_comb begin
    open_rows_err = ERR_NONE;
    open_rows_err_edge = '0;
    for (int r = MaxRowsPerGroup - 1; r >= 0; r--) begin
      if (rows_now[r] && row_errs_now[r] != ERR_NONE) begin
        open_rows_err = row_errs_now[r];
        open_rows_err_edge = row_err_edges_now[r];
      end
    end
  end

  assign rows_o = rows_now;
  assign weights_o = weights_now;
  assign ends_o = ends_now;
  assign infos_o = infos_now;
  assign errs_o = row_errs_now;
  assign err_edges_o = row_err_edges_now;
  assign lead_group_o = lead_group_now;
  assign first_err_o = open_rows_err;
  assign first_err_edge_o = open_rows_err_edge;

  // a closing group hands its rows over to the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
      weights_q <= '0;
      ends_q <= '0;
      infos_q <= '0;
      row_errs_q <= '{default: ERR_NONE};
      row_err_edges_q <= '0;
      lead_group_q <= '0;
    end else if (advance_i) begin
      if (close_i) begin
        rows_q <= rows_next;
        weights_q <= weights_next;
        ends_q <= ends_next;
        infos_q <= infos_next;
        row_errs_q <= row_errs_next;
        row_err_edges_q <= row_err_edges_next;
        lead_group_q <= lead_group_next;
      end else begin
        rows_q <= rows_now;
        weights_q <= weights_now;
        ends_q <= ends_now;
        infos_q <= infos_now;
        row_errs_q <= row_errs_now;
        row_err_edges_q <= row_err_edges_now;
        lead_group_q <= lead_group_now;
      end
    end
  end

  `ABX_ASSERT_NEVER(EndWithoutRow, (ends_q & ~rows_q) != '0)

endmodule
