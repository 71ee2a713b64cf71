`include "abx_assert.svh"

module abx_mul_split #(
    parameter  int unsigned AWidth = 32,
    parameter  int unsigned BWidth = 32,
    localparam int unsigned PWidth = AWidth + BWidth
) (
    input  logic              clk_i,
    input  logic [AWidth-1:0] a_i,
    input  logic [BWidth-1:0] b_i,
    output logic [PWidth-1:0] product_o
);

  localparam int unsigned Limb = 16;
  localparam int unsigned ALimbs = (AWidth + Limb - 1) / Limb;
  localparam int unsigned BLimbs = (BWidth + Limb - 1) / Limb;

  logic [ALimbs*Limb-1:0] a_wide;
  logic [BLimbs*Limb-1:0] b_wide;

  assign a_wide = (ALimbs * Limb)'(a_i);
  assign b_wide = (BLimbs * Limb)'(b_i);

  // stage 1: 16 by 16 partial products
  logic [ALimbs-1:0][BLimbs-1:0][2*Limb-1:0] partial_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ALimbs; i++) begin
      for (int j = 0; j < BLimbs; j++) begin
        partial_q[i][j] <= a_wide[i*Limb+:Limb] * b_wide[j*Limb+:Limb];
      end
    end
  end

  // stage 2: sum
  always_ff @(posedge clk_i) begin
    logic [PWidth-1:0] sum;
    sum = '0;
    for (int i = 0; i < ALimbs; i++) begin
      for (int j = 0; j < BLimbs; j++) begin
        sum = sum + (PWidth'(partial_q[i][j]) << ((i + j) * Limb));
      end
    end
    product_o <= sum;
  end

endmodule
