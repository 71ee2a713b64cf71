`include "abx_assert.svh"

module abx_cover_walker (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_pool_full_i,
    input logic zero_run_i,
    input logic hub_split_i,
    input logic abort_in_hub_i
);

  `ABX_COVER(slot_pool_full, slot_pool_full_i)
  `ABX_COVER(degree_zero_run, zero_run_i)
  `ABX_COVER(hub_split, hub_split_i)
  `ABX_COVER(abort_mid_hub, abort_in_hub_i)

endmodule

// a hub is split when its first segment leaves without the last, and an abort
// lands mid-hub while the walker still owes segments of that node
bind abx_csr_walker abx_cover_walker u_cover_walker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_pool_full_i(!slot_any),
    .zero_run_i      (item_load && item_d.kind == ITEM_ZERO),
    .hub_split_i     (item_load && item_d.kind == ITEM_NODE && item_d.seg_first && !item_d.seg_last),
    .abort_in_hub_i  (c_abort && c_state_q == C_WALK && c_seg_q)
);
