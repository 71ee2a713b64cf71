`include "abx_assert.svh"

module abx_unpack_merge
  import abx_pkg::*;
#(
    parameter  int unsigned Width      = RetireWidth,
    localparam int unsigned GroupBytes = Lanes * 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [Width-1:0]      to_current_i,
    input logic  [Width-1:0]      to_next_i,
    input logic  [Width-1:0]      tail_i,
    input logic  [Width-1:0][8:0] start_i,
    input logic  [Width-1:0][8:0] head_end_i,
    input logic  [Width-1:0][6:0] tail_end_i,
    input line_t [Width-1:0]      data_i,

    input  logic [GroupBytes-1:0][7:0] held_i,
    output logic [GroupBytes-1:0][7:0] merged_o,
    output logic [GroupBytes-1:0][7:0] next_o
);

  // byte ranges as masks over the group
  logic [Width-1:0][GroupBytes-1:0] head_mask;
  logic [Width-1:0][GroupBytes-1:0] tail_mask;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      head_mask[i] = ({GroupBytes{1'b1}} << start_i[i]) & ~({GroupBytes{1'b1}} << head_end_i[i]);
      tail_mask[i] = tail_i[i] ? ~({GroupBytes{1'b1}} << tail_end_i[i]) : '0;
    end
  end

  // pieces never overlap within one group, so the selects are one-hot
  always_comb begin
    for (int q = 0; q < GroupBytes; q++) begin
      logic hit;
      logic [7:0] current;
      logic [7:0] next;
      hit = 1'b0;
      current = '0;
      next = '0;
      for (int i = 0; i < Width; i++) begin
        logic [7:0] source;
        source = data_i[i][8*(q%LineBytes)+:8];
        if (to_current_i[i] && head_mask[i][q]) begin
          hit = 1'b1;
          current = current | source;
        end
        if ((to_next_i[i] && head_mask[i][q]) || tail_mask[i][q]) begin
          next = next | source;
        end
      end
      merged_o[q] = hit ? current : held_i[q];
      next_o[q]   = next;
    end
  end

  `ABX_ASSERT_NEVER(CurrentAndNext, (to_current_i & to_next_i) != '0)

endmodule
