`include "abx_assert.svh"

module tb_abx_index_streamer
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0][AddrW-1:0] col_base_i,
    input logic [NumJobs-1:0][AddrW-1:0] weight_base_i,
    input logic [NumJobs-1:0] weighted_i,
    input logic [NumJobs-1:0] job_abort_i,

    input  logic        so_valid_i,
    output logic        so_ready_o,
    input  logic [ 1:0] so_tag_i,
    input  logic [31:0] so_edge_first_i,
    input  logic [31:0] so_edge_end_i,

    input  logic        item_valid_i,
    output logic        item_ready_o,
    input  logic [ 1:0] item_kind_i,
    input  logic [ 1:0] item_tag_i,
    input  logic [ 6:0] item_slot_i,
    input  logic [31:0] item_edge_base_i,
    input  logic [31:0] item_seg_edges_i,
    input  logic [31:0] item_seg_pos_i,
    input  logic [ 7:0] item_err_i,

    output logic                 ix_req_valid_o,
    input  logic                 ix_req_ready_i,
    output logic [    AddrW-1:0] ix_req_addr_o,
    output logic [DescDestW-1:0] ix_req_dest_o,
    output logic                 wt_req_valid_o,
    input  logic                 wt_req_ready_i,
    output logic [    AddrW-1:0] wt_req_addr_o,
    output logic [DescDestW-1:0] wt_req_dest_o,
    input  logic                 ix_rsp_valid_i,
    input  logic                 wt_rsp_valid_i,
    input  logic [DescDestW-1:0] rsp_dest_i,
    input  logic                 rsp_beat_i,
    input  logic [DescDataW-1:0] rsp_data_i,
    input  logic                 rsp_err_i,

    output logic         edge_valid_o,
    input  logic         edge_ready_i,
    output logic [  1:0] edge_kind_o,
    output logic [  1:0] edge_tag_o,
    output logic [  6:0] edge_slot_o,
    output logic [ 31:0] edge_pos_o,
    output logic [  6:0] edge_next_slot_o,
    output logic [ 31:0] edge_next_pos_o,
    output logic [  2:0] edge_split_o,
    output logic [ 31:0] edge_num_o,
    output logic [127:0] edge_lane_edge_o,
    output logic [  2:0] edge_count_o,
    output logic [127:0] edge_index_o,
    output logic [127:0] edge_weight_o,
    output logic         edge_first_o,
    output logic         edge_last_o,
    output logic [  7:0] edge_err_o,

    output logic [1:0] ev_n_o,
    output logic [1:0] ev_p_o,
    output logic [1:0] ev_a_o,
    output logic [1:0] ev_alpha_o,
    output logic [1:0] ev_b_o,
    output logic [1:0] ev_beta_o,
    output logic [1:0] ev_d_o,
    output logic [1:0] ev_delta_o,
    output logic [1:0] ev_md_o,
    output logic [1:0] ev_mf_o,
    output logic [1:0] ev_mp_o,
    output logic [1:0] ev_m_o,
    output logic       ev_stall_o,
    output logic       ev_other_o
);

  job_ctx_t [NumJobs-1:0] job_ctx;
  stream_open_t so;
  slot_item_t item;
  desc_req_t ix_req;
  desc_req_t wt_req;
  desc_rsp_t rsp;
  edge_beat_t edge_beat;
  events_t events;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      job_ctx[j] = '0;
      job_ctx[j].col_base = col_base_i[j];
      job_ctx[j].weight_base = weight_base_i[j];
      job_ctx[j].op = weighted_i[j] ? OP_WSUM : OP_SUM;
    end
  end

  assign so.tag = so_tag_i;
  assign so.edge_first = so_edge_first_i;
  assign so.edge_end = so_edge_end_i;
  assign so.weighted = weighted_i[so_tag_i];

  always_comb begin
    item = '0;
    item.kind = item_kind_e'(item_kind_i);
    item.tag = item_tag_i;
    item.slot = item_slot_i;
    item.edge_base = item_edge_base_i;
    item.seg_edges = item_seg_edges_i;
    item.seg_pos = item_seg_pos_i;
    item.err = err_e'(item_err_i);
  end

  assign rsp.dest = rsp_dest_i;
  assign rsp.beat = rsp_beat_i;
  assign rsp.data = rsp_data_i;
  assign rsp.err  = rsp_err_i;

  abx_index_streamer u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_ctx_i     (job_ctx),
      .job_abort_i   (job_abort_i),
      .so_valid_i    (so_valid_i),
      .so_ready_o    (so_ready_o),
      .so_i          (so),
      .item_valid_i  (item_valid_i),
      .item_ready_o  (item_ready_o),
      .item_i        (item),
      .ix_req_valid_o(ix_req_valid_o),
      .ix_req_ready_i(ix_req_ready_i),
      .ix_req_o      (ix_req),
      .ix_rsp_valid_i(ix_rsp_valid_i),
      .wt_req_valid_o(wt_req_valid_o),
      .wt_req_ready_i(wt_req_ready_i),
      .wt_req_o      (wt_req),
      .wt_rsp_valid_i(wt_rsp_valid_i),
      .rsp_i         (rsp),
      .edge_valid_o  (edge_valid_o),
      .edge_ready_i  (edge_ready_i),
      .edge_o        (edge_beat),
      .events_o      (events)
  );

  assign ix_req_addr_o = ix_req.addr;
  assign ix_req_dest_o = ix_req.dest;
  assign wt_req_addr_o = wt_req.addr;
  assign wt_req_dest_o = wt_req.dest;

  assign edge_kind_o = edge_beat.kind;
  assign edge_tag_o = edge_beat.tag;
  assign edge_slot_o = edge_beat.slot;
  assign edge_pos_o = edge_beat.pos;
  assign edge_next_slot_o = edge_beat.next_slot;
  assign edge_next_pos_o = edge_beat.next_pos;
  assign edge_split_o = edge_beat.split;
  assign edge_num_o = edge_beat.edge_num;
  assign edge_lane_edge_o = edge_beat.lane_edge;
  assign edge_count_o = edge_beat.count;
  assign edge_index_o = edge_beat.index;
  assign edge_weight_o = edge_beat.weight;
  assign edge_first_o = edge_beat.first;
  assign edge_last_o = edge_beat.last;
  assign edge_err_o = edge_beat.err;

  assign ev_n_o = events.pf_n;
  assign ev_p_o = events.pf_p;
  assign ev_a_o = events.pf_a;
  assign ev_alpha_o = events.pf_alpha;
  assign ev_b_o = events.pf_b;
  assign ev_beta_o = events.pf_beta;
  assign ev_d_o = events.pf_d;
  assign ev_delta_o = events.pf_delta;
  assign ev_md_o = events.pf_md;
  assign ev_mf_o = events.pf_mf;
  assign ev_mp_o = events.pf_mp;
  assign ev_m_o = events.pf_m;
  assign ev_stall_o = events.index_stall;
  assign ev_other_o = |{events.edges, events.rows, events.tree_busy, events.feat_beat0,
                        events.feat_beat1, events.cache_lookup, events.cache_hit,
                        events.cache_miss, events.cache_merge, events.cache_bypass};

endmodule
