`include "abx_assert.svh"

module abx_index_streamer_lines
  import abx_pkg::*;
  import abx_index_streamer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input edge_idx_t [Recs-1:0]                   rec_edge_first_i,
    input logic      [Recs-1:0][Streams-1:0][3:0] rec_word_i,
    input logic      [PosW-1:0]                   distance_i,

    input  logic  beat_valid_i,
    output logic  beat_ready_o,
    input  beat_t beat_i,

    output logic                 lines_valid_o,
    input  logic                 lines_ready_i,
    output beat_t                lines_beat_o,
    output lines_t [Streams-1:0] lines_o
);

  // stage a: word offsets
  logic a_ready;
  logic a_valid_q;
  beat_t a_beat_q;
  edge_idx_t a_edge_first_q;
  logic [Streams-1:0][3:0] a_word_q;
  logic b_ready;
  logic [Streams-1:0][32:0] a_offset;

  assign a_ready = !a_valid_q || b_ready;
  assign beat_ready_o = a_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_beat_q <= '0;
      a_edge_first_q <= '0;
      a_word_q <= '0;
    end else if (a_ready) begin
      a_valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        a_beat_q <= beat_i;
        a_edge_first_q <= rec_edge_first_i[beat_i.rec];
        a_word_q <= rec_word_i[beat_i.rec];
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_offset
    assign a_offset[s] = {1'b0, a_beat_q.edge_num - a_edge_first_q} + 33'(a_word_q[s]);
  end

  // stage b: lines touched
  logic b_valid_q;
  beat_t b_beat_q;
  logic [Streams-1:0][32:0] b_offset_q;
  logic b_spare_valid_q;
  beat_t b_spare_beat_q;
  logic [Streams-1:0][32:0] b_spare_offset_q;
  logic b_take;
  logic b_free;
  lines_t [Streams-1:0] b_lines;
  logic [Streams-1:0] prev_valid_q;
  logic [Streams-1:0][LineNumW-1:0] prev_line_q;

  // spare entry for stalls
  assign b_ready = !b_spare_valid_q;
  assign b_take  = a_valid_q && b_ready;
  assign b_free  = !b_valid_q || lines_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_beat_q <= '0;
      b_offset_q <= '0;
      b_spare_valid_q <= 1'b0;
      b_spare_beat_q <= '0;
      b_spare_offset_q <= '0;
    end else if (b_free) begin
      if (b_spare_valid_q) begin
        b_valid_q <= 1'b1;
        b_beat_q <= b_spare_beat_q;
        b_offset_q <= b_spare_offset_q;
        b_spare_valid_q <= 1'b0;
      end else begin
        b_valid_q <= b_take;
        if (b_take) begin
          b_beat_q   <= a_beat_q;
          b_offset_q <= a_offset;
        end
      end
    end else if (b_take) begin
      b_spare_valid_q  <= 1'b1;
      b_spare_beat_q   <= a_beat_q;
      b_spare_offset_q <= a_offset;
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_lines
    logic [4:0] span;

    assign span = {1'b0, b_offset_q[s][3:0]} + 5'(b_beat_q.count);
    assign b_lines[s].word = b_offset_q[s][3:0];
    assign b_lines[s].first_line = LineNumW'(b_offset_q[s][32:4]);
    assign b_lines[s].straddle = span > 5'(WordsPerLine);
    assign b_lines[s].last_line = b_lines[s].first_line + LineNumW'(b_lines[s].straddle);
    assign b_lines[s].enter = !prev_valid_q[s] || b_lines[s].last_line != prev_line_q[s];
    assign b_lines[s].target = b_lines[s].last_line + LineNumW'(distance_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= '0;
      prev_line_q  <= '0;
    end else if (b_valid_q && lines_ready_i && b_beat_q.stream) begin
      if (b_beat_q.kind == ITEM_JOB_END) begin
        prev_valid_q <= '0;
      end else if (b_beat_q.count != '0) begin
        for (int s = 0; s < Streams; s++) begin
          prev_valid_q[s] <= 1'b1;
          prev_line_q[s]  <= b_lines[s].last_line;
        end
      end
    end
  end

  assign lines_valid_o = b_valid_q;
  assign lines_beat_o  = b_beat_q;
  assign lines_o       = b_lines;

  `ABX_ASSERT_NEVER(
      TwoLinesEntered,
      b_valid_q && b_beat_q.stream && b_beat_q.count != '0 && !prev_valid_q[0] && b_lines[0].straddle)
  `ABX_ASSERT_IMPLIES(
      EdgesInOrder,
      b_valid_q && lines_ready_i && b_beat_q.stream && b_beat_q.count != '0 && prev_valid_q[0],
      b_lines[0].last_line == prev_line_q[0] || b_lines[0].last_line == prev_line_q[0] + LineNumW'(1))
  `ABX_ASSERT_NEVER(SpareWithoutBeat, b_spare_valid_q && !b_valid_q)

endmodule
