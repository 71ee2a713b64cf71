module tb_abx_feature_cache
  import abx_pkg::*;
#(
    parameter int unsigned CacheKb    = DefCacheKb,
    parameter int unsigned FeatPorts  = DefFeatPorts,
    parameter int unsigned RobEntries = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [CacheLanes-1:0]              req_valid_i,
    output logic [CacheLanes-1:0]              req_ready_o,
    input  logic [CacheLanes-1:0][  AddrW-1:0] req_addr_i,
    input  logic [CacheLanes-1:0][RobIdxW-1:0] req_entry_i,

    output logic [1:0]                fill_req_valid_o,
    input  logic [1:0]                fill_req_ready_i,
    output logic [1:0][    AddrW-1:0] fill_req_addr_o,
    output logic [1:0][FeatDestW-1:0] fill_req_dest_o,
    input  logic [1:0]                fill_rsp_valid_i,
    input  logic [1:0][FeatDestW-1:0] fill_rsp_dest_i,
    input  logic [1:0][    LineW-1:0] fill_rsp_data_i,
    input  logic [1:0]                fill_rsp_err_i,

    output logic [CacheBanks-1:0]              rob_wr_valid_o,
    input  logic [CacheBanks-1:0]              rob_wr_ready_i,
    output logic [CacheBanks-1:0][RobIdxW-1:0] rob_wr_entry_o,
    output logic [CacheBanks-1:0][  LineW-1:0] rob_wr_data_o,
    output logic [CacheBanks-1:0]              rob_wr_err_o,

    input  logic       port1_active_i,
    input  logic       port1_enable_i,
    output logic [1:0] rd_busy_o,
    input  logic       inval_req_i,
    output logic       inval_done_o,

    output logic [7:0] ev_lookup_o,
    output logic [7:0] ev_hit_o,
    output logic [7:0] ev_miss_o,
    output logic [7:0] ev_merge_o,
    output logic [7:0] ev_bypass_o,
    output logic [7:0] cache_kb_o,
    output logic [1:0] feat_ports_o
);

  job_ctx_t [NumJobs-1:0] job_ctx;
  line_req_t [CacheLanes-1:0] req;
  feat_req_t [1:0] fill_req;
  feat_rsp_t [1:0] fill_rsp;
  rob_write_t [CacheBanks-1:0] rob_wr;
  events_t events;

  assign job_ctx = '0;

  for (genvar c = 0; c < CacheLanes; c++) begin : g_lane
    assign req[c].addr  = req_addr_i[c];
    assign req[c].entry = req_entry_i[c];
    assign req[c].tag   = '0;
  end

  for (genvar p = 0; p < 2; p++) begin : g_port
    assign fill_req_addr_o[p] = fill_req[p].addr;
    assign fill_req_dest_o[p] = fill_req[p].dest;
    assign fill_rsp[p].dest   = fill_rsp_dest_i[p];
    assign fill_rsp[p].data   = fill_rsp_data_i[p];
    assign fill_rsp[p].err    = fill_rsp_err_i[p];
  end

  for (genvar b = 0; b < CacheBanks; b++) begin : g_bank
    assign rob_wr_entry_o[b] = rob_wr[b].entry;
    assign rob_wr_data_o[b]  = rob_wr[b].data;
    assign rob_wr_err_o[b]   = rob_wr[b].err;
  end

  assign ev_lookup_o  = 8'(events.cache_lookup);
  assign ev_hit_o     = 8'(events.cache_hit);
  assign ev_miss_o    = 8'(events.cache_miss);
  assign ev_merge_o   = 8'(events.cache_merge);
  assign ev_bypass_o  = 8'(events.cache_bypass);
  assign cache_kb_o   = 8'(CacheKb);
  assign feat_ports_o = 2'(FeatPorts);

  abx_feature_cache #(
      .CacheKb   (CacheKb),
      .FeatPorts (FeatPorts),
      .RobEntries(RobEntries)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_ctx_i       (job_ctx),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .req_i           (req),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_req_o      (fill_req),
      .fill_rsp_valid_i(fill_rsp_valid_i),
      .fill_rsp_i      (fill_rsp),
      .rob_wr_valid_o  (rob_wr_valid_o),
      .rob_wr_ready_i  (rob_wr_ready_i),
      .rob_wr_o        (rob_wr),
      .port1_active_i  (port1_active_i),
      .port1_enable_i  (port1_enable_i),
      .rd_busy_o       (rd_busy_o),
      .inval_req_i     (inval_req_i),
      .inval_done_o    (inval_done_o),
      .events_o        (events)
  );

endmodule
