`include "abx_assert.svh"

module abx_feature_cache_bank_sva
  import abx_pkg::*;
#(
    parameter int unsigned Mshrs = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [CacheLanes-1:0] push_i,
    input line_req_t [CacheLanes-1:0] push_req_i,

    input logic      rd_valid_o,
    input feat_req_t rd_req_o,
    input logic      rd_ready_i,

    input logic  [1:0]      ret_valid_i,
    input logic  [1:0][2:0] ret_mshr_i,
    input line_t [1:0]      ret_data_i,
    input logic  [1:0]      ret_err_i,

    input logic       hit_valid_o,
    input rob_write_t hit_o,
    input logic       hit_ready_i,
    input logic       deliver_valid_o,
    input rob_write_t deliver_o,
    input logic       deliver_ready_i,

    input logic clear_i,
    input logic idle_o
);

  localparam int unsigned OffsetW = $clog2(LineBytes);
  localparam int unsigned Entries = 1 << RobIdxW;

  typedef logic [AddrW-OffsetW-1:0] line_addr_t;

  // requests waiting for their answer, with their lines
  logic [Entries-1:0] pending_q;
  line_addr_t entry_line_q[Entries];

  // lines of the fill reads in flight, and what memory last returned for a
  // line: any return, and the last one without an error since the last clear
  line_addr_t mshr_line_q[Mshrs];
  logic [Mshrs-1:0] fill_out_q;
  line_t last_data_q[line_addr_t];
  logic last_err_q[line_addr_t];
  line_t filled_q[line_addr_t];

  logic hit_fire;
  logic deliver_fire;
  logic bypass_fire;
  logic push_fault;
  logic answer_fault;
  logic hit_fault;
  logic deliver_fault;

  assign hit_fire = hit_valid_o && hit_ready_i;
  assign deliver_fire = deliver_valid_o && deliver_ready_i;
  assign bypass_fire = rd_valid_o && rd_ready_i && !rd_req_o.dest[FeatDestW-1];

  always_comb begin
    rob_idx_t   bypass_entry;
    line_addr_t hit_line;
    line_addr_t deliver_line;

    bypass_entry = rob_idx_t'(rd_req_o.dest);
    hit_line = entry_line_q[hit_o.entry];
    deliver_line = entry_line_q[deliver_o.entry];

    push_fault = 1'b0;
    for (int k = 0; k < CacheLanes; k++) begin
      if (push_i[k] && pending_q[push_req_i[k].entry]) begin
        push_fault = 1'b1;
      end
      for (int j = 0; j < k; j++) begin
        if (push_i[k] && push_i[j] && push_req_i[k].entry == push_req_i[j].entry) begin
          push_fault = 1'b1;
        end
      end
    end

    answer_fault = hit_fire && !pending_q[hit_o.entry]
        || deliver_fire && !pending_q[deliver_o.entry]
        || bypass_fire && (!pending_q[bypass_entry]
        || rd_req_o.addr[AddrW-1:OffsetW] != entry_line_q[bypass_entry])
        || hit_fire && deliver_fire && hit_o.entry == deliver_o.entry
        || hit_fire && bypass_fire && hit_o.entry == bypass_entry
        || deliver_fire && bypass_fire && deliver_o.entry == bypass_entry;

    hit_fault = hit_fire &&
        (hit_o.err || !filled_q.exists(hit_line) || hit_o.data != filled_q[hit_line]);

    deliver_fault = deliver_fire &&
        (!last_err_q.exists(deliver_line) || deliver_o.err != last_err_q[deliver_line] ||
         !deliver_o.err && deliver_o.data != last_data_q[deliver_line]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      fill_out_q <= '0;
      filled_q.delete();
      last_data_q.delete();
      last_err_q.delete();
    end else begin
      if (hit_fire) begin
        pending_q[hit_o.entry] <= 1'b0;
      end
      if (deliver_fire) begin
        pending_q[deliver_o.entry] <= 1'b0;
      end
      if (bypass_fire) begin
        pending_q[rob_idx_t'(rd_req_o.dest)] <= 1'b0;
      end
      for (int k = 0; k < CacheLanes; k++) begin
        if (push_i[k]) begin
          pending_q[push_req_i[k].entry] <= 1'b1;
          entry_line_q[push_req_i[k].entry] <= push_req_i[k].addr[AddrW-1:OffsetW];
        end
      end

      for (int p = 0; p < 2; p++) begin
        if (ret_valid_i[p]) begin
          fill_out_q[ret_mshr_i[p]] <= 1'b0;
        end
      end
      if (rd_valid_o && rd_ready_i && rd_req_o.dest[FeatDestW-1]) begin
        mshr_line_q[rd_req_o.dest[2:0]] <= rd_req_o.addr[AddrW-1:OffsetW];
        fill_out_q[rd_req_o.dest[2:0]]  <= 1'b1;
      end

      // the line tables are dynamic, so they take blocking writes
      if (clear_i) begin
        filled_q.delete();
      end
      // verilator lint_off BLKSEQ
      for (int p = 0; p < 2; p++) begin
        if (ret_valid_i[p]) begin
          last_data_q[mshr_line_q[ret_mshr_i[p]]] = ret_data_i[p];
          last_err_q[mshr_line_q[ret_mshr_i[p]]]  = ret_err_i[p];
          if (!ret_err_i[p]) begin
            filled_q[mshr_line_q[ret_mshr_i[p]]] = ret_data_i[p];
          end
        end
      end
      // verilator lint_on BLKSEQ
    end
  end

  // every request is answered once, by a hit, a fill target or a read of its
  // own, and nothing waits once the bank is idle
  `ABX_ASSERT_NEVER(PushPending, push_fault)
  `ABX_ASSERT_NEVER(AnswerOnce, answer_fault)
  `ABX_ASSERT_IMPLIES(IdleNothingPending, idle_o, pending_q == '0 && fill_out_q == '0)

  // a hit carries its line as last filled without error since the last
  // clear, and a target carries its own fill, error included
  `ABX_ASSERT_NEVER(HitFilledLine, hit_fault)
  `ABX_ASSERT_NEVER(TargetOwnFill, deliver_fault)

endmodule

bind abx_feature_cache_bank abx_feature_cache_bank_sva u_bank_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push_i),
    .push_req_i     (push_req_i),
    .rd_valid_o     (rd_valid_o),
    .rd_req_o       (rd_req_o),
    .rd_ready_i     (rd_ready_i),
    .ret_valid_i    (ret_own),
    .ret_mshr_i     (ret_mshr_i),
    .ret_data_i     (ret_data_i),
    .ret_err_i      (ret_err_i),
    .hit_valid_o    (hit_valid_o),
    .hit_o          (hit_o),
    .hit_ready_i    (hit_ready_i),
    .deliver_valid_o(deliver_valid_o),
    .deliver_o      (deliver_o),
    .deliver_ready_i(deliver_ready_i),
    .clear_i        (clear_i),
    .idle_o         (idle_o)
);
