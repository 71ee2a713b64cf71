`include "abx_assert.svh"

module abx_sampler_sva
  import abx_pkg::*;
  import abx_sampler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0] job_abort_q,

    input logic       pair_valid,
    input logic       pair_ready,
    input pick_pair_t pair,

    input logic       edge_valid_o,
    input logic       edge_ready_i,
    input edge_beat_t edge_o
);

  typedef struct packed {
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    edge_idx_t edge_num;
  } pick_t;

  // picks in lookup order until they leave. picks of an aborted job may be
  // dropped, so they are skipped until a lane matches or the job ends.
  pick_t picks_q[$];
  logic [NumJobs-1:0] aborted_q;
  logic pop;
  logic order_fault;
  logic lost_fault;

  assign pop = edge_valid_o && edge_ready_i;

  function automatic pick_t lane_pick(input int l);
    return '{
        tag: edge_o.tag,
        slot: edge_o.slot,
        pos: edge_o.pos + 32'(l),
        edge_num: edge_o.lane_edge[l]
    };
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picks_q.delete();
      aborted_q   <= '0;
      order_fault <= 1'b0;
      lost_fault  <= 1'b0;
    end else begin
      order_fault <= 1'b0;
      lost_fault  <= 1'b0;
      aborted_q   <= aborted_q | job_abort_q;

      if (pop && edge_o.kind == ITEM_NODE) begin
        for (int l = 0; l < int'(edge_o.count) && l < 2; l++) begin
          while (picks_q.size() != 0 && aborted_q[picks_q[0].tag] && picks_q[0] != lane_pick(l)) begin
            void'(picks_q.pop_front());
          end
          if (picks_q.size() == 0 || picks_q[0] != lane_pick(l)) begin
            order_fault <= 1'b1;
          end else begin
            void'(picks_q.pop_front());
          end
        end
      end
      if (pop && edge_o.kind == ITEM_JOB_END) begin
        while (picks_q.size() != 0 && picks_q[0].tag == edge_o.tag && aborted_q[edge_o.tag]) begin
          void'(picks_q.pop_front());
        end
        if (picks_q.size() != 0 && picks_q[0].tag == edge_o.tag) begin
          lost_fault <= 1'b1;
        end
        aborted_q[edge_o.tag] <= job_abort_q[edge_o.tag];
      end

      if (pair_valid && pair_ready && pair.kind == ITEM_NODE) begin
        for (int l = 0; l < int'(pair.count); l++) begin
          picks_q.push_back('{
              tag: pair.tag,
              slot: pair.slot,
              pos: 32'(pair.index) + 32'(l),
              edge_num: pair.edge_base + pair.offset[l]
          });
        end
      end
    end
  end

  // every pick leaves once, in lookup order, in a lane of its own edge,
  // position, job and slot, and none is left behind at its job's end
  `ABX_ASSERT_NEVER(PickOrder, order_fault)
  `ABX_ASSERT_NEVER(PickLost, lost_fault)

endmodule

bind abx_sampler abx_sampler_sva u_sampler_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_abort_q (job_abort_q),
    .pair_valid  (pair_valid),
    .pair_ready  (pair_ready),
    .pair        (pair),
    .edge_valid_o(edge_valid_o),
    .edge_ready_i(edge_ready_i),
    .edge_o      (edge_o)
);
