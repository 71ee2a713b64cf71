`include "abx_assert.svh"

module abx_sampler_gen_sva
  import abx_pkg::*;
  import abx_sampler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    input logic       item_valid_i,
    input logic       item_ready_o,
    input slot_item_t item_i,

    input logic       pair_valid_o,
    input logic       pair_ready_i,
    input pick_pair_t pair_o
);

  typedef struct packed {
    logic [31:0] degree;
    logic without;
  } node_facts_t;

  // nodes in item order, and the picks already seen of the oldest
  node_facts_t nodes_q[$];
  logic [31:0] seen_q[$];
  logic pop;
  logic range_fault;
  logic repeat_fault;
  logic order_fault;

  assign pop = pair_valid_o && pair_ready_i;

  always_comb begin
    node_facts_t node;
    range_fault  = 1'b0;
    repeat_fault = 1'b0;
    order_fault  = pop && nodes_q.size() == 0;
    node = nodes_q.size() != 0 ? nodes_q[0] : '0;
    if (pop && pair_o.kind == ITEM_NODE) begin
      for (int l = 0; l < 2; l++) begin
        if (l < int'(pair_o.count)) begin
          if (pair_o.offset[l] >= node.degree) begin
            range_fault = 1'b1;
          end
          if (node.without) begin
            foreach (seen_q[k]) begin
              if (seen_q[k] == pair_o.offset[l]) begin
                repeat_fault = 1'b1;
              end
            end
          end
        end
      end
      if (node.without && pair_o.count == 2'd2 && pair_o.offset[0] == pair_o.offset[1]) begin
        repeat_fault = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nodes_q.delete();
      seen_q.delete();
    end else begin
      if (pop && pair_o.kind == ITEM_NODE) begin
        for (int l = 0; l < 2; l++) begin
          if (l < int'(pair_o.count)) begin
            seen_q.push_back(pair_o.offset[l]);
          end
        end
      end
      if (pop && pair_o.last && nodes_q.size() != 0) begin
        void'(nodes_q.pop_front());
        seen_q.delete();
      end
      if (item_valid_i && item_ready_o) begin
        nodes_q.push_back('{degree: item_i.graph_degree, without: !job_ctx_i[item_i.tag].replace});
      end
    end
  end

  // every pick lies below its node's degree, and without replacement no
  // two picks of a node are equal
  `ABX_ASSERT_NEVER(PickInRange, range_fault)
  `ABX_ASSERT_NEVER(PickDistinct, repeat_fault)
  `ABX_ASSERT_NEVER(PickOfNoItem, order_fault)

endmodule

bind abx_sampler_gen abx_sampler_gen_sva u_gen_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_ctx_i   (job_ctx_i),
    .item_valid_i(item_valid_i),
    .item_ready_o(item_ready_o),
    .item_i      (item_i),
    .pair_valid_o(pair_valid_o),
    .pair_ready_i(pair_ready_i),
    .pair_o      (pair_o)
);
