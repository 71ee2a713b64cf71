module tb_abx_sampler
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0]            ctx_sampled_i,
    input logic [NumJobs-1:0]            ctx_replace_i,
    input logic [NumJobs-1:0][      6:0] ctx_fanout_i,
    input logic [NumJobs-1:0][     63:0] ctx_seed_i,
    input logic [NumJobs-1:0][AddrW-1:0] ctx_col_base_i,
    input logic [NumJobs-1:0][AddrW-1:0] ctx_weight_base_i,
    input logic [NumJobs-1:0][      2:0] ctx_op_i,
    input logic [NumJobs-1:0]            job_abort_i,

    input  logic        item_valid_i,
    output logic        item_ready_o,
    input  logic [ 1:0] item_kind_i,
    input  logic [ 1:0] item_tag_i,
    input  logic [ 6:0] item_slot_i,
    input  logic [31:0] item_node_i,
    input  logic [31:0] item_degree_i,
    input  logic [31:0] item_graph_degree_i,
    input  logic [31:0] item_edge_base_i,
    input  logic [31:0] item_seg_edges_i,
    input  logic [31:0] item_seg_pos_i,
    input  logic [31:0] item_zero_run_i,
    input  logic        item_seg_first_i,
    input  logic        item_seg_last_i,
    input  logic [ 7:0] item_err_i,

    output logic                 pk_req_valid_o,
    input  logic                 pk_req_ready_i,
    output logic [    AddrW-1:0] pk_req_addr_o,
    output logic [DescDestW-1:0] pk_req_dest_o,
    input  logic                 pk_rsp_valid_i,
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
    output logic [ 31:0] edge_run_o,
    output logic [127:0] edge_index_o,
    output logic [127:0] edge_weight_o,
    output logic         edge_first_o,
    output logic         edge_last_o,
    output logic [  7:0] edge_err_o,

    output logic [1:0] ev_pick_o,
    output logic [1:0] ev_pick_replace_o,
    output logic [2:0] ev_pick_lookup_o,
    output logic [2:0] ev_pick_hit_o,
    output logic [2:0] ev_pick_miss_o,
    output logic [2:0] ev_pick_merge_o,
    output logic       ev_other_o
);

  job_ctx_t [NumJobs-1:0] job_ctx;
  slot_item_t item;
  desc_req_t pk_req;
  desc_rsp_t rsp;
  edge_beat_t edge_beat;
  events_t events;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      job_ctx[j] = '0;
      job_ctx[j].sampled = ctx_sampled_i[j];
      job_ctx[j].replace = ctx_replace_i[j];
      job_ctx[j].fanout = ctx_fanout_i[j];
      job_ctx[j].seed = ctx_seed_i[j];
      job_ctx[j].col_base = ctx_col_base_i[j];
      job_ctx[j].weight_base = ctx_weight_base_i[j];
      job_ctx[j].op = op_e'(ctx_op_i[j]);
    end
  end

  always_comb begin
    item = '0;
    item.kind = item_kind_e'(item_kind_i);
    item.tag = item_tag_i;
    item.slot = item_slot_i;
    item.node = item_node_i;
    item.degree = item_degree_i;
    item.graph_degree = item_graph_degree_i;
    item.edge_base = item_edge_base_i;
    item.seg_edges = item_seg_edges_i;
    item.seg_pos = item_seg_pos_i;
    item.zero_run = item_zero_run_i;
    item.seg_first = item_seg_first_i;
    item.seg_last = item_seg_last_i;
    item.err = err_e'(item_err_i);
  end

  assign rsp.dest = rsp_dest_i;
  assign rsp.beat = rsp_beat_i;
  assign rsp.data = rsp_data_i;
  assign rsp.err  = rsp_err_i;

  abx_sampler u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_ctx_i     (job_ctx),
      .job_abort_i   (job_abort_i),
      .item_valid_i  (item_valid_i),
      .item_ready_o  (item_ready_o),
      .item_i        (item),
      .pk_req_valid_o(pk_req_valid_o),
      .pk_req_ready_i(pk_req_ready_i),
      .pk_req_o      (pk_req),
      .pk_rsp_valid_i(pk_rsp_valid_i),
      .rsp_i         (rsp),
      .edge_valid_o  (edge_valid_o),
      .edge_ready_i  (edge_ready_i),
      .edge_o        (edge_beat),
      .events_o      (events)
  );

  assign pk_req_addr_o = pk_req.addr;
  assign pk_req_dest_o = pk_req.dest;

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
  assign edge_run_o = edge_beat.run;
  assign edge_index_o = edge_beat.index;
  assign edge_weight_o = edge_beat.weight;
  assign edge_first_o = edge_beat.first;
  assign edge_last_o = edge_beat.last;
  assign edge_err_o = edge_beat.err;

  assign ev_pick_o = events.pick;
  assign ev_pick_replace_o = events.pick_replace;
  assign ev_pick_lookup_o = events.pick_lookup;
  assign ev_pick_hit_o = events.pick_hit;
  assign ev_pick_miss_o = events.pick_miss;
  assign ev_pick_merge_o = events.pick_merge;
  assign ev_other_o = |{events.active, events.edges, events.rows, events.tree_busy,
                        events.feat_beat0, events.feat_beat1, events.index_stall,
                        events.cache_lookup, events.cache_hit, events.cache_miss,
                        events.cache_merge, events.cache_bypass, events.pf_n, events.pf_p,
                        events.pf_a, events.pf_alpha, events.pf_b, events.pf_beta, events.pf_d,
                        events.pf_delta, events.pf_md, events.pf_mf, events.pf_mp, events.pf_m};

endmodule
