`include "abx_assert.svh"

module abx_feature_cache_switch
  import abx_pkg::*;
#(
    parameter  int unsigned Sources = 16,
    localparam int unsigned Banks   = 8,
    localparam int unsigned BankW   = 3,
    localparam int unsigned Depth   = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [Sources-1:0] src_valid_i,
    input  rob_write_t [Sources-1:0] src_i,
    output logic       [Sources-1:0] src_ready_o,

    output logic       [Banks-1:0] rob_wr_valid_o,
    input  logic       [Banks-1:0] rob_wr_ready_i,
    output rob_write_t [Banks-1:0] rob_wr_o,

    output logic idle_o
);

  localparam int unsigned WriteW = $bits(rob_write_t);

  logic [Banks-1:0] push_ready;
  logic [Banks-1:0] push_valid;
  logic [Banks-1:0][WriteW-1:0] push_data;
  logic [Banks-1:0][Sources-1:0] request;
  logic [Banks-1:0][Sources-1:0] pick;
  logic [Banks-1:0][Sources-1:0] grant;
  logic [Banks-1:0][Sources-1:0] after_q;
  logic [Banks-1:0][1:0] count;

  // every bit at or above the lowest set bit
  function automatic logic [Sources-1:0] at_or_above(input logic [Sources-1:0] bits);
    logic [Sources-1:0] seen;
    seen = bits;
    for (int step = 1; step < Sources; step *= 2) begin
      seen = seen | (seen << step);
    end
    return seen;
  endfunction

  function automatic logic [Sources-1:0] lowest(input logic [Sources-1:0] bits);
    return bits & ~(at_or_above(bits) << 1);
  endfunction

  // one source per reorder bank and cycle, rotating. after_q holds the
  // sources that follow the last grant, so the pick is one-hot from flops and
  // the data select is an AND-OR of the sources.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [Sources-1:0] ahead;
      for (int s = 0; s < Sources; s++) begin
        request[b][s] = src_valid_i[s] && src_i[s].entry[BankW-1:0] == BankW'(b);
      end
      ahead = request[b] & after_q[b];
      pick[b] = (ahead != '0) ? lowest(ahead) : lowest(request[b]);
      grant[b] = push_ready[b] ? pick[b] : '0;
      push_valid[b] = (request[b] != '0) && push_ready[b];
      push_data[b] = '0;
      for (int s = 0; s < Sources; s++) begin
        push_data[b] = push_data[b] | ({WriteW{pick[b][s]}} & src_i[s]);
      end
    end
  end

  always_comb begin
    src_ready_o = '0;
    for (int b = 0; b < Banks; b++) begin
      src_ready_o = src_ready_o | grant[b];
    end
  end

  // an empty mask after the last source picks from source 0, as a full one would
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '1;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (push_valid[b]) begin
          after_q[b] <= at_or_above(pick[b]) << 1;
        end
      end
    end
  end

  // reorder bank queues
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    abx_fifo #(
        .Width($bits(rob_write_t)),
        .Depth(Depth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid[b]),
        .push_ready_o(push_ready[b]),
        .push_data_i (push_data[b]),
        .pop_valid_o (rob_wr_valid_o[b]),
        .pop_ready_i (rob_wr_ready_i[b]),
        .pop_data_o  (rob_wr_o[b]),
        .count_o     (count[b])
    );

    `ABX_ASSERT_IMPLIES(EntryInBank, rob_wr_valid_o[b], rob_wr_o[b].entry[BankW-1:0] == BankW'(b))
    `ABX_ASSERT_HANDSHAKE(WriteStable, rob_wr_valid_o[b], rob_wr_ready_i[b], rob_wr_o[b])
    `ABX_ASSERT_NEVER(QueueBound, 32'(count[b]) > Depth)
  end

  assign idle_o = count == '0;

  for (genvar s = 0; s < Sources; s++) begin : g_source_checks
    `ABX_ASSERT_HANDSHAKE(SourceStable, src_valid_i[s], src_ready_o[s], src_i[s])
    `ABX_ASSERT_IMPLIES(GrantValid, src_ready_o[s], src_valid_i[s])
  end
  `ABX_ASSERT_NEVER(TwoGrantsOneSource, $countones(src_ready_o) != $countones(push_valid))
  for (genvar b = 0; b < Banks; b++) begin : g_pick_checks
    `ABX_ASSERT_NEVER(PickNotOneHot, request[b] != '0 && !$onehot(pick[b]))
  end

endmodule
