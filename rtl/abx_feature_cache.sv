`include "abx_assert.svh"

module abx_feature_cache
  import abx_pkg::*;
#(
    parameter int unsigned CacheKb    = DefCacheKb,
    parameter int unsigned FeatPorts  = DefFeatPorts,
    parameter int unsigned RobEntries = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    // line requests from gather issue
    input  logic      [CacheLanes-1:0] req_valid_i,
    output logic      [CacheLanes-1:0] req_ready_o,
    input  line_req_t [CacheLanes-1:0] req_i,

    // feature port client: MSHR fills and non-allocating reads
    output logic      [1:0] fill_req_valid_o,
    input  logic      [1:0] fill_req_ready_i,
    output feat_req_t [1:0] fill_req_o,
    input  logic      [1:0] fill_rsp_valid_i,
    input  feat_rsp_t [1:0] fill_rsp_i,

    // reorder writes, one per reorder bank
    output logic       [CacheBanks-1:0] rob_wr_valid_o,
    input  logic       [CacheBanks-1:0] rob_wr_ready_i,
    output rob_write_t [CacheBanks-1:0] rob_wr_o,

    input  logic       port1_active_i,
    input  logic       port1_enable_i,
    output logic [1:0] rd_busy_o,

    input  logic inval_req_i,
    output logic inval_done_o,

    output events_t events_o
);

  localparam int unsigned Banks = CacheBanks;
  localparam int unsigned BankW = 3;
  localparam int unsigned MshrW = 3;
  localparam int unsigned QueueCntW = 3;
  localparam logic [1:0] PortMask = FeatPorts > 1 ? 2'b11 : 2'b01;

  logic [Banks-1:0][CacheLanes-1:0] bank_push;
  line_req_t [CacheLanes-1:0] bank_req;
  logic [Banks-1:0][QueueCntW-1:0] bank_count;
  logic [Banks-1:0] rd_valid;
  feat_req_t [Banks-1:0] rd_req;
  logic [Banks-1:0] rd_ready;
  logic [1:0] ret_valid;
  logic [1:0][BankW-1:0] ret_bank;
  logic [1:0][MshrW-1:0] ret_mshr;
  line_t [1:0] ret_data;
  logic [1:0] ret_err;
  logic [Banks-1:0] hit_valid;
  rob_write_t [Banks-1:0] hit;
  logic [Banks-1:0] hit_ready;
  logic [Banks-1:0] deliver_valid;
  rob_write_t [Banks-1:0] deliver;
  logic [Banks-1:0] deliver_ready;
  logic hold;
  logic clear;
  logic [Banks-1:0] bank_idle;
  logic [Banks-1:0] ev_hit;
  logic [Banks-1:0] ev_miss;
  logic [Banks-1:0] ev_merge;
  logic [Banks-1:0] ev_nonalloc;

  abx_feature_cache_core #(
      .FeatPorts (FeatPorts),
      .RobEntries(RobEntries)
  ) u_core (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx_i),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready_o),
      .req_i               (req_i),
      .fill_req_valid_o    (fill_req_valid_o),
      .fill_req_ready_i    (fill_req_ready_i),
      .fill_req_o          (fill_req_o),
      .rob_wr_valid_o      (rob_wr_valid_o),
      .rob_wr_ready_i      (rob_wr_ready_i),
      .rob_wr_o            (rob_wr_o),
      .port1_active_i      (port1_active_i),
      .port1_enable_i      (port1_enable_i),
      .rd_busy_o           (rd_busy_o),
      .inval_req_i         (inval_req_i),
      .inval_done_o        (inval_done_o),
      .events_o            (events_o),
      .bank_push_o         (bank_push),
      .bank_req_o          (bank_req),
      .bank_count_i        (bank_count),
      .bank_rd_valid_i     (rd_valid),
      .bank_rd_req_i       (rd_req),
      .bank_rd_ready_o     (rd_ready),
      .bank_hit_valid_i    (hit_valid),
      .bank_hit_i          (hit),
      .bank_hit_ready_o    (hit_ready),
      .bank_deliver_valid_i(deliver_valid),
      .bank_deliver_i      (deliver),
      .bank_deliver_ready_o(deliver_ready),
      .hold_o              (hold),
      .clear_o             (clear),
      .bank_idle_i         (bank_idle),
      .bank_ev_hit_i       (ev_hit),
      .bank_ev_miss_i      (ev_miss),
      .bank_ev_merge_i     (ev_merge),
      .bank_ev_nonalloc_i  (ev_nonalloc)
  );

  // fill returns go straight to every bank, which picks its own by the bank field
  assign ret_valid = fill_rsp_valid_i & PortMask;

  for (genvar p = 0; p < 2; p++) begin : g_ret
    assign ret_bank[p] = fill_rsp_i[p].dest[MshrW+:BankW];
    assign ret_mshr[p] = fill_rsp_i[p].dest[MshrW-1:0];
    assign ret_data[p] = fill_rsp_i[p].data;
    assign ret_err[p]  = fill_rsp_i[p].err;
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    abx_feature_cache_bank #(
        .CacheKb(CacheKb),
        .Bank   (b)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .push_i         (bank_push[b]),
        .push_req_i     (bank_req),
        .queue_count_o  (bank_count[b]),
        .rd_valid_o     (rd_valid[b]),
        .rd_req_o       (rd_req[b]),
        .rd_ready_i     (rd_ready[b]),
        .ret_valid_i    (ret_valid),
        .ret_bank_i     (ret_bank),
        .ret_mshr_i     (ret_mshr),
        .ret_data_i     (ret_data),
        .ret_err_i      (ret_err),
        .hit_valid_o    (hit_valid[b]),
        .hit_o          (hit[b]),
        .hit_ready_i    (hit_ready[b]),
        .deliver_valid_o(deliver_valid[b]),
        .deliver_o      (deliver[b]),
        .deliver_ready_i(deliver_ready[b]),
        .hold_i         (hold),
        .clear_i        (clear),
        .idle_o         (bank_idle[b]),
        .ev_hit_o       (ev_hit[b]),
        .ev_miss_o      (ev_miss[b]),
        .ev_merge_o     (ev_merge[b]),
        .ev_nonalloc_o  (ev_nonalloc[b])
    );
  end

  // checks
  for (genvar p = 0; p < 2; p++) begin : g_port_checks
    `ABX_ASSERT_IMPLIES(FillReturnTagged, fill_rsp_valid_i[p], fill_rsp_i[p].dest[FeatDestW-1])
  end
  `ABX_ASSERT_NEVER(
      TwoFillsOneMshr,
      &fill_rsp_valid_i && fill_rsp_i[0].dest[MshrW+BankW-1:0] == fill_rsp_i[1].dest[MshrW+BankW-1:0])

endmodule
