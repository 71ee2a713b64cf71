`include "abx_assert.svh"

module abx_writeback_rows
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    // sampled list records
    input  logic      list_valid_i,
    output logic      list_ready_o,
    input  list_rec_t list_i,

    // row pieces
    output logic       piece_valid_o,
    input  logic       piece_ready_i,
    output out_piece_t piece_o,

    // held list end
    output logic      end_valid_o,
    output job_tag_t  end_tag_o,
    output err_e      end_err_o,
    output node_t     end_node_o,
    output edge_idx_t end_edge_o,
    input  logic      end_done_i
);

  localparam int unsigned Rows = 2;
  localparam int unsigned Words = MaxFanout;
  localparam int unsigned PieceWords = LineBytes / 4;
  localparam int unsigned PieceW = $clog2(Words / PieceWords);

  // row or zero run
  typedef struct packed {
    logic zero;
    job_tag_t tag;
    node_t node;
    logic [31:0] run;
    logic [6:0] picks;
    logic [PieceW-1:0] last_piece;
    logic [6:0] last_bytes;
  } row_entry_t;

  logic [Rows-1:0] row_valid_q;
  row_entry_t [Rows-1:0] row_q;
  logic [Rows-1:0][Words-1:0][31:0] words_q;
  logic fill_q;
  logic drain_q;
  logic [PieceW-1:0] piece_q;
  logic failed_q;

  // list side
  logic fill_free;
  logic idle;
  logic drop;
  logic take;
  logic write;
  logic close;
  logic fail;
  logic [5:0] fanout_less;
  row_entry_t fill_entry;

  // drain side
  row_entry_t drain_entry;
  logic drain_valid;
  logic drain_skip;
  logic row_end;
  logic out_free;
  logic load;
  logic advance;
  line_t piece_data;

  logic out_valid_q;
  out_piece_t out_q;

  logic end_valid_q;
  job_tag_t end_tag_q;
  err_e end_err_q;
  node_t end_node_q;
  edge_idx_t end_edge_q;

  // take a record
  assign fill_free = !row_valid_q[fill_q];
  assign idle = row_valid_q == '0 && !out_valid_q;
  assign drop = failed_q || job_abort_i[list_i.tag];

  always_comb begin
    take = 1'b0;
    if (list_valid_i && !end_valid_q) begin
      case (list_i.kind)
        LIST_PICKS: take = drop || list_i.err != ERR_NONE || fill_free;
        LIST_ZERO: take = drop || fill_free;
        LIST_END: take = idle;
        default: take = 1'b0;
      endcase
    end
  end

  assign list_ready_o = take;
  assign write = take && list_i.kind == LIST_PICKS && !drop && list_i.err == ERR_NONE;
  assign fail = take && list_i.kind == LIST_PICKS && !drop && list_i.err != ERR_NONE;
  assign close = (write && list_i.last) || (take && list_i.kind == LIST_ZERO && !drop);

  // row shape from fanout
  assign fanout_less = 6'(job_ctx_i[list_i.tag].fanout - 7'd1);

  always_comb begin
    fill_entry.zero = list_i.kind == LIST_ZERO;
    fill_entry.tag = list_i.tag;
    fill_entry.node = list_i.node;
    fill_entry.run = list_i.run;
    fill_entry.picks = list_i.pos + 7'(list_i.picks);
    fill_entry.last_piece = fanout_less[5:4];
    fill_entry.last_bytes = {5'(fanout_less[3:0]) + 5'd1, 2'b00};
  end

  // send the head row
  assign drain_entry = row_q[drain_q];
  assign drain_valid = row_valid_q[drain_q];
  assign drain_skip = job_abort_i[drain_entry.tag] && piece_q == '0;
  assign row_end = piece_q == drain_entry.last_piece;
  assign out_free = !out_valid_q || piece_ready_i;
  assign load = drain_valid && !drain_skip && out_free;
  assign advance = load || (drain_valid && drain_skip);

  always_comb begin
    for (int word = 0; word < PieceWords; word++) begin
      piece_data[32*word+:32] = (!drain_entry.zero && 7'({piece_q, 4'(word)}) < drain_entry.picks)
          ? words_q[drain_q][{piece_q, 4'(word)}] : 32'hffff_ffff;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      row_q       <= '0;
      fill_q      <= 1'b0;
      drain_q     <= 1'b0;
      piece_q     <= '0;
      failed_q    <= 1'b0;
      out_valid_q <= 1'b0;
      end_valid_q <= 1'b0;
      end_tag_q   <= '0;
      end_err_q   <= ERR_NONE;
      end_node_q  <= '0;
      end_edge_q  <= '0;
    end else begin
      if (close) begin
        row_valid_q[fill_q] <= 1'b1;
        row_q[fill_q]       <= fill_entry;
        fill_q              <= !fill_q;
      end

      if (fail) begin
        failed_q <= 1'b1;
      end

      if (advance) begin
        if (drain_skip || row_end) begin
          piece_q <= '0;
          if (drain_entry.zero && drain_entry.run != 32'd1 && !drain_skip) begin
            row_q[drain_q].node <= drain_entry.node + 32'd1;
            row_q[drain_q].run  <= drain_entry.run - 32'd1;
          end else begin
            row_valid_q[drain_q] <= 1'b0;
            drain_q              <= !drain_q;
          end
        end else begin
          piece_q <= piece_q + 1'b1;
        end
      end

      if (load) begin
        out_valid_q <= 1'b1;
      end else if (piece_ready_i) begin
        out_valid_q <= 1'b0;
      end

      if (take && list_i.kind == LIST_END) begin
        end_valid_q <= 1'b1;
        end_tag_q   <= list_i.tag;
        end_err_q   <= list_i.err;
        end_node_q  <= list_i.node;
        end_edge_q  <= list_i.err_edge;
        failed_q    <= 1'b0;
      end else if (end_done_i) begin
        end_valid_q <= 1'b0;
      end
    end
  end

  // row words
  always_ff @(posedge clk_i) begin
    for (int word = 0; word < Words; word++) begin
      if (write && 7'(word) == list_i.pos) begin
        words_q[fill_q][word] <= list_i.index[0];
      end
      if (write && list_i.picks == 2'd2 && 7'(word) == list_i.pos + 7'd1) begin
        words_q[fill_q][word] <= list_i.index[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q          <= '0;
      out_q.kind     <= OUT_ROW;
      out_q.tag      <= drain_entry.tag;
      out_q.node     <= drain_entry.node;
      out_q.row_off  <= RowBytesW'({piece_q, 6'b0});
      out_q.nbytes   <= row_end ? drain_entry.last_bytes : 7'd64;
      out_q.data     <= piece_data;
      out_q.row_last <= row_end;
      out_q.status   <= STATUS_OK;
      out_q.err      <= ERR_NONE;
    end
  end

  assign piece_valid_o = out_valid_q;
  assign piece_o = out_q;
  assign end_valid_o = end_valid_q;
  assign end_tag_o = end_tag_q;
  assign end_err_o = end_err_q;
  assign end_node_o = end_node_q;
  assign end_edge_o = end_edge_q;

  `ABX_ASSERT_HANDSHAKE(ListHeld, list_valid_i, list_ready_o, list_i)
  `ABX_ASSERT_HANDSHAKE(RowPieceHeld, piece_valid_o, piece_ready_i, piece_o)
  `ABX_ASSERT_NEVER(ListJobAtRows, list_valid_i && list_i.kind == LIST_JOB)
  `ABX_ASSERT_IMPLIES(PicksCount,
                      list_valid_i && list_i.kind == LIST_PICKS && list_i.err == ERR_NONE,
                      list_i.picks != '0 && list_i.picks <= 2'(ListPicks))
  `ABX_ASSERT_IMPLIES(PicksFitRow, write,
                      list_i.pos + 7'(list_i.picks) <= job_ctx_i[list_i.tag].fanout)
  `ABX_ASSERT_IMPLIES(PicksBeforeLast, write && !list_i.last,
                      list_i.pos + 7'(list_i.picks) < job_ctx_i[list_i.tag].fanout)
  `ABX_ASSERT_IMPLIES(ZeroRunLength, list_valid_i && list_i.kind == LIST_ZERO, list_i.run != '0)
  `ABX_ASSERT_NEVER(RecordAfterFailure, take && failed_q && list_i.kind != LIST_END)
  `ABX_ASSERT_NEVER(EndDoneWithoutEnd, end_done_i && !end_valid_q)
  `ABX_ASSERT_NEVER(RowsCrossed, row_valid_q[fill_q] && !row_valid_q[drain_q])

`ifndef SYNTHESIS
  // list record order check
  logic node_open_q;
  node_t node_q;
  logic [6:0] next_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_open_q <= 1'b0;
      node_q      <= '0;
      next_pos_q  <= '0;
    end else if (take) begin
      if (list_i.kind == LIST_PICKS && list_i.err == ERR_NONE && !list_i.last) begin
        node_open_q <= 1'b1;
        node_q      <= list_i.node;
        next_pos_q  <= list_i.pos + 7'(list_i.picks);
      end else begin
        node_open_q <= 1'b0;
      end
    end
  end

  `ABX_ASSERT_IMPLIES(PicksStartNode, take && list_i.kind == LIST_PICKS && !node_open_q,
                      list_i.pos == '0)
  `ABX_ASSERT_IMPLIES(PicksFollow, take && list_i.kind == LIST_PICKS && node_open_q,
                      list_i.node == node_q && list_i.pos == next_pos_q)
  `ABX_ASSERT_NEVER(RunInsideNode, take && list_i.kind == LIST_ZERO && node_open_q)
  `ABX_ASSERT_NEVER(
      EndInsideNode,
      take && list_i.kind == LIST_END && node_open_q && !failed_q && !job_abort_i[list_i.tag])
`endif

endmodule
