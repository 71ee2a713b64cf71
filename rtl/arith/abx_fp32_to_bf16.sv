`include "abx_assert.svh"

module abx_fp32_to_bf16 (
    input  logic [31:0] fp32_i,
    output logic [15:0] bf16_o
);

  localparam logic [15:0] CanonicalNan = 16'h7FC0;

  logic is_nan;
  logic round_up;
  logic [15:0] rounded;

  // the carry out of the mantissa moves into the exponent, so the largest
  // finite values round to infinity and subnormals round into normals
  assign is_nan   = (fp32_i[30:23] == 8'hFF) && (fp32_i[22:0] != '0);
  assign round_up = fp32_i[15] && ((fp32_i[14:0] != '0) || fp32_i[16]);
  assign rounded  = fp32_i[31:16] + 16'(round_up);
  assign bf16_o   = is_nan ? CanonicalNan : rounded;

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(fp32_i)) begin
      NanIsCanonical :
      assert (!((bf16_o[14:7] == 8'hFF) && (bf16_o[6:0] != '0)) || (bf16_o == CanonicalNan));
      SignKept : assert (bf16_o == CanonicalNan || bf16_o[15] == fp32_i[31]);
    end
  end
`endif

endmodule
