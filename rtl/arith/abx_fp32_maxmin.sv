`include "abx_assert.svh"

module abx_fp32_maxmin (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        min_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  // sign-magnitude to an unsigned key, so that -0 sorts below +0
  function automatic logic [31:0] order_key(input logic [31:0] value);
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  logic a_nan;
  logic b_nan;
  logic a_above;
  logic [31:0] result;

  assign a_nan   = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign b_nan   = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  assign a_above = order_key(a_i) > order_key(b_i);

  always_comb begin
    if (a_nan || b_nan) begin
      result = CanonicalNan;
    end else if (a_above != min_i) begin
      result = a_i;
    end else begin
      result = b_i;
    end
  end

  logic valid_q;
  logic [31:0] result_q;

  always_ff @(posedge clk_i) begin
    result_q <= result;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  assign valid_o  = valid_q;
  assign result_o = result_q;

  `ABX_ASSERT_KNOWN(ValidInKnown, valid_i)
  `ABX_ASSERT_IMPLIES(OperandsKnown, valid_i, !$isunknown({min_i, a_i, b_i}))
  `ABX_ASSERT_IMPLIES(ResultKnown, valid_o, !$isunknown(result_o))
  `ABX_ASSERT_IMPLIES(NanIsCanonical,
                      valid_o && (result_o[30:23] == 8'hFF) && (result_o[22:0] != '0),
                      result_o == CanonicalNan)

endmodule
