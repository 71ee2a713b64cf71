module tb_abx_gather_issue
  import abx_pkg::*;
#(
    parameter int unsigned FeatPorts  = 2,
    parameter int unsigned RobEntries = 256,
    parameter int unsigned CacheKb    = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0][AddrW-1:0] feat_base_i,
    input logic [NumJobs-1:0][15:0] feat_stride_i,
    input logic [NumJobs-1:0][31:0] feat_rows_i,
    input logic [NumJobs-1:0][RowBytesW-1:0] row_bytes_i,
    input logic [NumJobs-1:0] job_abort_i,
    input logic [NumJobs-1:0] job_sampled_i,
    input logic [NumJobs-1:0][2:0] job_op_i,
    input logic [NumJobs-1:0][31:0] node_first_i,

    input  logic         edge_valid_i,
    output logic         edge_ready_o,
    input  logic [  1:0] edge_kind_i,
    input  logic [  1:0] edge_tag_i,
    input  logic [  6:0] edge_slot_i,
    input  logic [ 31:0] edge_pos_i,
    input  logic [  6:0] edge_next_slot_i,
    input  logic [ 31:0] edge_next_pos_i,
    input  logic [  2:0] edge_split_i,
    input  logic [ 31:0] edge_num_i,
    input  logic [  2:0] edge_count_i,
    input  logic [ 31:0] edge_run_i,
    input  logic [127:0] edge_index_i,
    input  logic [127:0] edge_weight_i,
    input  logic         edge_first_i,
    input  logic         edge_last_i,
    input  logic [  7:0] edge_err_i,

    input  logic         smp_valid_i,
    output logic         smp_ready_o,
    input  logic [  1:0] smp_kind_i,
    input  logic [  1:0] smp_tag_i,
    input  logic [  6:0] smp_slot_i,
    input  logic [ 31:0] smp_pos_i,
    input  logic [  2:0] smp_split_i,
    input  logic [ 31:0] smp_num_i,
    input  logic [127:0] smp_lane_edge_i,
    input  logic [  2:0] smp_count_i,
    input  logic [ 31:0] smp_run_i,
    input  logic [127:0] smp_index_i,
    input  logic [127:0] smp_weight_i,
    input  logic         smp_first_i,
    input  logic         smp_last_i,
    input  logic [  7:0] smp_err_i,

    input  logic       src_valid_i,
    output logic       src_ready_o,
    input  logic [1:0] src_tag_i,
    input  logic       src_sampled_i,

    output logic [3:0] alloc_valid_o,
    output logic [3:0][1:0] alloc_kind_o,
    output logic [3:0][6:0] alloc_slot_o,
    output logic [3:0][31:0] alloc_pos_o,
    output logic [3:0][5:0] alloc_byte_lo_o,
    output logic [3:0][6:0] alloc_byte_len_o,
    output logic [3:0][RowBytesW-1:0] alloc_row_off_o,
    output logic [3:0][31:0] alloc_weight_o,
    output logic [3:0] alloc_edge_first_o,
    output logic [3:0] alloc_edge_last_o,
    output logic [3:0] alloc_slot_last_o,
    output logic [3:0][31:0] alloc_edge_num_o,
    output logic [3:0][7:0] alloc_err_o,
    input logic [3:0] retired_count_i,

    output logic [1:0] req_valid_o,
    input logic [1:0] req_ready_i,
    output logic [1:0][AddrW-1:0] req_addr_o,
    output logic [1:0][FeatDestW-1:0] req_dest_o,

    input  logic       port1_enable_i,
    output logic       port1_active_o,
    output logic       port1_drain_o,
    input  logic [1:0] feat_idle_i,
    input  logic [1:0] cache_busy_i,
    output logic [2:0] edges_o,

    output logic        list_valid_o,
    input  logic        list_ready_i,
    output logic [ 1:0] list_kind_o,
    output logic [ 1:0] list_tag_o,
    output logic [31:0] list_node_o,
    output logic [31:0] list_run_o,
    output logic [ 6:0] list_pos_o,
    output logic [ 1:0] list_picks_o,
    output logic [63:0] list_index_o,
    output logic        list_last_o,
    output logic [ 7:0] list_err_o,
    output logic [31:0] list_err_edge_o
);

  job_ctx_t [NumJobs-1:0] job_ctx;
  edge_beat_t edge_beat;
  edge_beat_t smp_beat;
  job_src_t src;
  rob_meta_t [3:0] meta;
  feat_req_t [1:0] req;
  events_t events;
  list_rec_t list;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      job_ctx[j] = '0;
      job_ctx[j].feat_base = feat_base_i[j];
      job_ctx[j].feat_stride = feat_stride_i[j];
      job_ctx[j].feat_rows = feat_rows_i[j];
      job_ctx[j].row_bytes = row_bytes_i[j];
      job_ctx[j].bypass = 1'b1;
      job_ctx[j].sampled = job_sampled_i[j];
      job_ctx[j].op = op_e'(job_op_i[j]);
      job_ctx[j].node_first = node_first_i[j];
    end
  end

  assign edge_beat.kind = item_kind_e'(edge_kind_i);
  assign edge_beat.tag = edge_tag_i;
  assign edge_beat.slot = edge_slot_i;
  assign edge_beat.pos = edge_pos_i;
  assign edge_beat.next_slot = edge_next_slot_i;
  assign edge_beat.next_pos = edge_next_pos_i;
  assign edge_beat.split = edge_split_i;
  assign edge_beat.edge_num = edge_num_i;
  assign edge_beat.count = edge_count_i;
  assign edge_beat.run = edge_run_i;
  assign edge_beat.index = edge_index_i;
  assign edge_beat.weight = edge_weight_i;
  assign edge_beat.first = edge_first_i;
  assign edge_beat.last = edge_last_i;
  assign edge_beat.err = err_e'(edge_err_i);
  assign edge_beat.lane_edge = '0;

  // the sampler's beats hold one node each, so next_slot and next_pos stay 0
  assign smp_beat.kind = item_kind_e'(smp_kind_i);
  assign smp_beat.tag = smp_tag_i;
  assign smp_beat.slot = smp_slot_i;
  assign smp_beat.pos = smp_pos_i;
  assign smp_beat.next_slot = '0;
  assign smp_beat.next_pos = '0;
  assign smp_beat.split = smp_split_i;
  assign smp_beat.edge_num = smp_num_i;
  assign smp_beat.lane_edge = smp_lane_edge_i;
  assign smp_beat.count = smp_count_i;
  assign smp_beat.run = smp_run_i;
  assign smp_beat.index = smp_index_i;
  assign smp_beat.weight = smp_weight_i;
  assign smp_beat.first = smp_first_i;
  assign smp_beat.last = smp_last_i;
  assign smp_beat.err = err_e'(smp_err_i);

  assign src.tag = src_tag_i;
  assign src.sampled = src_sampled_i;

  abx_gather_issue #(
      .FeatPorts (FeatPorts),
      .RobEntries(RobEntries),
      .CacheKb   (CacheKb)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx),
      .job_abort_i       (job_abort_i),
      .edge_valid_i      (edge_valid_i),
      .edge_ready_o      (edge_ready_o),
      .edge_i            (edge_beat),
      .smp_valid_i       (smp_valid_i),
      .smp_ready_o       (smp_ready_o),
      .smp_i             (smp_beat),
      .src_valid_i       (src_valid_i),
      .src_ready_o       (src_ready_o),
      .src_i             (src),
      .alloc_valid_o     (alloc_valid_o),
      .alloc_meta_o      (meta),
      .retired_count_i   (retired_count_i),
      .bypass_req_valid_o(req_valid_o),
      .bypass_req_ready_i(req_ready_i),
      .bypass_req_o      (req),
      .cache_req_valid_o (),
      .cache_req_ready_i ('0),
      .cache_req_o       (),
      .port1_enable_i    (port1_enable_i),
      .port1_active_o    (port1_active_o),
      .port1_drain_o     (port1_drain_o),
      .feat_idle_i       (feat_idle_i),
      .cache_busy_i      (cache_busy_i),
      .list_valid_o      (list_valid_o),
      .list_ready_i      (list_ready_i),
      .list_o            (list),
      .events_o          (events)
  );

  for (genvar j = 0; j < 4; j++) begin : g_meta
    assign alloc_kind_o[j] = meta[j].kind;
    assign alloc_slot_o[j] = meta[j].slot;
    assign alloc_pos_o[j] = meta[j].pos;
    assign alloc_byte_lo_o[j] = meta[j].byte_lo;
    assign alloc_byte_len_o[j] = meta[j].byte_len;
    assign alloc_row_off_o[j] = meta[j].row_off;
    assign alloc_weight_o[j] = meta[j].weight;
    assign alloc_edge_first_o[j] = meta[j].edge_first;
    assign alloc_edge_last_o[j] = meta[j].edge_last;
    assign alloc_slot_last_o[j] = meta[j].slot_last;
    assign alloc_edge_num_o[j] = meta[j].edge_num;
    assign alloc_err_o[j] = meta[j].err;
  end

  for (genvar p = 0; p < 2; p++) begin : g_req
    assign req_addr_o[p] = req[p].addr;
    assign req_dest_o[p] = req[p].dest;
  end

  assign edges_o = events.edges;

  assign list_kind_o = list.kind;
  assign list_tag_o = list.tag;
  assign list_node_o = list.node;
  assign list_run_o = list.run;
  assign list_pos_o = list.pos;
  assign list_picks_o = list.picks;
  assign list_index_o = list.index;
  assign list_last_o = list.last;
  assign list_err_o = list.err;
  assign list_err_edge_o = list.err_edge;

endmodule
