`include "abx_assert.svh"

module abx_bf16_to_fp32 (
    input  logic [15:0] bf16_i,
    output logic [31:0] fp32_o
);

  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  logic is_nan;

  assign is_nan = (bf16_i[14:7] == 8'hFF) && (bf16_i[6:0] != '0);
  assign fp32_o = is_nan ? CanonicalNan : {bf16_i, 16'd0};

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(bf16_i)) begin
      NanIsCanonical :
      assert (!((fp32_o[30:23] == 8'hFF) && (fp32_o[22:0] != '0)) || (fp32_o == CanonicalNan));
    end
  end
`endif

endmodule
