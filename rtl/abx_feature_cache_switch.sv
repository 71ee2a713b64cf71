`include "abx_assert.svh"

module abx_feature_cache_switch
  import abx_pkg::*;
#(
    parameter  int unsigned Sources = 16,
    localparam int unsigned Banks   = 8,
    localparam int unsigned BankW   = 3,
    localparam int unsigned SourceW = $clog2(Sources),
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

  logic [Banks-1:0] push_ready;
  logic [Banks-1:0] push_valid;
  rob_write_t [Banks-1:0] push_data;
  logic [Banks-1:0][Sources-1:0] grant;
  logic [Banks-1:0][SourceW-1:0] rr_q;
  logic [Banks-1:0][1:0] count;

  // one source per reorder bank and cycle, rotating
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic found;
      found = 1'b0;
      grant[b] = '0;
      push_data[b] = src_i[0];
      for (int k = 0; k < Sources; k++) begin
        logic [SourceW-1:0] s;
        s = SourceW'(rr_q[b] + SourceW'(k));
        if (!found && src_valid_i[s] && src_i[s].entry[BankW-1:0] == BankW'(b)) begin
          found = 1'b1;
          grant[b][s] = push_ready[b];
          push_data[b] = src_i[s];
        end
      end
      push_valid[b] = found && push_ready[b];
    end
  end

  always_comb begin
    src_ready_o = '0;
    for (int b = 0; b < Banks; b++) begin
      src_ready_o = src_ready_o | grant[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int s = 0; s < Sources; s++) begin
          if (grant[b][s]) begin
            rr_q[b] <= SourceW'(s + 1);
          end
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

endmodule
