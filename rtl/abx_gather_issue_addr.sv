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

  // partial products
  logic [31:0] low_q;
  logic [31:0] high_q;
  addr_t base_q;
  logic range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      high_q  <= '0;
      base_q  <= '0;
      range_q <= 1'b0;
    end else if (valid_i) begin
      low_q   <= index_i[15:0] * stride_i;
      high_q  <= index_i[31:16] * stride_i;
      base_q  <= base_i;
      range_q <= index_i < rows_i;
    end
  end

  // product
  addr_t product_q;
  addr_t base2_q;
  logic  range2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      base2_q   <= '0;
      range2_q  <= 1'b0;
    end else begin
      product_q <= {high_q, 16'd0} + AddrW'(low_q);
      base2_q   <= base_q;
      range2_q  <= range_q;
    end
  end

  // base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_addr_o <= '0;
      in_range_o <= 1'b0;
    end else begin
      row_addr_o <= base2_q + product_q;
      in_range_o <= range2_q;
    end
  end

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)

endmodule
