`include "abx_assert.svh"

module abx_writeback_counters
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input events_t events_i,

    input  logic [CounterIdxW-1:0] rd_idx_i,
    output logic [           63:0] rd_data_o,
    input  logic                   clear_i
);

  localparam int unsigned StepW = 4;

  logic [NumCounters-1:0][StepW-1:0] step;
  logic [NumCounters-1:0][31:0] low_q;
  logic [NumCounters-1:0] top_q;
  logic [NumCounters-1:0][31:0] high_q;
  logic [NumCounters-1:0][32:0] low_sum;
  logic [NumCounters-1:0][4:0] nibble_sum;
  logic [NumCounters-1:0] carry;
  logic [63:0] rd_data_q;
  events_t events_q;

  // an event that meets a clear is dropped, so the counter still reads 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else if (clear_i) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  always_comb begin
    step = '0;
    step[CNT_ACTIVE] = StepW'(events_q.active);
    step[CNT_FEAT_BEATS0] = StepW'(events_q.feat_beat0);
    step[CNT_FEAT_BEATS1] = StepW'(events_q.feat_beat1);
    step[CNT_TREE_BUSY] = StepW'(events_q.tree_busy);
    step[CNT_INDEX_STALL] = StepW'(events_q.index_stall);
    step[CNT_EDGES] = StepW'(events_q.edges);
    step[CNT_ROWS] = events_q.rows;
    step[CNT_CACHE_LOOKUP] = StepW'(events_q.cache_lookup);
    step[CNT_CACHE_HIT] = StepW'(events_q.cache_hit);
    step[CNT_CACHE_MISS] = StepW'(events_q.cache_miss);
    step[CNT_CACHE_MERGE] = StepW'(events_q.cache_merge);
    step[CNT_CACHE_BYPASS] = StepW'(events_q.cache_bypass);
    // prefetch steps, 0 to 3
    step[CNT_PF_N] = StepW'(events_q.pf_n);
    step[CNT_PF_P] = StepW'(events_q.pf_p);
    step[CNT_PF_A] = StepW'(events_q.pf_a);
    step[CNT_PF_ALPHA] = StepW'(events_q.pf_alpha);
    step[CNT_PF_B] = StepW'(events_q.pf_b);
    step[CNT_PF_BETA] = StepW'(events_q.pf_beta);
    step[CNT_PF_D] = StepW'(events_q.pf_d);
    step[CNT_PF_DELTA] = StepW'(events_q.pf_delta);
    step[CNT_PF_MD] = StepW'(events_q.pf_md);
    step[CNT_PF_MF] = StepW'(events_q.pf_mf);
    step[CNT_PF_MP] = StepW'(events_q.pf_mp);
    step[CNT_PF_M] = StepW'(events_q.pf_m);
    step[CNT_PICKS] = StepW'(events_q.pick);
    step[CNT_PICK_REPLACE] = StepW'(events_q.pick_replace);
    step[CNT_PICK_LOOKUP] = StepW'(events_q.pick_lookup);
    step[CNT_PICK_HIT] = StepW'(events_q.pick_hit);
    step[CNT_PICK_MISS] = StepW'(events_q.pick_miss);
    step[CNT_PICK_MERGE] = StepW'(events_q.pick_merge);
  end

  // the step is under 16, so the lower half carries only when its bits 31:4
  // are all ones, which is kept in a flop to keep the upper add short
  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      low_sum[i] = {1'b0, low_q[i]} + 33'(step[i]);
      nibble_sum[i] = {1'b0, low_q[i][3:0]} + 5'(step[i]);
      carry[i] = top_q[i] && nibble_sum[i][4];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      top_q <= '0;
      high_q <= '0;
      rd_data_q <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (clear_i) begin
          low_q[i]  <= '0;
          top_q[i]  <= 1'b0;
          high_q[i] <= '0;
        end else begin
          low_q[i]  <= low_sum[i][31:0];
          top_q[i]  <= &low_sum[i][31:4];
          high_q[i] <= high_q[i] + 32'(carry[i]);
        end
      end
      rd_data_q <= (rd_idx_i < CounterIdxW'(NumCounters)) ? {high_q[rd_idx_i], low_q[rd_idx_i]} : '0;
    end
  end

  assign rd_data_o = rd_data_q;

  `ABX_ASSERT_KNOWN(ClearKnown, clear_i)
  `ABX_ASSERT_KNOWN(EventsKnown, events_i)
  for (genvar i = 0; i < NumCounters; i++) begin : g_check
    `ABX_ASSERT_NEVER(CarryAgrees, carry[i] != low_sum[i][32])
  end

endmodule
