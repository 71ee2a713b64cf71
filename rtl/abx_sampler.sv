`include "abx_assert.svh"

module abx_sampler
  import abx_pkg::*;
  import abx_sampler_pkg::*;
#(
    parameter int unsigned Lines        = StoreLines,
    parameter int unsigned QueueEntries = QueueDepth,
    parameter int unsigned MissEntries  = MissDepth
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  job_ctx_t   [NumJobs-1:0] job_ctx_i,
    input  logic       [NumJobs-1:0] job_abort_i,
    input  logic                     item_valid_i,
    output logic                     item_ready_o,
    input  slot_item_t               item_i,
    output logic                     pk_req_valid_o,
    input  logic                     pk_req_ready_i,
    output desc_req_t                pk_req_o,
    input  logic                     pk_rsp_valid_i,
    input  desc_rsp_t                rsp_i,
    output logic                     edge_valid_o,
    input  logic                     edge_ready_i,
    output edge_beat_t               edge_o,
    output events_t                  events_o
);

  // a tag keeps its abort until it is freed, so acting on it a cycle late
  // changes no outcome
  logic [NumJobs-1:0] job_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_abort_q <= '0;
    end else begin
      job_abort_q <= job_abort_i;
    end
  end

  // pick generator
  logic pair_valid;
  logic pair_ready;
  pick_pair_t pair;
  logic [1:0] picks;
  logic [1:0] replaced;

  abx_sampler_gen u_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_ctx_i   (job_ctx_i),
      .job_abort_i (job_abort_q),
      .item_valid_i(item_valid_i),
      .item_ready_o(item_ready_o),
      .item_i      (item_i),
      .pair_valid_o(pair_valid),
      .pair_ready_i(pair_ready),
      .pair_o      (pair),
      .picks_o     (picks),
      .replaced_o  (replaced)
  );

  // pick lookup and line store
  logic push_valid;
  logic push_ready;
  queue_entry_t push_entry;
  logic [1:0] release_line;
  logic [1:0][StoreIdW-1:0] release_id;
  logic [1:0] read;
  logic [1:0][StoreRowW-1:0] read_row;
  logic [1:0][DescDataW-1:0] read_data;
  logic [Lines-1:0] line_ready;
  logic [Lines-1:0] line_err;
  logic [NumJobs-1:0] job_busy;
  logic [2:0] lookups;
  logic [2:0] hits;
  logic [2:0] misses;
  logic [2:0] merges;

  abx_sampler_lookup #(
      .Lines      (Lines),
      .MissEntries(MissEntries)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_ctx_i     (job_ctx_i),
      .job_abort_i   (job_abort_q),
      .pair_valid_i  (pair_valid),
      .pair_ready_o  (pair_ready),
      .pair_i        (pair),
      .queue_valid_o (push_valid),
      .queue_ready_i (push_ready),
      .queue_o       (push_entry),
      .pk_req_valid_o(pk_req_valid_o),
      .pk_req_ready_i(pk_req_ready_i),
      .pk_req_o      (pk_req_o),
      .pk_rsp_valid_i(pk_rsp_valid_i),
      .rsp_i         (rsp_i),
      .release_i     (release_line),
      .release_line_i(release_id),
      .read_i        (read),
      .read_row_i    (read_row),
      .read_data_o   (read_data),
      .line_ready_o  (line_ready),
      .line_err_o    (line_err),
      .job_busy_o    (job_busy),
      .lookups_o     (lookups),
      .hits_o        (hits),
      .misses_o      (misses),
      .merges_o      (merges)
  );

  // in-order pick queue
  logic head_valid;
  logic head_ready;
  queue_entry_t head_entry;
  logic [$clog2(QueueEntries + 1)-1:0] unused_queue_count;

  abx_fifo #(
      .Width    ($bits(queue_entry_t)),
      .Depth    (QueueEntries),
      .FixedHead(1'b1)
  ) u_pick_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_ready),
      .pop_data_o  (head_entry),
      .count_o     (unused_queue_count)
  );

  // beat former
  abx_sampler_beat #(
      .Lines(Lines)
  ) u_beat (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_abort_i   (job_abort_q),
      .queue_valid_i (head_valid),
      .queue_ready_o (head_ready),
      .queue_i       (head_entry),
      .line_ready_i  (line_ready),
      .line_err_i    (line_err),
      .job_busy_i    (job_busy),
      .release_o     (release_line),
      .release_line_o(release_id),
      .read_o        (read),
      .read_row_o    (read_row),
      .read_data_i   (read_data),
      .edge_valid_o  (edge_valid_o),
      .edge_ready_i  (edge_ready_i),
      .edge_o        (edge_o)
  );

  // events
  always_comb begin
    events_o = '0;
    events_o.pick = picks;
    events_o.pick_replace = replaced;
    events_o.pick_lookup = lookups;
    events_o.pick_hit = hits;
    events_o.pick_miss = misses;
    events_o.pick_merge = merges;
  end

  // checks
  logic [3:0] classified;
  logic [$bits(slot_t)+4*32+$bits(err_e)-1:0] node_fields;

  assign node_fields = {
    item_i.slot, item_i.node, item_i.degree, item_i.graph_degree, item_i.edge_base, item_i.err
  };

  assign classified = 4'(events_o.pick_hit) + 4'(events_o.pick_miss) + 4'(events_o.pick_merge);

  `ABX_ASSERT_KNOWN(ItemValidKnown, item_valid_i)
  `ABX_ASSERT_IMPLIES(ItemKindKnown, item_valid_i, !$isunknown({item_i.kind, item_i.tag}))
  `ABX_ASSERT_IMPLIES(NodeKnown, item_valid_i && item_i.kind == ITEM_NODE, !$isunknown(node_fields))
  `ABX_ASSERT_HANDSHAKE(RequestStable, pk_req_valid_o, pk_req_ready_i, pk_req_o)
  `ABX_ASSERT_HANDSHAKE(EdgeStable, edge_valid_o, edge_ready_i, edge_o)
  `ABX_ASSERT(LookupsClassified, classified == 4'(events_o.pick_lookup))

endmodule
