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

  // partial products, one byte of the index by one byte of the stride each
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

  // halves of the product
  logic [31:0] low_q;
  logic [31:0] high_q;
  addr_t base2_q;
  logic range2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q    <= '0;
      high_q   <= '0;
      base2_q  <= '0;
      range2_q <= 1'b0;
    end else begin
      low_q    <= 32'(part_q[0][0]) + {8'd0, part_q[0][1], 8'd0} + {8'd0, part_q[1][0], 8'd0}
          + {part_q[1][1], 16'd0};
      high_q   <= 32'(part_q[2][0]) + {8'd0, part_q[2][1], 8'd0} + {8'd0, part_q[3][0], 8'd0}
          + {part_q[3][1], 16'd0};
      base2_q  <= base_q;
      range2_q <= range_q;
    end
  end

  // base and both halves: one carry-save step, then 16-bit blocks whose
  // upper two are formed for both carries in, so that no carry ripples
  // through all 48 bits
  addr_t save_sum;
  addr_t save_carry;
  logic [16:0] block0;
  logic [1:0][16:0] block1;
  logic [1:0][AddrW-33:0] block2;
  logic carry1;
  logic carry2;
  addr_t row_addr;

  always_comb begin
    addr_t high_part;
    addr_t low_part;
    high_part = {high_q, 16'd0};
    low_part = AddrW'(low_q);
    save_sum = base2_q ^ high_part ^ low_part;
    save_carry = ((base2_q & high_part) | (base2_q & low_part) | (high_part & low_part)) << 1;
    block0 = 17'(save_sum[15:0]) + 17'(save_carry[15:0]);
    for (int c = 0; c < 2; c++) begin
      block1[c] = 17'(save_sum[31:16]) + 17'(save_carry[31:16]) + 17'(c);
      block2[c] = save_sum[AddrW-1:32] + save_carry[AddrW-1:32] + (AddrW - 32)'(c);
    end
    carry1 = block0[16];
    carry2 = block1[carry1][16];
    row_addr = {block2[carry2], block1[carry1][15:0], block0[15:0]};
  end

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
