`include "abx_assert.svh"

module abx_reduce_skid
  import abx_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  lane_group_t in_i,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output lane_group_t out_o
);

  logic main_valid_q;
  lane_group_t main_q;
  logic spare_valid_q;
  lane_group_t spare_q;
  logic take_in;
  logic load_main;

  // the ready is registered, so a group offered while the head is held lands
  // in the spare entry
  assign in_ready_o = !spare_valid_q;
  assign take_in = in_valid_i && in_ready_o;
  assign load_main = !main_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (load_main) begin
      main_valid_q  <= spare_valid_q || take_in;
      spare_valid_q <= 1'b0;
    end else if (take_in) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_main) begin
      main_q <= spare_valid_q ? spare_q : in_i;
    end
    if (!load_main && take_in) begin
      spare_q <= in_i;
    end
  end

  assign out_valid_o = main_valid_q;
  assign out_o = main_q;

  `ABX_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `ABX_ASSERT_HANDSHAKE(InStable, in_valid_i, in_ready_o, in_i)
  `ABX_ASSERT_NEVER(SpareWithoutHead, spare_valid_q && !main_valid_q)
  `ABX_COVER(SpareUsed, take_in && !load_main)

endmodule
