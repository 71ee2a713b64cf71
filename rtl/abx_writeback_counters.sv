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
  logic [NumCounters-1:0][63:0] count_q;
  logic [63:0] rd_data_q;

  always_comb begin
    step = '0;
    step[CNT_ACTIVE] = StepW'(events_i.active);
    step[CNT_FEAT_BEATS0] = StepW'(events_i.feat_beat0);
    step[CNT_FEAT_BEATS1] = StepW'(events_i.feat_beat1);
    step[CNT_TREE_BUSY] = StepW'(events_i.tree_busy);
    step[CNT_INDEX_STALL] = StepW'(events_i.index_stall);
    step[CNT_EDGES] = StepW'(events_i.edges);
    step[CNT_ROWS] = events_i.rows;
    step[CNT_CACHE_LOOKUP] = StepW'(events_i.cache_lookup);
    step[CNT_CACHE_HIT] = StepW'(events_i.cache_hit);
    step[CNT_CACHE_MISS] = StepW'(events_i.cache_miss);
    step[CNT_CACHE_MERGE] = StepW'(events_i.cache_merge);
    step[CNT_CACHE_BYPASS] = StepW'(events_i.cache_bypass);
    // a prefetch field is the event count of both streams together, 0 to 3
    step[CNT_PF_N] = StepW'(events_i.pf_n);
    step[CNT_PF_P] = StepW'(events_i.pf_p);
    step[CNT_PF_A] = StepW'(events_i.pf_a);
    step[CNT_PF_ALPHA] = StepW'(events_i.pf_alpha);
    step[CNT_PF_B] = StepW'(events_i.pf_b);
    step[CNT_PF_BETA] = StepW'(events_i.pf_beta);
    step[CNT_PF_D] = StepW'(events_i.pf_d);
    step[CNT_PF_DELTA] = StepW'(events_i.pf_delta);
    step[CNT_PF_MD] = StepW'(events_i.pf_md);
    step[CNT_PF_MF] = StepW'(events_i.pf_mf);
    step[CNT_PF_MP] = StepW'(events_i.pf_mp);
    step[CNT_PF_M] = StepW'(events_i.pf_m);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      rd_data_q <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (clear_i) begin
          count_q[i] <= '0;
        end else begin
          count_q[i] <= count_q[i] + 64'(step[i]);
        end
      end
      rd_data_q <= (rd_idx_i < CounterIdxW'(NumCounters)) ? count_q[rd_idx_i] : '0;
    end
  end

  assign rd_data_o = rd_data_q;

  `ABX_ASSERT_KNOWN(ClearKnown, clear_i)
  `ABX_ASSERT_KNOWN(EventsKnown, events_i)

endmodule
