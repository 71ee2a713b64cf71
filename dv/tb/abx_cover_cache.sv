`include "abx_assert.svh"

module abx_cover_cache (
    input logic clk_i,
    input logic rst_ni,
    input logic target_list_full_i,
    input logic nonalloc_i
);

  `ABX_COVER(mshr_target_list_full, target_list_full_i)
  `ABX_COVER(non_allocating_miss, nonalloc_i)

endmodule

// a miss that finds its line's MSHR out of target room goes to memory without allocating
bind abx_feature_cache_bank abx_cover_cache u_cover_cache (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .target_list_full_i(s2_decide && s2_saw_q && mshr_live[s2_seen_q] && s2_full_q),
    .nonalloc_i        (ev_nonalloc_o)
);
