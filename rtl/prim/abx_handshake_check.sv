`include "abx_assert.svh"

module abx_handshake_check #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [Width-1:0] payload_i
);

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)
  `ABX_ASSERT_IMPLIES(ReadyKnown, valid_i, !$isunknown(ready_i))
  `ABX_ASSERT_HANDSHAKE(HeldUntilReady, valid_i, ready_i, payload_i)

endmodule
