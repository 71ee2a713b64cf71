`include "abx_assert.svh"

module abx_cover_reorder (
    input logic clk_i,
    input logic rst_ni,
    input logic full_i
);

  `ABX_COVER(reorder_full, full_i)

endmodule

bind abx_neighbor_reorder_select abx_cover_reorder u_cover_reorder (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .full_i(32'(count_q) == RobEntries)
);
