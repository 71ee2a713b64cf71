`include "abx_assert.svh"

module abx_gather_issue_addr
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         valid_i,
    input  logic  [31:0] index_i,
    input  logic  [15:0] stride_i,
    input  addr_t        base_i,
    input  logic  [31:0] rows_i,
    output addr_t        row_addr_o,
    output logic         in_range_o
);

  // byte partial products
  logic [3:0][1:0][15:0] part_q;
  addr_t base_q;
  logic range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q  <= '0;
      base_q  <= '0;
      range_q <= 1'b0;
    end else if (valid_i) begin
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 2; j++) begin
          part_q[i][j] <= index_i[8*i+:8] * stride_i[8*j+:8];
        end
      end
      base_q  <= base_i;
      range_q <= index_i < rows_i;
    end
  end

  // the sum is split at bit 24 and the low half's carry of at most 4 is
  // added in the last stage, so no carry runs through all 48 bits
  localparam int unsigned SplitW = 24;
  localparam int unsigned HighW = AddrW - SplitW;
  localparam int unsigned LowW = SplitW + 3;

  logic [LowW-1:0] low_q;
  logic [HighW-1:0] high_q;
  logic range2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q    <= '0;
      high_q   <= '0;
      range2_q <= 1'b0;
    end else begin
      low_q <= LowW'(base_q[SplitW-1:0]) + LowW'(part_q[0][0]) + LowW'({part_q[0][1], 8'd0})
          + LowW'({part_q[1][0], 8'd0}) + LowW'({part_q[1][1][7:0], 16'd0})
          + LowW'({part_q[2][0][7:0], 16'd0});
      high_q <= base_q[AddrW-1:SplitW] + HighW'(part_q[1][1][15:8]) + HighW'(part_q[2][0][15:8])
          + HighW'(part_q[2][1]) + HighW'(part_q[3][0]) + HighW'({part_q[3][1], 8'd0});
      range2_q <= range_q;
    end
  end

  addr_t row_addr;

  assign row_addr = {high_q + HighW'(low_q[LowW-1:SplitW]), low_q[SplitW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_addr_o <= '0;
      in_range_o <= 1'b0;
    end else begin
      row_addr_o <= row_addr;
      in_range_o <= range2_q;
    end
  end

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)

endmodule
