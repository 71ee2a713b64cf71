`include "abx_assert.svh"

module abx_sampler_beat
  import abx_pkg::*;
  import abx_sampler_pkg::*;
#(
    parameter int unsigned Lines = StoreLines
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0] job_abort_i,

    input  logic         queue_valid_i,
    output logic         queue_ready_o,
    input  queue_entry_t queue_i,

    input  logic [  Lines-1:0]                line_ready_i,
    input  logic [  Lines-1:0]                line_err_i,
    input  logic [NumJobs-1:0]                job_busy_i,
    output logic [        1:0]                release_o,
    output logic [        1:0][ StoreIdW-1:0] release_line_o,
    output logic [        1:0]                read_o,
    output logic [        1:0][StoreRowW-1:0] read_row_o,
    input  logic [        1:0][DescDataW-1:0] read_data_i,

    output logic       edge_valid_o,
    input  logic       edge_ready_i,
    output edge_beat_t edge_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // stage h, head waits
  pick_head_t head;
  logic aborted;
  logic picks;
  logic marker;
  logic [1:0] line_ok;
  logic [1:0] line_bad;
  logic data_ok;
  logic end_ok;
  logic room;
  logic go;
  logic split;
  logic drop;
  logic emit;
  logic pop;
  logic half_q;
  logic carry_first_q;
  logic r_valid_q;
  logic [OutCountW-1:0] out_count;

  assign head = queue_i.head;
  assign aborted = job_abort_i[head.tag];
  assign picks = head.kind == ITEM_NODE && head.count != '0 && !aborted;
  assign marker = head.kind == ITEM_NODE && !picks;

  for (genvar l = 0; l < 2; l++) begin : g_line
    assign line_ok[l]  = !queue_i.use_line[l] || line_ready_i[queue_i.line[l]];
    assign line_bad[l] = queue_i.use_line[l] && line_err_i[queue_i.line[l]];
  end

  assign data_ok = !picks || &line_ok;

  // job end after its lines
  assign end_ok = head.kind != ITEM_JOB_END || !job_busy_i[head.tag];
  assign room = 32'(out_count) + 32'(r_valid_q) < 32'(OutDepth);
  assign go = queue_valid_i && data_ok && end_ok && room;

  // failing second pick split
  assign split = picks && !head.weighted && head.count == 2'd2 && !half_q && line_bad[1];

  // aborted node as one marker
  assign drop = marker && !head.last && head.err == ERR_NONE;
  assign emit = go && !drop;
  assign pop = go && !split;
  assign queue_ready_o = pop;

  // the head's words are read in every cycle that it waits, not only when it
  // leaves, which keeps the line checks off the RAM's read enable. the data is
  // used only in the cycle after the head leaves, when its lines have arrived,
  // and a line's row is never written while a queued pick holds it.
  for (genvar l = 0; l < 2; l++) begin : g_port
    assign release_o[l] = pop && queue_i.use_line[l];
    assign release_line_o[l] = queue_i.line[l];
    assign read_o[l] = queue_valid_i && picks && queue_i.use_line[l];
    assign read_row_o[l] = {queue_i.line[l], queue_i.word[l][3]};
  end

  // beat without data
  edge_beat_t h_beat;
  logic h_second;

  assign h_second = picks && half_q;

  always_comb begin
    h_beat = '0;
    h_beat.kind = head.kind;
    h_beat.tag = head.tag;
    h_beat.slot = head.slot;
    h_beat.pos = 32'(head.index) + 32'(h_second);
    if (head.kind == ITEM_ZERO) begin
      h_beat.run = head.edge_num[0];
    end else begin
      h_beat.edge_num = head.edge_num[h_second];
    end
    h_beat.first = head.kind != ITEM_NODE || ((head.first || carry_first_q) && !half_q);
    h_beat.last  = head.kind != ITEM_NODE || (head.last && !split);
    h_beat.err   = head.err;
    if (picks) begin
      if (half_q) begin
        h_beat.count = 3'd1;
        h_beat.err   = ERR_INDEX_READ;
      end else if (split) begin
        h_beat.count = 3'd1;
        if (line_bad[0]) begin
          h_beat.err = ERR_INDEX_READ;
        end
      end else begin
        h_beat.count = 3'(head.count);
        if (line_bad[0]) begin
          h_beat.err = ERR_INDEX_READ;
        end else if (head.weighted && line_bad[1]) begin
          h_beat.err = ERR_WEIGHT_READ;
        end
      end
      h_beat.split = h_beat.count;
      h_beat.lane_edge[0] = head.edge_num[h_second];
      if (h_beat.count == 3'd2) begin
        h_beat.lane_edge[1] = head.edge_num[1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
      carry_first_q <= 1'b0;
    end else if (go) begin
      half_q <= split;
      if (drop) begin
        carry_first_q <= carry_first_q || (head.first && !half_q);
      end else begin
        carry_first_q <= 1'b0;
      end
    end
  end

  // stage r, words into lanes
  edge_beat_t r_beat_q;
  logic r_picks_q;
  logic r_second_q;
  logic r_weighted_q;
  logic [1:0][2:0] r_word_q;
  logic [1:0][31:0] lane_word;
  edge_beat_t out_push;
  logic out_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_beat_q <= '0;
      r_picks_q <= 1'b0;
      r_second_q <= 1'b0;
      r_weighted_q <= 1'b0;
      r_word_q <= '0;
    end else begin
      r_valid_q <= emit;
      if (emit) begin
        r_beat_q <= h_beat;
        r_picks_q <= picks;
        r_second_q <= h_second;
        r_weighted_q <= head.weighted;
        for (int l = 0; l < 2; l++) begin
          r_word_q[l] <= queue_i.word[l][2:0];
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_word
    assign lane_word[p] = read_data_i[p][32*r_word_q[p]+:32];
  end

  always_comb begin
    out_push = r_beat_q;
    if (r_picks_q) begin
      out_push.index[0] = r_second_q ? lane_word[1] : lane_word[0];
      if (r_weighted_q) begin
        out_push.weight[0] = lane_word[1];
      end else if (r_beat_q.count == 3'd2) begin
        out_push.index[1] = lane_word[1];
      end
    end
  end

  abx_fifo #(
      .Width($bits(edge_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_push),
      .pop_valid_o (edge_valid_o),
      .pop_ready_i (edge_ready_i),
      .pop_data_o  (edge_o),
      .count_o     (out_count)
  );

  `ABX_ASSERT_HANDSHAKE(EdgeStable, edge_valid_o, edge_ready_i, edge_o)
  `ABX_ASSERT_KNOWN(EdgeValidKnown, edge_valid_o)
  `ABX_ASSERT_IMPLIES(EdgeKnown, edge_valid_o, !$isunknown(edge_o))
  `ABX_ASSERT_NEVER(OutOverflow, r_valid_q && !out_push_ready)
  `ABX_ASSERT_IMPLIES(BeatWithinNode, edge_valid_o,
                      edge_o.count <= 3'd2 && edge_o.split == edge_o.count)
  `ABX_ASSERT_IMPLIES(SplitOnlyPairs, go && split, !half_q && queue_i.use_line[1])
  `ABX_ASSERT_IMPLIES(HalfOnlyOnPicks, half_q && queue_valid_i, head.kind == ITEM_NODE)

endmodule
