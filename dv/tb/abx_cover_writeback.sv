`include "abx_assert.svh"

module abx_cover_writeback (
    input logic clk_i,
    input logic rst_ni,
    input logic page_cut_i
);

  `ABX_COVER(burst_cut_at_4kb, page_cut_i)

endmodule

// the next line of the same job would extend the run but starts a new 4 KB page
bind abx_writeback_burst abx_cover_writeback u_cover_writeback (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .page_cut_i(take_line && run_valid_q && run_tag_q == line_tag_i
        && line_addr_i == run_last_q + 1'b1 && line_addr_i[5:0] == '0)
);
