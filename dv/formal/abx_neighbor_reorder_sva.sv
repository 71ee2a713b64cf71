`include "abx_assert.svh"

module abx_neighbor_reorder_sva
  import abx_pkg::*;
#(
    parameter int unsigned RobEntries = 1024,
    parameter int unsigned FeatPorts  = DefFeatPorts,
    parameter int unsigned RetireBase = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [EdgesPerBeat-1:0] alloc_valid_i,
    input rob_meta_t [EdgesPerBeat-1:0] alloc_meta_i,
    input logic      [             3:0] retired_count_o,

    input logic       [           1:0] port_wr_valid_i,
    input rob_write_t [           1:0] port_wr_i,
    input logic       [CacheBanks-1:0] cache_wr_valid_i,
    input logic       [CacheBanks-1:0] cache_wr_ready_o,
    input rob_write_t [CacheBanks-1:0] cache_wr_i,

    input logic       slot_info_valid_i,
    input slot_t      slot_info_slot_i,
    input slot_info_t slot_info_i,

    input logic  [RetireWidth-1:0] slot_free_valid_o,
    input slot_t [RetireWidth-1:0] slot_free_o,

    input logic    [RetireWidth-1:0] retire_valid_o,
    input logic                      retire_ready_i,
    input retire_t [RetireWidth-1:0] retire_o
);

  localparam int unsigned IdxW = $clog2(RobEntries);

  typedef logic [IdxW-1:0] idx_t;

  // entry and slot shadows
  logic [RobEntries-1:0] busy_q;
  logic [RobEntries-1:0] ready_q;
  rob_meta_t entry_meta_q[RobEntries];
  line_t entry_data_q[RobEntries];
  logic [RobEntries-1:0] entry_err_q;
  slot_info_t slot_info_q[MaxDestSlots];

  // released entries in release order until they pop, because a released
  // entry can be allocated again while it still waits in the output buffer
  typedef struct packed {
    rob_meta_t meta;
    line_t data;
    logic err;
  } facts_t;

  facts_t released_q[$];

  idx_t   tail_q;
  idx_t   rel_q;
  logic   pop;

  assign pop = retire_valid_o[0] && retire_ready_i;

  // eligible entries form a run from the oldest unreleased one, each
  // stamped with the ready cycles seen before it joined and its distance
  idx_t eligible_end_q;
  logic [IdxW:0] eligible_count_q;
  logic [63:0] ready_cycles_q;
  logic [63:0] stamp_q[RobEntries];
  idx_t distance_q[RobEntries];

  // lanes checked at the pop
  logic [RetireWidth-1:0] facts_fault;
  logic [RetireWidth-1:0] free_expect;
  logic [RetireWidth-1:0] free_expect_q;
  slot_t [RetireWidth-1:0] free_slot;
  slot_t [RetireWidth-1:0] free_slot_q;
  logic [RetireWidth-1:0] free_fault;
  logic [RetireWidth-1:0] late_fault;

  // port writes land in the reorder a cycle after the port
  logic [1:0] land_valid_q;
  idx_t [1:0] land_entry_q;

  always_comb begin
    for (int i = 0; i < RetireWidth; i++) begin
      facts_t facts;
      facts = (i < released_q.size()) ? released_q[i] : '0;
      facts_fault[i] = pop && retire_valid_o[i] && (i >= released_q.size()
          || retire_o[i].meta != facts.meta
          || retire_o[i].info != slot_info_q[retire_o[i].meta.slot]
          || retire_o[i].meta.kind != ENT_MARKER
          && (retire_o[i].data != facts.data || retire_o[i].data_err != facts.err));
      free_expect[i] = pop && retire_valid_o[i] && facts.meta.slot_last;
      free_slot[i] = facts.meta.slot;
      free_fault[i] = slot_free_valid_o[i] != free_expect_q[i]
          || slot_free_valid_o[i] && slot_free_o[i] != free_slot_q[i];
    end
    for (int k = 0; k < RetireWidth; k++) begin
      idx_t e;
      e = rel_q + idx_t'(k);
      late_fault[k] = k < int'(retired_count_o)
          && ready_cycles_q - stamp_q[e] > 64'(RetireBase) + 64'(distance_q[e] / 2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      ready_q <= '0;
      tail_q  <= '0;
      rel_q   <= '0;
      released_q.delete();
      eligible_end_q   <= '0;
      eligible_count_q <= '0;
      ready_cycles_q   <= '0;
      free_expect_q    <= '0;
      land_valid_q     <= '0;
    end else begin
      logic [IdxW:0] count;
      idx_t e;

      // eligibility of this cycle, before its updates
      count = eligible_count_q - (IdxW + 1)'(retired_count_o);
      e = eligible_end_q;
      for (int k = 0; k < RobEntries; k++) begin
        if (busy_q[e] && ready_q[e] && 32'(eligible_count_q) + k < RobEntries) begin
          stamp_q[e] <= ready_cycles_q;
          distance_q[e] <= e - rel_q;
          e = e + 1'b1;
          count = count + 1'b1;
        end else begin
          break;
        end
      end
      eligible_end_q   <= e;
      eligible_count_q <= count;
      if (retire_ready_i) begin
        ready_cycles_q <= ready_cycles_q + 1'b1;
      end

      // pops before releases, both taken in order
      if (pop) begin
        for (int i = 0; i < RetireWidth; i++) begin
          if (retire_valid_o[i] && released_q.size() != 0) begin
            void'(released_q.pop_front());
          end
        end
      end
      for (int k = 0; k < RetireWidth; k++) begin
        if (k < int'(retired_count_o)) begin
          idx_t entry;
          entry = rel_q + idx_t'(k);
          busy_q[entry]  <= 1'b0;
          ready_q[entry] <= 1'b0;
          released_q.push_back('{meta: entry_meta_q[entry], data: entry_data_q[entry],
                               err: entry_err_q[entry]});
        end
      end
      rel_q <= rel_q + idx_t'(retired_count_o);

      // slot frees expected a cycle after the pop
      free_expect_q <= free_expect;
      free_slot_q   <= free_slot;

      // the second port's writes are ignored in a one-port build
      for (int p = 0; p < 2; p++) begin
        land_valid_q[p] <= port_wr_valid_i[p] && p < FeatPorts;
        land_entry_q[p] <= port_wr_i[p].entry[IdxW-1:0];
        if (land_valid_q[p]) begin
          ready_q[land_entry_q[p]] <= 1'b1;
        end
      end
      for (int p = 0; p < FeatPorts; p++) begin
        if (port_wr_valid_i[p]) begin
          entry_data_q[port_wr_i[p].entry[IdxW-1:0]] <= port_wr_i[p].data;
          entry_err_q[port_wr_i[p].entry[IdxW-1:0]] <= port_wr_i[p].err;
        end
      end
      for (int c = 0; c < CacheBanks; c++) begin
        if (cache_wr_valid_i[c] && cache_wr_ready_o[c]) begin
          ready_q[cache_wr_i[c].entry[IdxW-1:0]] <= 1'b1;
          entry_data_q[cache_wr_i[c].entry[IdxW-1:0]] <= cache_wr_i[c].data;
          entry_err_q[cache_wr_i[c].entry[IdxW-1:0]] <= cache_wr_i[c].err;
        end
      end
      for (int j = 0; j < EdgesPerBeat; j++) begin
        if (alloc_valid_i[j]) begin
          busy_q[tail_q+idx_t'(j)] <= 1'b1;
          ready_q[tail_q+idx_t'(j)] <= alloc_meta_i[j].kind == ENT_MARKER;
          entry_meta_q[tail_q+idx_t'(j)] <= alloc_meta_i[j];
        end
      end
      tail_q <= tail_q + idx_t'($countones(alloc_valid_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_info_valid_i) begin
      slot_info_q[slot_info_slot_i] <= slot_info_i;
    end
  end

  // every popped lane carries its entry's facts, line and slot facts
  `ABX_ASSERT_NEVER(RetireFacts, facts_fault != '0)
  `ABX_ASSERT_NEVER(SlotFreeOnLast, free_fault != '0)

  // an entry leaves within its bound of ready cycles once it and every
  // older entry are ready
  `ABX_ASSERT_NEVER(RetireBound, late_fault != '0)

endmodule

bind abx_neighbor_reorder abx_neighbor_reorder_sva #(
    .RobEntries(RobEntries),
    .FeatPorts (FeatPorts)
) u_reorder_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_valid_i    (alloc_valid_i),
    .alloc_meta_i     (alloc_meta_i),
    .retired_count_o  (retired_count_o),
    .port_wr_valid_i  (port_wr_valid_i),
    .port_wr_i        (port_wr_i),
    .cache_wr_valid_i (cache_wr_valid_i),
    .cache_wr_ready_o (cache_wr_ready_o),
    .cache_wr_i       (cache_wr_i),
    .slot_info_valid_i(slot_info_valid_i),
    .slot_info_slot_i (slot_info_slot_i),
    .slot_info_i      (slot_info_i),
    .slot_free_valid_o(slot_free_valid_o),
    .slot_free_o      (slot_free_o),
    .retire_valid_o   (retire_valid_o),
    .retire_ready_i   (retire_ready_i),
    .retire_o         (retire_o)
);
