`include "abx_assert.svh"

module abx_csr_walker_items
  import abx_pkg::*;
#(
    parameter int unsigned DestSlots = DefDestSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    // jobs in start order
    input  logic     start_valid_i,
    output logic     start_ready_o,
    input  job_tag_t start_tag_i,
    input  logic     start_sampled_i,

    // slot pool
    input  logic  [RetireWidth-1:0] slot_free_valid_i,
    input  slot_t [RetireWidth-1:0] slot_free_i,
    input  logic                    slot_take_i,
    output logic                    slot_any_o,
    output slot_t                   slot_next_o,

    // items from the walk
    input  logic             item_valid_i,
    input  slot_item_t       item_i,
    input  logic             item_sampled_i,
    input  logic             item_replace_i,
    input  logic       [6:0] item_fanout_i,
    output logic             main_room_o,
    output logic             smp_room_o,

    output logic       item_valid_o,
    input  logic       item_ready_i,
    output slot_item_t item_o,

    output logic       smp_item_valid_o,
    input  logic       smp_item_ready_i,
    output slot_item_t smp_item_o,

    output logic     src_valid_o,
    input  logic     src_ready_i,
    output job_src_t src_o,

    output logic       slot_info_valid_o,
    output slot_t      slot_info_slot_o,
    output slot_info_t slot_info_o
);

  localparam int unsigned ItemDepth = 4;
  localparam int unsigned ItemCountW = $clog2(ItemDepth + 1);

  // slot ring, retired in order
  localparam int unsigned SlotIdxW = $clog2(DestSlots);
  localparam int unsigned SlotCountW = $clog2(DestSlots + 1);

  logic [  SlotIdxW-1:0] slot_tail_q;
  logic [  SlotIdxW-1:0] slot_head_q;
  logic [SlotCountW-1:0] slot_used_q;
  logic [SlotCountW-1:0] slot_freed;

  assign slot_any_o  = (slot_used_q != SlotCountW'(DestSlots));
  assign slot_next_o = slot_t'(slot_tail_q);

  always_comb begin
    slot_freed = '0;
    for (int r = 0; r < RetireWidth; r++) begin
      slot_freed = slot_freed + SlotCountW'(slot_free_valid_i[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_tail_q <= '0;
      slot_head_q <= '0;
      slot_used_q <= '0;
    end else begin
      if (slot_take_i) begin
        slot_tail_q <= slot_tail_q + SlotIdxW'(1);
      end
      slot_head_q <= slot_head_q + SlotIdxW'(slot_freed);
      slot_used_q <= slot_used_q + SlotCountW'(slot_take_i) - slot_freed;
    end
  end

  // in-order free check
  logic [RetireWidth-1:0] free_out_of_order;
  always_comb begin
    logic [SlotIdxW-1:0] expect_slot;
    expect_slot = slot_head_q;
    free_out_of_order = '0;
    for (int r = 0; r < RetireWidth; r++) begin
      if (slot_free_valid_i[r]) begin
        free_out_of_order[r] = (slot_free_i[r] != slot_t'(expect_slot));
        expect_slot = expect_slot + SlotIdxW'(1);
      end
    end
  end

  // item stage
  logic stage_slot_q;
  slot_item_t stage_item_q;
  logic stage_sampled_q;
  logic stage_replace_q;
  logic [6:0] stage_fanout_q;
  logic stage_main_q;
  logic stage_smp_q;
  logic item_end;

  assign item_end = item_i.kind == ITEM_JOB_END;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_slot_q <= 1'b0;
      stage_main_q <= 1'b0;
      stage_smp_q  <= 1'b0;
    end else begin
      stage_slot_q <= slot_take_i;
      stage_main_q <= item_valid_i && (!item_sampled_i || item_end);
      stage_smp_q  <= item_valid_i && (item_sampled_i || item_end);
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i) begin
      stage_item_q <= item_i;
      stage_sampled_q <= item_sampled_i;
      stage_replace_q <= item_replace_i;
      stage_fanout_q <= item_fanout_i;
    end
  end

  // d' = 0 for d = 0, the fanout with replacement, else min(d, fanout)
  logic [31:0] stage_fanout;
  logic [31:0] stage_capped;
  logic [31:0] stage_picks;
  slot_item_t stage_out;

  assign stage_fanout = 32'(stage_fanout_q);
  assign stage_capped = (stage_item_q.degree < stage_fanout) ? stage_item_q.degree : stage_fanout;

  always_comb begin
    if (stage_item_q.degree == '0) begin
      stage_picks = '0;
    end else if (stage_replace_q) begin
      stage_picks = stage_fanout;
    end else begin
      stage_picks = stage_capped;
    end
  end

  always_comb begin
    stage_out = stage_item_q;
    stage_out.graph_degree = stage_item_q.degree;
    if (stage_sampled_q && stage_item_q.kind == ITEM_NODE) begin
      stage_out.degree = stage_picks;
      stage_out.seg_edges = stage_picks;
    end
  end

  // one queue per destination, a job end in both. three entries would hold full
  // rate, but a fourth is kept because the count check is constant at a depth of three.
  logic [ItemCountW-1:0] main_count;
  logic [ItemCountW-1:0] smp_count;
  logic main_push_ready;
  logic smp_push_ready;

  assign main_room_o = 32'(main_count) + 32'(stage_main_q) < ItemDepth;
  assign smp_room_o  = 32'(smp_count) + 32'(stage_smp_q) < ItemDepth;

  abx_fifo #(
      .Width($bits(slot_item_t)),
      .Depth(ItemDepth)
  ) u_items (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stage_main_q),
      .push_ready_o(main_push_ready),
      .push_data_i (stage_out),
      .pop_valid_o (item_valid_o),
      .pop_ready_i (item_ready_i),
      .pop_data_o  (item_o),
      .count_o     (main_count)
  );

  abx_fifo #(
      .Width($bits(slot_item_t)),
      .Depth(ItemDepth)
  ) u_smp_items (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stage_smp_q),
      .push_ready_o(smp_push_ready),
      .push_data_i (stage_out),
      .pop_valid_o (smp_item_valid_o),
      .pop_ready_i (smp_item_ready_i),
      .pop_data_o  (smp_item_o),
      .count_o     (smp_count)
  );

  // slot table write
  slot_info_t info_d;

  always_comb begin
    info_d = '0;
    info_d.kind = stage_out.kind;
    info_d.tag = stage_out.tag;
    info_d.node = stage_out.node;
    info_d.degree = stage_out.degree;
    info_d.zero_run = stage_out.zero_run;
    info_d.seg_first = stage_out.seg_first;
    info_d.seg_last = stage_out.seg_last;
    info_d.err = stage_out.err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_info_valid_o <= 1'b0;
    end else begin
      slot_info_valid_o <= stage_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_slot_q) begin
      slot_info_slot_o <= stage_out.slot;
      slot_info_o <= info_d;
    end
  end

  // job end order check
  logic [3:0] main_ends_q;
  logic [3:0] smp_ends_q;
  logic main_end_take;
  logic smp_end_take;

  assign main_end_take = item_valid_o && item_ready_i && item_o.kind == ITEM_JOB_END;
  assign smp_end_take  = smp_item_valid_o && smp_item_ready_i && smp_item_o.kind == ITEM_JOB_END;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_ends_q <= '0;
      smp_ends_q  <= '0;
    end else begin
      main_ends_q <= main_ends_q + 4'(main_end_take);
      smp_ends_q  <= smp_ends_q + 4'(smp_end_take);
    end
  end

  // gather issue job sources
  job_src_t src_push;
  logic [$clog2(NumJobs+1)-1:0] unused_src_count;

  assign src_push.tag = start_tag_i;
  assign src_push.sampled = start_sampled_i;

  abx_fifo #(
      .Width($bits(job_src_t)),
      .Depth(NumJobs)
  ) u_sources (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(start_valid_i),
      .push_ready_o(start_ready_o),
      .push_data_i (src_push),
      .pop_valid_o (src_valid_o),
      .pop_ready_i (src_ready_i),
      .pop_data_o  (src_o),
      .count_o     (unused_src_count)
  );

  // checks
  `ABX_ASSERT_NEVER(TakeWithoutSlot, slot_take_i && !slot_any_o)
  `ABX_ASSERT_NEVER(TakeWithoutItem, slot_take_i && !item_valid_i)
  `ABX_ASSERT_NEVER(FreeMoreThanUsed, slot_freed > slot_used_q)
  `ABX_ASSERT_NEVER(FreeOutOfOrderSlot, |free_out_of_order)
  `ABX_ASSERT_HANDSHAKE(ItemStable, item_valid_o, item_ready_i, item_o)
  `ABX_ASSERT_HANDSHAKE(SmpItemStable, smp_item_valid_o, smp_item_ready_i, smp_item_o)
  `ABX_ASSERT_HANDSHAKE(SrcStable, src_valid_o, src_ready_i, src_o)
  `ABX_ASSERT_IMPLIES(ItemSlotInRange, item_valid_o, 32'(item_o.slot) < DestSlots)
  `ABX_ASSERT_IMPLIES(SmpItemSlotInRange, smp_item_valid_o, 32'(smp_item_o.slot) < DestSlots)
  `ABX_ASSERT_NEVER(MainItemLost, stage_main_q && !main_push_ready)
  `ABX_ASSERT_NEVER(SmpItemLost, stage_smp_q && !smp_push_ready)
  `ABX_ASSERT_NEVER(SourceLost, start_valid_i && !start_ready_o)
  `ABX_ASSERT_IMPLIES(
      MainItemsUnsampled, item_valid_o && item_o.kind != ITEM_JOB_END,
      !job_ctx_i[item_o.tag].sampled || job_ctx_i[item_o.tag].invalid || job_ctx_i[item_o.tag].fetch_error)
  `ABX_ASSERT_IMPLIES(
      SmpItemsSampled, smp_item_valid_o && smp_item_o.kind != ITEM_JOB_END,
      job_ctx_i[smp_item_o.tag].sampled && !job_ctx_i[smp_item_o.tag].invalid && !job_ctx_i[smp_item_o.tag].fetch_error)
  `ABX_ASSERT_IMPLIES(
      SampledNodeWhole, smp_item_valid_o && smp_item_o.kind == ITEM_NODE,
      smp_item_o.seg_first && smp_item_o.seg_last && smp_item_o.seg_pos == '0 && smp_item_o.seg_edges == smp_item_o.degree && smp_item_o.degree != '0 && smp_item_o.degree <= 32'(job_ctx_i[smp_item_o.tag].fanout) && (job_ctx_i[smp_item_o.tag].replace || smp_item_o.degree <= smp_item_o.graph_degree))
  `ABX_ASSERT_IMPLIES(MainGraphDegree, item_valid_o, item_o.graph_degree == item_o.degree)
  `ABX_ASSERT_IMPLIES(
      EndsInOneOrder,
      item_valid_o && smp_item_valid_o && item_o.kind == ITEM_JOB_END && smp_item_o.kind == ITEM_JOB_END && main_ends_q == smp_ends_q,
      item_o.tag == smp_item_o.tag)
  `ABX_ASSERT_NEVER(
      EndsApart,
      4'(main_ends_q - smp_ends_q) > 4'(ItemDepth) && 4'(smp_ends_q - main_ends_q) > 4'(ItemDepth))

endmodule
