`include "abx_assert.svh"

module abx_top
  import abx_pkg::*;
#(
    parameter int unsigned DEST_SLOTS = DefDestSlots,
    parameter int unsigned CACHE_KB = DefCacheKb,
    parameter int unsigned FEAT_OUTSTANDING = DefFeatOutstanding,
    parameter int unsigned FEAT_PORTS = DefFeatPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic [LiteAddrW-1:0] s_axil_awaddr_i,
    input  logic [          2:0] s_axil_awprot_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [LiteDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [LiteAddrW-1:0] s_axil_araddr_i,
    input  logic [          2:0] s_axil_arprot_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [LiteDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    // descriptor read manager
    output logic  [  DescIdW-1:0] m_axi_desc_arid_o,
    output addr_t                 m_axi_desc_araddr_o,
    output logic  [          7:0] m_axi_desc_arlen_o,
    output logic  [          2:0] m_axi_desc_arsize_o,
    output logic  [          1:0] m_axi_desc_arburst_o,
    output logic                  m_axi_desc_arlock_o,
    output logic  [          3:0] m_axi_desc_arcache_o,
    output logic  [          2:0] m_axi_desc_arprot_o,
    output logic  [          3:0] m_axi_desc_arqos_o,
    output logic                  m_axi_desc_arvalid_o,
    input  logic                  m_axi_desc_arready_i,
    input  logic  [  DescIdW-1:0] m_axi_desc_rid_i,
    input  logic  [DescDataW-1:0] m_axi_desc_rdata_i,
    input  logic  [          1:0] m_axi_desc_rresp_i,
    input  logic                  m_axi_desc_rlast_i,
    input  logic                  m_axi_desc_rvalid_i,
    output logic                  m_axi_desc_rready_o,

    // feature read manager 0
    output logic  [FeatIdW-1:0] m_axi_feat0_arid_o,
    output addr_t               m_axi_feat0_araddr_o,
    output logic  [        7:0] m_axi_feat0_arlen_o,
    output logic  [        2:0] m_axi_feat0_arsize_o,
    output logic  [        1:0] m_axi_feat0_arburst_o,
    output logic                m_axi_feat0_arlock_o,
    output logic  [        3:0] m_axi_feat0_arcache_o,
    output logic  [        2:0] m_axi_feat0_arprot_o,
    output logic  [        3:0] m_axi_feat0_arqos_o,
    output logic                m_axi_feat0_arvalid_o,
    input  logic                m_axi_feat0_arready_i,
    input  logic  [FeatIdW-1:0] m_axi_feat0_rid_i,
    input  line_t               m_axi_feat0_rdata_i,
    input  logic  [        1:0] m_axi_feat0_rresp_i,
    input  logic                m_axi_feat0_rlast_i,
    input  logic                m_axi_feat0_rvalid_i,
    output logic                m_axi_feat0_rready_o,

    // feature read manager 1
    output logic  [FeatIdW-1:0] m_axi_feat1_arid_o,
    output addr_t               m_axi_feat1_araddr_o,
    output logic  [        7:0] m_axi_feat1_arlen_o,
    output logic  [        2:0] m_axi_feat1_arsize_o,
    output logic  [        1:0] m_axi_feat1_arburst_o,
    output logic                m_axi_feat1_arlock_o,
    output logic  [        3:0] m_axi_feat1_arcache_o,
    output logic  [        2:0] m_axi_feat1_arprot_o,
    output logic  [        3:0] m_axi_feat1_arqos_o,
    output logic                m_axi_feat1_arvalid_o,
    input  logic                m_axi_feat1_arready_i,
    input  logic  [FeatIdW-1:0] m_axi_feat1_rid_i,
    input  line_t               m_axi_feat1_rdata_i,
    input  logic  [        1:0] m_axi_feat1_rresp_i,
    input  logic                m_axi_feat1_rlast_i,
    input  logic                m_axi_feat1_rvalid_i,
    output logic                m_axi_feat1_rready_o,

    // output write manager
    output logic  [OutIdW-1:0] m_axi_out_awid_o,
    output addr_t              m_axi_out_awaddr_o,
    output logic  [       7:0] m_axi_out_awlen_o,
    output logic  [       2:0] m_axi_out_awsize_o,
    output logic  [       1:0] m_axi_out_awburst_o,
    output logic               m_axi_out_awlock_o,
    output logic  [       3:0] m_axi_out_awcache_o,
    output logic  [       2:0] m_axi_out_awprot_o,
    output logic  [       3:0] m_axi_out_awqos_o,
    output logic               m_axi_out_awvalid_o,
    input  logic               m_axi_out_awready_i,
    output line_t              m_axi_out_wdata_o,
    output logic  [      63:0] m_axi_out_wstrb_o,
    output logic               m_axi_out_wlast_o,
    output logic               m_axi_out_wvalid_o,
    input  logic               m_axi_out_wready_i,
    input  logic  [OutIdW-1:0] m_axi_out_bid_i,
    input  logic  [       1:0] m_axi_out_bresp_i,
    input  logic               m_axi_out_bvalid_i,
    output logic               m_axi_out_bready_o,

    output logic irq_o
);

  localparam int unsigned RobRaw = 2 * FEAT_PORTS * FEAT_OUTSTANDING;
  localparam int unsigned RobEntries = (RobRaw <= 256) ? 256 : (1 << $clog2(RobRaw));

  logic rst_n;

  abx_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // shared job state
  job_ctx_t [NumJobs-1:0] job_ctx;
  logic [NumJobs-1:0] job_abort;
  logic [31:0] split_threshold;
  logic port1_enable;
  logic port1_active;
  logic port1_drain;
  logic [1:0] cache_busy;

  // command processor to walker
  logic job_start_valid;
  logic job_start_ready;
  job_tag_t job_start_tag;

  // descriptor-port clients
  logic [DescClients-1:0] desc_req_valid;
  logic [DescClients-1:0] desc_req_ready;
  desc_req_t [DescClients-1:0] desc_req;
  logic [DescClients-1:0] desc_rsp_valid;
  desc_rsp_t desc_rsp;
  logic [$clog2(DescClients)-1:0] desc_rsp_client;
  logic desc_rsp_any;
  logic desc_idle;
  logic desc_beat;

  // walker outputs
  logic so_valid;
  logic so_ready;
  stream_open_t so;
  logic item_valid;
  logic item_ready;
  slot_item_t item;
  logic smp_item_valid;
  logic smp_item_ready;
  slot_item_t smp_item;
  logic src_valid;
  logic src_ready;
  job_src_t src;
  logic slot_info_valid;
  slot_t slot_info_slot;
  slot_info_t slot_info;
  logic [RetireWidth-1:0] slot_free_valid;
  slot_t [RetireWidth-1:0] slot_free;

  // edge beats to gather issue
  logic edge_valid;
  logic edge_ready;
  edge_beat_t edge_beat;
  logic smp_valid;
  logic smp_ready;
  edge_beat_t smp_beat;
  logic list_valid;
  logic list_ready;
  list_rec_t list_rec;

  // gather issue outputs
  logic [EdgesPerBeat-1:0] alloc_valid;
  rob_meta_t [EdgesPerBeat-1:0] alloc_meta;
  logic [3:0] retired_count;
  logic [1:0] bypass_req_valid;
  logic [1:0] bypass_req_ready;
  feat_req_t [1:0] bypass_req;
  logic [1:0] feat_idle;
  logic [1:0] feat_beat;

  // cache
  logic [CacheLanes-1:0] cache_req_valid;
  logic [CacheLanes-1:0] cache_req_ready;
  line_req_t [CacheLanes-1:0] cache_req;
  logic [1:0] fill_req_valid;
  logic [1:0] fill_req_ready;
  feat_req_t [1:0] fill_req;
  logic [1:0] fill_rsp_valid;
  feat_rsp_t [1:0] fill_rsp;
  logic [CacheBanks-1:0] cache_wr_valid;
  logic [CacheBanks-1:0] cache_wr_ready;
  rob_write_t [CacheBanks-1:0] cache_wr;
  logic inval_req;
  logic inval_done;

  // feature port returns
  logic [1:0] feat_rsp_valid;
  logic [1:0] feat_rsp_client;
  feat_rsp_t [1:0] feat_rsp;
  logic [1:0] port_wr_valid;
  rob_write_t [1:0] port_wr;
  logic [1:0][FeatIdW-1:0] feat_arid;
  addr_t [1:0] feat_araddr;
  logic [1:0][7:0] feat_arlen;
  logic [1:0][2:0] feat_arsize;
  logic [1:0][1:0] feat_arburst;
  logic [1:0] feat_arlock;
  logic [1:0][3:0] feat_arcache;
  logic [1:0][2:0] feat_arprot;
  logic [1:0][3:0] feat_arqos;
  logic [1:0] feat_arvalid;
  logic [1:0] feat_arready;
  logic [1:0][FeatIdW-1:0] feat_rid;
  line_t [1:0] feat_rdata;
  logic [1:0][1:0] feat_rresp;
  logic [1:0] feat_rlast;
  logic [1:0] feat_rvalid;
  logic [1:0] feat_rready;

  // reorder to unpack
  logic [RetireWidth-1:0] retire_valid;
  logic retire_ready;
  retire_t [RetireWidth-1:0] retire;

  // unpack to reduction
  logic grp_valid;
  logic grp_ready;
  lane_group_t grp;

  // reduction to normalization
  logic [NodesPerBeat-1:0] node_valid;
  logic [NodesPerBeat-1:0] node_ready;
  node_result_t [NodesPerBeat-1:0] node;
  logic pool_rd_en;
  logic [5:0] pool_rd_addr;
  logic [Lanes-1:0][LaneW-1:0] pool_rd_data;
  logic pool_release_valid;
  logic [6:0] pool_release_words;

  // normalization to writeback
  logic out_valid;
  logic out_ready;
  out_piece_t out_piece;

  // completion and counters
  addr_t cpl_base;
  logic [4:0] cpl_size_log2;
  logic cpl_done_valid;
  cpl_done_t cpl_done;
  logic [CounterIdxW-1:0] cnt_rd_idx;
  logic [63:0] cnt_rd_data;
  logic cnt_clear;

  // events
  events_t ev_cmd;
  events_t ev_walker;
  events_t ev_streamer;
  events_t ev_sampler;
  events_t ev_gather;
  events_t ev_cache;
  events_t ev_reduce;
  events_t ev_writeback;
  events_t ev_ports;
  events_t events;

  abx_cmd #(
      .FeatPorts(FEAT_PORTS),
      .CacheKb  (CACHE_KB)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .desc_req_valid_o (desc_req_valid[ClientDesc]),
      .desc_req_ready_i (desc_req_ready[ClientDesc]),
      .desc_req_o       (desc_req[ClientDesc]),
      .desc_rsp_valid_i (desc_rsp_valid[ClientDesc]),
      .desc_rsp_i       (desc_rsp),
      .desc_idle_i      (desc_idle),
      .feat_idle_i      (feat_idle),
      .job_ctx_o        (job_ctx),
      .job_abort_o      (job_abort),
      .job_start_valid_o(job_start_valid),
      .job_start_ready_i(job_start_ready),
      .job_start_tag_o  (job_start_tag),
      .split_threshold_o(split_threshold),
      .port1_enable_o   (port1_enable),
      .port1_active_i   (port1_active),
      .inval_req_o      (inval_req),
      .inval_done_i     (inval_done),
      .cpl_base_o       (cpl_base),
      .cpl_size_log2_o  (cpl_size_log2),
      .cpl_done_valid_i (cpl_done_valid),
      .cpl_done_i       (cpl_done),
      .cnt_rd_idx_o     (cnt_rd_idx),
      .cnt_rd_data_i    (cnt_rd_data),
      .cnt_clear_o      (cnt_clear),
      .events_o         (ev_cmd),
      .irq_o            (irq_o)
  );

  abx_csr_walker #(
      .DestSlots(DEST_SLOTS)
  ) u_csr_walker (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_ctx_i        (job_ctx),
      .job_abort_i      (job_abort),
      .job_start_valid_i(job_start_valid),
      .job_start_ready_o(job_start_ready),
      .job_start_tag_i  (job_start_tag),
      .split_threshold_i(split_threshold),
      .rp_req_valid_o   (desc_req_valid[ClientRowptr]),
      .rp_req_ready_i   (desc_req_ready[ClientRowptr]),
      .rp_req_o         (desc_req[ClientRowptr]),
      .rp_rsp_valid_i   (desc_rsp_valid[ClientRowptr]),
      .rp_rsp_i         (desc_rsp),
      .so_valid_o       (so_valid),
      .so_ready_i       (so_ready),
      .so_o             (so),
      .item_valid_o     (item_valid),
      .item_ready_i     (item_ready),
      .item_o           (item),
      .smp_item_valid_o (smp_item_valid),
      .smp_item_ready_i (smp_item_ready),
      .smp_item_o       (smp_item),
      .src_valid_o      (src_valid),
      .src_ready_i      (src_ready),
      .src_o            (src),
      .slot_info_valid_o(slot_info_valid),
      .slot_info_slot_o (slot_info_slot),
      .slot_info_o      (slot_info),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .events_o         (ev_walker)
  );

  abx_index_streamer u_index_streamer (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_ctx_i     (job_ctx),
      .job_abort_i   (job_abort),
      .so_valid_i    (so_valid),
      .so_ready_o    (so_ready),
      .so_i          (so),
      .item_valid_i  (item_valid),
      .item_ready_o  (item_ready),
      .item_i        (item),
      .ix_req_valid_o(desc_req_valid[ClientIndex]),
      .ix_req_ready_i(desc_req_ready[ClientIndex]),
      .ix_req_o      (desc_req[ClientIndex]),
      .ix_rsp_valid_i(desc_rsp_valid[ClientIndex]),
      .wt_req_valid_o(desc_req_valid[ClientWeight]),
      .wt_req_ready_i(desc_req_ready[ClientWeight]),
      .wt_req_o      (desc_req[ClientWeight]),
      .wt_rsp_valid_i(desc_rsp_valid[ClientWeight]),
      .rsp_i         (desc_rsp),
      .edge_valid_o  (edge_valid),
      .edge_ready_i  (edge_ready),
      .edge_o        (edge_beat),
      .events_o      (ev_streamer)
  );

  abx_sampler u_sampler (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_ctx_i     (job_ctx),
      .job_abort_i   (job_abort),
      .item_valid_i  (smp_item_valid),
      .item_ready_o  (smp_item_ready),
      .item_i        (smp_item),
      .pk_req_valid_o(desc_req_valid[ClientPick]),
      .pk_req_ready_i(desc_req_ready[ClientPick]),
      .pk_req_o      (desc_req[ClientPick]),
      .pk_rsp_valid_i(desc_rsp_valid[ClientPick]),
      .rsp_i         (desc_rsp),
      .edge_valid_o  (smp_valid),
      .edge_ready_i  (smp_ready),
      .edge_o        (smp_beat),
      .events_o      (ev_sampler)
  );

  abx_gather_issue #(
      .FeatPorts (FEAT_PORTS),
      .RobEntries(RobEntries),
      .CacheKb   (CACHE_KB)
  ) u_gather_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .job_ctx_i         (job_ctx),
      .job_abort_i       (job_abort),
      .edge_valid_i      (edge_valid),
      .edge_ready_o      (edge_ready),
      .edge_i            (edge_beat),
      .smp_valid_i       (smp_valid),
      .smp_ready_o       (smp_ready),
      .smp_i             (smp_beat),
      .src_valid_i       (src_valid),
      .src_ready_o       (src_ready),
      .src_i             (src),
      .alloc_valid_o     (alloc_valid),
      .alloc_meta_o      (alloc_meta),
      .retired_count_i   (retired_count),
      .bypass_req_valid_o(bypass_req_valid),
      .bypass_req_ready_i(bypass_req_ready),
      .bypass_req_o      (bypass_req),
      .cache_req_valid_o (cache_req_valid),
      .cache_req_ready_i (cache_req_ready),
      .cache_req_o       (cache_req),
      .port1_enable_i    (port1_enable),
      .port1_active_o    (port1_active),
      .port1_drain_o     (port1_drain),
      .feat_idle_i       (feat_idle),
      .cache_busy_i      (cache_busy),
      .list_valid_o      (list_valid),
      .list_ready_i      (list_ready),
      .list_o            (list_rec),
      .events_o          (ev_gather)
  );

  // descriptor port
  addr_t [DescClients-1:0] desc_req_addr;
  logic [DescClients-1:0][DescDestW-1:0] desc_req_dest;

  for (genvar c = 0; c < DescClients; c++) begin : g_desc_client
    assign desc_req_addr[c] = desc_req[c].addr;
    assign desc_req_dest[c] = desc_req[c].dest;
  end

  abx_axi_rd_mgr #(
      .DataW      (DescDataW),
      .IdW        (DescIdW),
      .NumIds     (DescOutstanding),
      .NumClients (DescClients),
      .DestW      (DescDestW),
      .BeatsPerReq(2)
  ) u_desc_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_valid_i    (desc_req_valid),
      .req_ready_o    (desc_req_ready),
      .req_addr_i     (desc_req_addr),
      .req_dest_i     (desc_req_dest),
      .rsp_valid_o    (desc_rsp_any),
      .rsp_client_o   (desc_rsp_client),
      .rsp_dest_o     (desc_rsp.dest),
      .rsp_beat_o     (desc_rsp.beat),
      .rsp_data_o     (desc_rsp.data),
      .rsp_err_o      (desc_rsp.err),
      .idle_o         (desc_idle),
      .beat_o         (desc_beat),
      .m_axi_arid_o   (m_axi_desc_arid_o),
      .m_axi_araddr_o (m_axi_desc_araddr_o),
      .m_axi_arlen_o  (m_axi_desc_arlen_o),
      .m_axi_arsize_o (m_axi_desc_arsize_o),
      .m_axi_arburst_o(m_axi_desc_arburst_o),
      .m_axi_arlock_o (m_axi_desc_arlock_o),
      .m_axi_arcache_o(m_axi_desc_arcache_o),
      .m_axi_arprot_o (m_axi_desc_arprot_o),
      .m_axi_arqos_o  (m_axi_desc_arqos_o),
      .m_axi_arvalid_o(m_axi_desc_arvalid_o),
      .m_axi_arready_i(m_axi_desc_arready_i),
      .m_axi_rid_i    (m_axi_desc_rid_i),
      .m_axi_rdata_i  (m_axi_desc_rdata_i),
      .m_axi_rresp_i  (m_axi_desc_rresp_i),
      .m_axi_rlast_i  (m_axi_desc_rlast_i),
      .m_axi_rvalid_i (m_axi_desc_rvalid_i),
      .m_axi_rready_o (m_axi_desc_rready_o)
  );

  always_comb begin
    desc_rsp_valid = '0;
    desc_rsp_valid[desc_rsp_client] = desc_rsp_any;
  end

  // feature ports
  for (genvar p = 0; p < 2; p++) begin : g_feat
    if (p < FEAT_PORTS) begin : g_port
      logic rsp_any;
      logic rsp_client;
      logic unused_feat_beat_index;

      abx_axi_rd_mgr #(
          .DataW      (LineW),
          .IdW        (FeatIdW),
          .NumIds     (FEAT_OUTSTANDING),
          .NumClients (FeatClients),
          .DestW      (FeatDestW),
          .BeatsPerReq(1)
      ) u_feat_rd (
          .clk_i          (clk_i),
          .rst_ni         (rst_n),
          .req_valid_i    ({fill_req_valid[p], bypass_req_valid[p]}),
          .req_ready_o    ({fill_req_ready[p], bypass_req_ready[p]}),
          .req_addr_i     ({fill_req[p].addr, bypass_req[p].addr}),
          .req_dest_i     ({fill_req[p].dest, bypass_req[p].dest}),
          .rsp_valid_o    (rsp_any),
          .rsp_client_o   (rsp_client),
          .rsp_dest_o     (feat_rsp[p].dest),
          .rsp_beat_o     (unused_feat_beat_index),
          .rsp_data_o     (feat_rsp[p].data),
          .rsp_err_o      (feat_rsp[p].err),
          .idle_o         (feat_idle[p]),
          .beat_o         (feat_beat[p]),
          .m_axi_arid_o   (feat_arid[p]),
          .m_axi_araddr_o (feat_araddr[p]),
          .m_axi_arlen_o  (feat_arlen[p]),
          .m_axi_arsize_o (feat_arsize[p]),
          .m_axi_arburst_o(feat_arburst[p]),
          .m_axi_arlock_o (feat_arlock[p]),
          .m_axi_arcache_o(feat_arcache[p]),
          .m_axi_arprot_o (feat_arprot[p]),
          .m_axi_arqos_o  (feat_arqos[p]),
          .m_axi_arvalid_o(feat_arvalid[p]),
          .m_axi_arready_i(feat_arready[p]),
          .m_axi_rid_i    (feat_rid[p]),
          .m_axi_rdata_i  (feat_rdata[p]),
          .m_axi_rresp_i  (feat_rresp[p]),
          .m_axi_rlast_i  (feat_rlast[p]),
          .m_axi_rvalid_i (feat_rvalid[p]),
          .m_axi_rready_o (feat_rready[p])
      );

      // a destination with the top bit set is an MSHR fill, otherwise a reorder entry
      assign feat_rsp_valid[p]  = rsp_any;
      assign feat_rsp_client[p] = rsp_client;
      assign port_wr_valid[p]   = rsp_any && !feat_rsp[p].dest[FeatDestW-1];
      assign fill_rsp_valid[p]  = rsp_any && feat_rsp[p].dest[FeatDestW-1];
    end else begin : g_absent
      assign feat_rsp_valid[p] = 1'b0;
      assign feat_rsp_client[p] = 1'b0;
      assign feat_rsp[p] = '0;
      assign port_wr_valid[p] = 1'b0;
      assign fill_rsp_valid[p] = 1'b0;
      assign bypass_req_ready[p] = 1'b0;
      assign fill_req_ready[p] = 1'b0;
      assign feat_idle[p] = 1'b1;
      assign feat_beat[p] = 1'b0;
      assign feat_arid[p] = '0;
      assign feat_araddr[p] = '0;
      assign feat_arlen[p] = '0;
      assign feat_arsize[p] = '0;
      assign feat_arburst[p] = '0;
      assign feat_arlock[p] = 1'b0;
      assign feat_arcache[p] = '0;
      assign feat_arprot[p] = '0;
      assign feat_arqos[p] = '0;
      assign feat_arvalid[p] = 1'b0;
      assign feat_rready[p] = 1'b0;
    end

    assign port_wr[p].entry = feat_rsp[p].dest[RobIdxW-1:0];
    assign port_wr[p].data  = feat_rsp[p].data;
    assign port_wr[p].err   = feat_rsp[p].err;
  end

  assign fill_rsp = feat_rsp;

  assign m_axi_feat0_arid_o = feat_arid[0];
  assign m_axi_feat0_araddr_o = feat_araddr[0];
  assign m_axi_feat0_arlen_o = feat_arlen[0];
  assign m_axi_feat0_arsize_o = feat_arsize[0];
  assign m_axi_feat0_arburst_o = feat_arburst[0];
  assign m_axi_feat0_arlock_o = feat_arlock[0];
  assign m_axi_feat0_arcache_o = feat_arcache[0];
  assign m_axi_feat0_arprot_o = feat_arprot[0];
  assign m_axi_feat0_arqos_o = feat_arqos[0];
  assign m_axi_feat0_arvalid_o = feat_arvalid[0];
  assign feat_arready[0] = m_axi_feat0_arready_i;
  assign feat_rid[0] = m_axi_feat0_rid_i;
  assign feat_rdata[0] = m_axi_feat0_rdata_i;
  assign feat_rresp[0] = m_axi_feat0_rresp_i;
  assign feat_rlast[0] = m_axi_feat0_rlast_i;
  assign feat_rvalid[0] = m_axi_feat0_rvalid_i;
  assign m_axi_feat0_rready_o = feat_rready[0];

  assign m_axi_feat1_arid_o = feat_arid[1];
  assign m_axi_feat1_araddr_o = feat_araddr[1];
  assign m_axi_feat1_arlen_o = feat_arlen[1];
  assign m_axi_feat1_arsize_o = feat_arsize[1];
  assign m_axi_feat1_arburst_o = feat_arburst[1];
  assign m_axi_feat1_arlock_o = feat_arlock[1];
  assign m_axi_feat1_arcache_o = feat_arcache[1];
  assign m_axi_feat1_arprot_o = feat_arprot[1];
  assign m_axi_feat1_arqos_o = feat_arqos[1];
  assign m_axi_feat1_arvalid_o = feat_arvalid[1];
  assign feat_arready[1] = m_axi_feat1_arready_i;
  assign feat_rid[1] = m_axi_feat1_rid_i;
  assign feat_rdata[1] = m_axi_feat1_rdata_i;
  assign feat_rresp[1] = m_axi_feat1_rresp_i;
  assign feat_rlast[1] = m_axi_feat1_rlast_i;
  assign feat_rvalid[1] = m_axi_feat1_rvalid_i;
  assign m_axi_feat1_rready_o = feat_rready[1];

  // optional feature cache
  if (CACHE_KB > 0) begin : g_cache
    abx_feature_cache #(
        .CacheKb   (CACHE_KB),
        .FeatPorts (FEAT_PORTS),
        .RobEntries(RobEntries)
    ) u_feature_cache (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .job_ctx_i       (job_ctx),
        .req_valid_i     (cache_req_valid),
        .req_ready_o     (cache_req_ready),
        .req_i           (cache_req),
        .fill_req_valid_o(fill_req_valid),
        .fill_req_ready_i(fill_req_ready),
        .fill_req_o      (fill_req),
        .fill_rsp_valid_i(fill_rsp_valid),
        .fill_rsp_i      (fill_rsp),
        .rob_wr_valid_o  (cache_wr_valid),
        .rob_wr_ready_i  (cache_wr_ready),
        .rob_wr_o        (cache_wr),
        .port1_active_i  (port1_active),
        .port1_enable_i  (port1_enable),
        .rd_busy_o       (cache_busy),
        .inval_req_i     (inval_req),
        .inval_done_o    (inval_done),
        .events_o        (ev_cache)
    );
  end else begin : g_no_cache
    assign cache_req_ready = '0;
    assign fill_req_valid = '0;
    assign fill_req = '0;
    assign cache_wr_valid = '0;
    assign cache_wr = '0;
    assign inval_done = 1'b1;
    assign ev_cache = '0;
    assign cache_busy = '0;
  end

  abx_neighbor_reorder #(
      .RobEntries(RobEntries),
      .DestSlots (DEST_SLOTS),
      .FeatPorts (FEAT_PORTS)
  ) u_neighbor_reorder (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .alloc_meta_i     (alloc_meta),
      .retired_count_o  (retired_count),
      .port_wr_valid_i  (port_wr_valid),
      .port_wr_i        (port_wr),
      .cache_wr_valid_i (cache_wr_valid),
      .cache_wr_ready_o (cache_wr_ready),
      .cache_wr_i       (cache_wr),
      .slot_info_valid_i(slot_info_valid),
      .slot_info_slot_i (slot_info_slot),
      .slot_info_i      (slot_info),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o      (slot_free),
      .retire_valid_o   (retire_valid),
      .retire_ready_i   (retire_ready),
      .retire_o         (retire)
  );

  abx_unpack u_unpack (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_ctx_i     (job_ctx),
      .retire_valid_i(retire_valid),
      .retire_ready_o(retire_ready),
      .retire_i      (retire),
      .grp_valid_o   (grp_valid),
      .grp_ready_i   (grp_ready),
      .grp_o         (grp)
  );

  abx_reduce u_reduce (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .job_ctx_i           (job_ctx),
      .grp_valid_i         (grp_valid),
      .grp_ready_o         (grp_ready),
      .grp_i               (grp),
      .node_valid_o        (node_valid),
      .node_ready_i        (node_ready),
      .node_o              (node),
      .pool_rd_en_i        (pool_rd_en),
      .pool_rd_addr_i      (pool_rd_addr),
      .pool_rd_data_o      (pool_rd_data),
      .pool_release_valid_i(pool_release_valid),
      .pool_release_words_i(pool_release_words),
      .events_o            (ev_reduce)
  );

  abx_norm_pack u_norm_pack (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .job_ctx_i           (job_ctx),
      .job_abort_i         (job_abort),
      .node_valid_i        (node_valid),
      .node_ready_o        (node_ready),
      .node_i              (node),
      .pool_rd_en_o        (pool_rd_en),
      .pool_rd_addr_o      (pool_rd_addr),
      .pool_rd_data_i      (pool_rd_data),
      .pool_release_valid_o(pool_release_valid),
      .pool_release_words_o(pool_release_words),
      .out_valid_o         (out_valid),
      .out_ready_i         (out_ready),
      .out_o               (out_piece)
  );

  // events seen at the top
  always_comb begin
    ev_ports = '0;
    ev_ports.feat_beat0 = feat_beat[0];
    ev_ports.feat_beat1 = feat_beat[1];
    ev_ports.cache_bypass = 4'(bypass_req_valid[0] && bypass_req_ready[0])
        + 4'(bypass_req_valid[1] && bypass_req_ready[1]);
  end

  // every unit drives its own fields, except the bypass count, which the cache's
  // non-allocating reads share with the top
  always_comb begin
    events = ev_cmd | ev_walker | ev_streamer | ev_sampler | ev_gather | ev_cache | ev_reduce
        | ev_writeback;
    events.feat_beat0 = ev_ports.feat_beat0;
    events.feat_beat1 = ev_ports.feat_beat1;
    events.cache_bypass = ev_cache.cache_bypass + ev_ports.cache_bypass;
  end

  abx_writeback u_writeback (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_ctx_i       (job_ctx),
      .job_abort_i     (job_abort),
      .out_valid_i     (out_valid),
      .out_ready_o     (out_ready),
      .out_i           (out_piece),
      .list_valid_i    (list_valid),
      .list_ready_o    (list_ready),
      .list_i          (list_rec),
      .cpl_base_i      (cpl_base),
      .cpl_size_log2_i (cpl_size_log2),
      .cpl_done_valid_o(cpl_done_valid),
      .cpl_done_o      (cpl_done),
      .events_i        (events),
      .cnt_rd_idx_i    (cnt_rd_idx),
      .cnt_rd_data_o   (cnt_rd_data),
      .cnt_clear_i     (cnt_clear),
      .events_o        (ev_writeback),
      .m_axi_awid_o    (m_axi_out_awid_o),
      .m_axi_awaddr_o  (m_axi_out_awaddr_o),
      .m_axi_awlen_o   (m_axi_out_awlen_o),
      .m_axi_awsize_o  (m_axi_out_awsize_o),
      .m_axi_awburst_o (m_axi_out_awburst_o),
      .m_axi_awlock_o  (m_axi_out_awlock_o),
      .m_axi_awcache_o (m_axi_out_awcache_o),
      .m_axi_awprot_o  (m_axi_out_awprot_o),
      .m_axi_awqos_o   (m_axi_out_awqos_o),
      .m_axi_awvalid_o (m_axi_out_awvalid_o),
      .m_axi_awready_i (m_axi_out_awready_i),
      .m_axi_wdata_o   (m_axi_out_wdata_o),
      .m_axi_wstrb_o   (m_axi_out_wstrb_o),
      .m_axi_wlast_o   (m_axi_out_wlast_o),
      .m_axi_wvalid_o  (m_axi_out_wvalid_o),
      .m_axi_wready_i  (m_axi_out_wready_i),
      .m_axi_bid_i     (m_axi_out_bid_i),
      .m_axi_bresp_i   (m_axi_out_bresp_i),
      .m_axi_bvalid_i  (m_axi_out_bvalid_i),
      .m_axi_bready_o  (m_axi_out_bready_o)
  );

  // idle signals without the cache
  logic unused_top;
  assign unused_top = ^{desc_beat, cache_req_valid, cache_req, fill_req_ready,
                        fill_rsp_valid, fill_rsp, cache_wr_ready, inval_req, feat_rsp_valid,
                        feat_rsp_client, port1_drain};

`ifndef SYNTHESIS
  // AXI handshake checks
  localparam int unsigned AxAttrW = 25;  // len, size, burst, lock, cache, prot, qos

  abx_handshake_check #(
      .Width(DescIdW + AddrW + AxAttrW)
  ) u_check_desc_ar (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .valid_i(m_axi_desc_arvalid_o),
      .ready_i(m_axi_desc_arready_i),
      .payload_i({
        m_axi_desc_arid_o,
        m_axi_desc_araddr_o,
        m_axi_desc_arlen_o,
        m_axi_desc_arsize_o,
        m_axi_desc_arburst_o,
        m_axi_desc_arlock_o,
        m_axi_desc_arcache_o,
        m_axi_desc_arprot_o,
        m_axi_desc_arqos_o
      })
  );

  abx_handshake_check #(
      .Width(DescIdW + DescDataW + 3)
  ) u_check_desc_r (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (m_axi_desc_rvalid_i),
      .ready_i  (m_axi_desc_rready_o),
      .payload_i({m_axi_desc_rid_i, m_axi_desc_rdata_i, m_axi_desc_rresp_i, m_axi_desc_rlast_i})
  );

  for (genvar p = 0; p < 2; p++) begin : g_check_feat
    abx_handshake_check #(
        .Width(FeatIdW + AddrW + AxAttrW)
    ) u_check_ar (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .valid_i(feat_arvalid[p]),
        .ready_i(feat_arready[p]),
        .payload_i({
          feat_arid[p],
          feat_araddr[p],
          feat_arlen[p],
          feat_arsize[p],
          feat_arburst[p],
          feat_arlock[p],
          feat_arcache[p],
          feat_arprot[p],
          feat_arqos[p]
        })
    );

    abx_handshake_check #(
        .Width(FeatIdW + LineW + 3)
    ) u_check_r (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .valid_i  (feat_rvalid[p]),
        .ready_i  (feat_rready[p]),
        .payload_i({feat_rid[p], feat_rdata[p], feat_rresp[p], feat_rlast[p]})
    );
  end

  abx_handshake_check #(
      .Width(OutIdW + AddrW + AxAttrW)
  ) u_check_out_aw (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .valid_i(m_axi_out_awvalid_o),
      .ready_i(m_axi_out_awready_i),
      .payload_i({
        m_axi_out_awid_o,
        m_axi_out_awaddr_o,
        m_axi_out_awlen_o,
        m_axi_out_awsize_o,
        m_axi_out_awburst_o,
        m_axi_out_awlock_o,
        m_axi_out_awcache_o,
        m_axi_out_awprot_o,
        m_axi_out_awqos_o
      })
  );

  abx_handshake_check #(
      .Width(LineW + 65)
  ) u_check_out_w (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (m_axi_out_wvalid_o),
      .ready_i  (m_axi_out_wready_i),
      .payload_i({m_axi_out_wdata_o, m_axi_out_wstrb_o, m_axi_out_wlast_o})
  );

  abx_handshake_check #(
      .Width(OutIdW + 2)
  ) u_check_out_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (m_axi_out_bvalid_i),
      .ready_i  (m_axi_out_bready_o),
      .payload_i({m_axi_out_bid_i, m_axi_out_bresp_i})
  );

  abx_handshake_check #(
      .Width(LiteAddrW + 3)
  ) u_check_lite_aw (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_awvalid_i),
      .ready_i  (s_axil_awready_o),
      .payload_i({s_axil_awaddr_i, s_axil_awprot_i})
  );

  abx_handshake_check #(
      .Width(LiteDataW + 4)
  ) u_check_lite_w (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_wvalid_i),
      .ready_i  (s_axil_wready_o),
      .payload_i({s_axil_wdata_i, s_axil_wstrb_i})
  );

  abx_handshake_check #(
      .Width(2)
  ) u_check_lite_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_bvalid_o),
      .ready_i  (s_axil_bready_i),
      .payload_i(s_axil_bresp_o)
  );

  abx_handshake_check #(
      .Width(LiteAddrW + 3)
  ) u_check_lite_ar (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_arvalid_i),
      .ready_i  (s_axil_arready_o),
      .payload_i({s_axil_araddr_i, s_axil_arprot_i})
  );

  abx_handshake_check #(
      .Width(LiteDataW + 2)
  ) u_check_lite_r (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (s_axil_rvalid_o),
      .ready_i  (s_axil_rready_i),
      .payload_i({s_axil_rdata_o, s_axil_rresp_o})
  );

  // event fields of each unit
  localparam int unsigned EventSources = 9;

  events_t [EventSources-1:0] ev_source;

  always_comb begin
    ev_source = {ev_ports, ev_writeback, ev_reduce, ev_cache, ev_gather, ev_sampler, ev_streamer,
                 ev_walker, ev_cmd};
    ev_source[EventSources-1].cache_bypass = '0;
  end

  // two units that set the same bit in one cycle would merge in the event OR. the
  // top's own bypass count is left out, because it is added to the cache's.
  for (genvar a = 0; a < EventSources; a++) begin : g_event_source
    for (genvar b = a + 1; b < EventSources; b++) begin : g_event_pair
      `ABX_ASSERT_NEVER(EventFieldsShared, (ev_source[a] & ev_source[b]) != '0)
    end
  end
`endif

  // top-level checks
  `ABX_ASSERT_NEVER(Port1UsedWhenAbsent, FEAT_PORTS < 2 && m_axi_feat1_arvalid_o)
  `ABX_ASSERT_IMPLIES(Port1ReadWhileInactive, m_axi_feat1_arvalid_o, port1_active)
  `ABX_ASSERT_NEVER(
      TwoWritersOneBank,
      port_wr_valid[0] && port_wr_valid[1] && (port_wr[0].entry[2:0] == port_wr[1].entry[2:0]))

endmodule
