`include "abx_assert.svh"

module abx_cmd
  import abx_pkg::*;
#(
    parameter int unsigned FeatPorts = DefFeatPorts,
    parameter int unsigned CacheKb   = DefCacheKb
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

    // descriptor fetch port
    output logic      desc_req_valid_o,
    input  logic      desc_req_ready_i,
    output desc_req_t desc_req_o,
    input  logic      desc_rsp_valid_i,
    input  desc_rsp_t desc_rsp_i,

    // read managers with nothing outstanding
    input logic       desc_idle_i,
    input logic [1:0] feat_idle_i,

    // job contexts and starts
    output job_ctx_t [NumJobs-1:0] job_ctx_o,
    output logic     [NumJobs-1:0] job_abort_o,
    output logic                   job_start_valid_o,
    input  logic                   job_start_ready_i,
    output job_tag_t               job_start_tag_o,

    // global settings
    output logic [31:0] split_threshold_o,
    output logic        port1_enable_o,
    input  logic        port1_active_i,
    output logic        inval_req_o,
    input  logic        inval_done_i,

    // completion ring
    output addr_t           cpl_base_o,
    output logic      [4:0] cpl_size_log2_o,
    input  logic            cpl_done_valid_i,
    input  cpl_done_t       cpl_done_i,

    // counter read port
    output logic [CounterIdxW-1:0] cnt_rd_idx_o,
    input  logic [           63:0] cnt_rd_data_i,
    output logic                   cnt_clear_o,

    output events_t events_o,
    output logic    irq_o
);

  localparam int unsigned RingSlots = 4;
  localparam int unsigned RingSlotW = $clog2(RingSlots);
  localparam bit HasCache = CacheKb > 0;

  typedef enum logic [1:0] {
    INV_IDLE  = 2'd0,
    INV_DRAIN = 2'd1,
    INV_WAIT  = 2'd2
  } inval_state_e;

  // register access
  logic wr_en;
  logic [LiteAddrW-1:0] wr_addr;
  logic [LiteDataW-1:0] wr_data;
  logic [LiteDataW-1:0] wr_mask;
  logic [LiteAddrW-1:0] rd_addr;
  logic rd_capture;
  logic [LiteDataW-1:0] rd_data;
  logic [NumRings-1:0] wr_ring;

  // settings and status
  logic inval_reg;
  logic inval_reg_clear;
  logic [15:0] cpl_cons;
  logic [15:0] cpl_alloc_q;
  logic [15:0] cpl_mask;
  logic cpl_size_ok;
  logic cpl_room;
  logic cpl_reset;
  logic cpl_hold;
  logic idle;
  logic [2:0] jobs;
  logic [NumRings-1:0] aborting;

  // ring registers
  logic [NumRings-1:0][31:0] ring_base_lo;
  logic [NumRings-1:0][15:0] ring_base_hi;
  logic [NumRings-1:0][4:0] ring_size;
  logic [NumRings-1:0] ring_enable;
  logic [NumRings-1:0][1:0] ring_prio;
  logic [NumRings-1:0][15:0] ring_tail;
  logic [NumRings-1:0][15:0] ring_head;
  logic [NumRings-1:0] ring_work;
  logic [NumRings-1:0] fetch_want;
  logic [NumRings-1:0] fetch_grant;
  addr_t [NumRings-1:0] fetch_addr;
  logic [NumRings-1:0][RingSlotW-1:0] fetch_slot;
  logic [NumRings-1:0] rsp_valid;
  logic [NumRings-1:0] head_ready;
  logic [NumRings-1:0] head_err;
  logic [NumRings-1:0] head_fence;
  logic [NumRings-1:0] head_inval;
  logic [NumRings-1:0] head_bypass;
  logic [NumRings-1:0] head_checked;
  logic [NumRings-1:0] head_invalid;
  logic [NumRings-1:0] fence_held;
  logic [NumRings-1:0] inval_held;
  logic [NumRings-1:0] need_probe;
  logic [NumRings-1:0] ring_probe;
  logic [NumRings-1:0] ring_probe_done;
  logic probe_go;
  logic [1:0] probe_pick;
  logic probe_q;
  logic [NumRings-1:0] ring_dispatch;
  logic [NumRings-1:0][DescDataW*2-1:0] ring_desc;
  logic [NumRings-1:0] ring_abort;
  logic [NumRings-1:0] ext_pair;
  logic [NumRings-1:0] ext_mark;
  logic [NumRings-1:0] ext_rsvd;
  logic [NumRings-1:0] ext_sample;
  logic [NumRings-1:0] ext_replace;
  logic [NumRings-1:0][6:0] ext_fanout;
  logic [NumRings-1:0][63:0] ext_seed;

  // fetch request
  logic req_valid_q;
  desc_req_t req_q;
  logic [1:0] fetch_last_q;
  logic fetch_load;
  logic fetch_any;
  logic [1:0] fetch_pick;

  // tags and dispatch
  logic [NumJobs-1:0] in_use_q;
  logic [NumJobs-1:0][1:0] tag_ring_q;
  logic [NumJobs-1:0] tag_cache_q;
  logic [NumJobs-1:0] tag_abort_q;
  job_ctx_t [NumJobs-1:0] job_ctx_q;
  logic [NumRings-1:0][2:0] ring_busy_q;
  logic [3:0][1:0] rr_last_q;
  logic [NumRings-1:0] eligible;
  logic any_eligible;
  logic [1:0] top_prio;
  logic [1:0] pick;
  logic tag_free;
  job_tag_t free_tag;
  logic dispatch_go;

  logic busy_q;
  logic sel_valid_q;
  logic start_valid_q;
  logic [1:0] disp_ring_q;
  job_tag_t disp_tag_q;
  logic disp_err_q;
  logic [15:0] disp_index_q;
  logic [15:0] disp_cpl_q;
  logic check_valid;
  job_ctx_t check_ctx;

  // cache invalidate
  inval_state_e inval_state_q;
  logic [NumRings-1:0] inval_rings_q;
  logic inval_from_reg_q;
  logic [NumRings-1:0] inval_granted_q;
  logic [NumRings-1:0] ring_inval_req;
  logic inval_block;
  logic inval_req_q;

  // unused input fields
  logic unused_inputs;

  // job completion
  job_tag_t done_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t done_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumRings-1:0] abort_mask;

  abx_cmd_lite u_lite (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_en_o         (wr_en),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_mask_o       (wr_mask),
      .rd_addr_o       (rd_addr),
      .rd_capture_o    (rd_capture),
      .rd_data_i       (rd_data)
  );

  assign unused_inputs = ^{s_axil_awprot_i, s_axil_arprot_i, cpl_done_i.rows_written};

  // address decode
  for (genvar r = 0; r < NumRings; r++) begin : g_ring_sel
    assign wr_ring[r] = wr_en && wr_addr[LiteAddrW-1:7] == RegRingBase[LiteAddrW-1:7]
        && wr_addr[6:5] == 2'(r);
  end

  assign cpl_room = cpl_size_ok && ((cpl_alloc_q - cpl_cons) & cpl_mask) != cpl_mask;

  // ring instances
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    assign ring_abort[r] = abort_mask[r];

    abx_cmd_ring #(
        .Slots(RingSlots)
    ) u_ring (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .wr_en_i        (wr_ring[r]),
        .wr_off_i       (wr_addr[4:0]),
        .wr_data_i      (wr_data),
        .wr_mask_i      (wr_mask),
        .abort_i        (ring_abort[r]),
        .base_lo_o      (ring_base_lo[r]),
        .base_hi_o      (ring_base_hi[r]),
        .size_o         (ring_size[r]),
        .enable_o       (ring_enable[r]),
        .prio_o         (ring_prio[r]),
        .tail_o         (ring_tail[r]),
        .head_o         (ring_head[r]),
        .work_o         (ring_work[r]),
        .fetch_want_o   (fetch_want[r]),
        .fetch_grant_i  (fetch_grant[r]),
        .fetch_addr_o   (fetch_addr[r]),
        .fetch_slot_o   (fetch_slot[r]),
        .rsp_valid_i    (rsp_valid[r]),
        .rsp_slot_i     (desc_rsp_i.dest[RingSlotW-1:0]),
        .rsp_beat_i     (desc_rsp_i.beat),
        .rsp_data_i     (desc_rsp_i.data),
        .rsp_err_i      (desc_rsp_i.err),
        .head_ready_o   (head_ready[r]),
        .head_err_o     (head_err[r]),
        .head_fence_o   (head_fence[r]),
        .head_inval_o   (head_inval[r]),
        .head_bypass_o  (head_bypass[r]),
        .dispatch_i     (ring_dispatch[r]),
        .desc_o         (ring_desc[r]),
        .probe_i        (ring_probe[r]),
        .probe_done_i   (ring_probe_done[r]),
        .probe_invalid_i(check_ctx.invalid),
        .head_checked_o (head_checked[r]),
        .head_invalid_o (head_invalid[r]),
        .ext_pair_o     (ext_pair[r]),
        .ext_mark_o     (ext_mark[r]),
        .ext_rsvd_o     (ext_rsvd[r]),
        .ext_sample_o   (ext_sample[r]),
        .ext_replace_o  (ext_replace[r]),
        .ext_fanout_o   (ext_fanout[r]),
        .ext_seed_o     (ext_seed[r])
    );

    assign rsp_valid[r] = desc_rsp_valid_i && desc_rsp_i.dest[RingSlotW+:2] == 2'(r);
  end

  // round-robin descriptor read-ahead
  always_comb begin
    fetch_any  = 1'b0;
    fetch_pick = fetch_last_q;
    for (int k = 1; k <= NumRings; k++) begin
      if (!fetch_any && fetch_want[2'(fetch_last_q+2'(k))]) begin
        fetch_any  = 1'b1;
        fetch_pick = 2'(fetch_last_q + 2'(k));
      end
    end
  end

  assign fetch_load = fetch_any && (!req_valid_q || desc_req_ready_i);
  always_comb begin
    fetch_grant = '0;
    fetch_grant[fetch_pick] = fetch_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_q        <= '0;
      fetch_last_q <= '0;
    end else begin
      if (fetch_load) begin
        req_valid_q  <= 1'b1;
        req_q.addr   <= fetch_addr[fetch_pick];
        req_q.dest   <= DescDestW'({fetch_pick, fetch_slot[fetch_pick]});
        fetch_last_q <= fetch_pick;
      end else if (desc_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign desc_req_valid_o = req_valid_q;
  assign desc_req_o = req_q;

  // an INVALID descriptor ignores its fence and invalidate flags. a flagged head
  // whose validity would change the selection is probed through the check first,
  // and nothing is dispatched until every such head is known.
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      need_probe[r] = head_ready[r] && !head_checked[r]
          && (head_inval[r] || (head_fence[r] && ring_busy_q[r] != '0));
      fence_held[r] = head_fence[r] && !(head_checked[r] && head_invalid[r]);
      inval_held[r] = head_inval[r] && !(head_checked[r] && head_invalid[r]);
    end
  end

  always_comb begin
    probe_pick = '0;
    for (int r = NumRings - 1; r >= 0; r--) begin
      if (need_probe[r]) begin
        probe_pick = 2'(r);
      end
    end
  end

  assign probe_go = |need_probe && !busy_q && !wr_en;

  always_comb begin
    ring_probe = '0;
    ring_probe[probe_pick] = probe_go;
    ring_probe_done = '0;
    ring_probe_done[disp_ring_q] = check_valid && probe_q;
  end

  // priority dispatch selection
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      eligible[r] = head_ready[r] && (head_err[r]
          || (((!fence_held[r] && !inval_held[r]) || ring_busy_q[r] == '0)
              && (!inval_held[r] || inval_granted_q[r])
              && (!inval_block || head_bypass[r] || inval_held[r])));
    end
  end

  always_comb begin
    any_eligible = |eligible;
    top_prio = '0;
    for (int r = 0; r < NumRings; r++) begin
      if (eligible[r] && ring_prio[r] > top_prio) begin
        top_prio = ring_prio[r];
      end
    end
    pick = rr_last_q[top_prio];
    for (int k = NumRings; k >= 1; k--) begin
      if (eligible[2'(rr_last_q[top_prio] + 2'(k))]
          && ring_prio[2'(rr_last_q[top_prio] + 2'(k))] == top_prio) begin
        pick = 2'(rr_last_q[top_prio] + 2'(k));
      end
    end
  end

  always_comb begin
    tag_free = 1'b0;
    free_tag = '0;
    for (int t = NumJobs - 1; t >= 0; t--) begin
      if (!in_use_q[t]) begin
        tag_free = 1'b1;
        free_tag = job_tag_t'(t);
      end
    end
  end

  // dispatch waits out a register write so that an abort or a ring write
  // never meets a dispatch in the same cycle
  assign dispatch_go = any_eligible && tag_free && cpl_room && !cpl_hold && !busy_q && !wr_en
      && need_probe == '0;

  always_comb begin
    ring_dispatch = '0;
    ring_dispatch[pick] = dispatch_go;
  end

  abx_cmd_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (sel_valid_q),
      .desc_i       (ring_desc[disp_ring_q]),
      .fetch_error_i(disp_err_q),
      .ring_i       (disp_ring_q),
      .ring_index_i (disp_index_q),
      .cpl_index_i  (disp_cpl_q),
      .ext_pair_i   (ext_pair[disp_ring_q]),
      .ext_mark_i   (ext_mark[disp_ring_q]),
      .ext_rsvd_i   (ext_rsvd[disp_ring_q]),
      .ext_sample_i (ext_sample[disp_ring_q]),
      .ext_replace_i(ext_replace[disp_ring_q]),
      .ext_fanout_i (ext_fanout[disp_ring_q]),
      .ext_seed_i   (ext_seed[disp_ring_q]),
      .out_valid_o  (check_valid),
      .ctx_o        (check_ctx)
  );

  assign done_tag = cpl_done_i.tag;
  assign done_ctx = job_ctx_q[done_tag];

  // dispatch, tags and job contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      probe_q       <= 1'b0;
      sel_valid_q   <= 1'b0;
      start_valid_q <= 1'b0;
      disp_ring_q   <= '0;
      disp_tag_q    <= '0;
      disp_err_q    <= 1'b0;
      disp_index_q  <= '0;
      disp_cpl_q    <= '0;
      in_use_q      <= '0;
      tag_ring_q    <= '0;
      tag_cache_q   <= '0;
      tag_abort_q   <= '0;
      job_ctx_q     <= '0;
      ring_busy_q   <= '0;
      rr_last_q     <= '{default: 2'(NumRings - 1)};
      cpl_alloc_q   <= '0;
    end else begin
      sel_valid_q <= dispatch_go || probe_go;

      if (probe_go) begin
        busy_q <= 1'b1;
        probe_q <= 1'b1;
        disp_ring_q <= probe_pick;
        disp_err_q <= 1'b0;
      end

      if (dispatch_go) begin
        busy_q <= 1'b1;
        disp_ring_q <= pick;
        disp_tag_q <= free_tag;
        disp_err_q <= head_err[pick];
        disp_index_q <= ring_head[pick];
        disp_cpl_q <= cpl_alloc_q & cpl_mask;
        cpl_alloc_q <= (cpl_alloc_q + 16'd1) & cpl_mask;
        rr_last_q[top_prio] <= pick;
      end else if (cpl_reset) begin
        cpl_alloc_q <= '0;
      end

      if (check_valid && probe_q) begin
        busy_q  <= 1'b0;
        probe_q <= 1'b0;
      end else if (check_valid) begin
        job_ctx_q[disp_tag_q] <= check_ctx;
        start_valid_q <= 1'b1;
      end else if (job_start_ready_i) begin
        start_valid_q <= 1'b0;
      end
      if (start_valid_q && job_start_ready_i) begin
        busy_q <= 1'b0;
      end

      // a completed tag and a new dispatch never name the same tag
      for (int t = 0; t < NumJobs; t++) begin
        if (dispatch_go && free_tag == job_tag_t'(t)) begin
          in_use_q[t]    <= 1'b1;
          tag_ring_q[t]  <= pick;
          tag_cache_q[t] <= !head_bypass[pick] && !head_err[pick];
          tag_abort_q[t] <= 1'b0;
        end else if (cpl_done_valid_i && done_tag == job_tag_t'(t)) begin
          in_use_q[t]    <= 1'b0;
          tag_cache_q[t] <= 1'b0;
          tag_abort_q[t] <= 1'b0;
        end else if (in_use_q[t] && abort_mask[tag_ring_q[t]]) begin
          tag_abort_q[t] <= 1'b1;
        end
      end

      for (int r = 0; r < NumRings; r++) begin
        ring_busy_q[r] <= ring_busy_q[r]
            + 3'(dispatch_go && pick == 2'(r))
            - 3'(cpl_done_valid_i && tag_ring_q[done_tag] == 2'(r));
      end
    end
  end

  assign job_ctx_o = job_ctx_q;
  assign job_abort_o = tag_abort_q;
  assign job_start_valid_o = start_valid_q;
  assign job_start_tag_o = disp_tag_q;

  // cache invalidate sequence
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      ring_inval_req[r] = head_ready[r] && inval_held[r] && head_checked[r]
          && ring_busy_q[r] == '0 && !inval_granted_q[r];
    end
  end

  assign inval_block = inval_state_q != INV_IDLE || inval_reg || |ring_inval_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_state_q    <= INV_IDLE;
      inval_rings_q    <= '0;
      inval_from_reg_q <= 1'b0;
      inval_granted_q  <= '0;
      inval_req_q      <= 1'b0;
    end else begin
      inval_req_q <= 1'b0;
      case (inval_state_q)
        INV_IDLE: begin
          if (inval_reg || |ring_inval_req) begin
            inval_rings_q    <= ring_inval_req;
            inval_from_reg_q <= inval_reg;
            inval_state_q    <= INV_DRAIN;
          end
        end
        INV_DRAIN: begin
          if ((in_use_q & tag_cache_q) == '0) begin
            inval_req_q   <= HasCache;
            inval_state_q <= INV_WAIT;
          end
        end
        INV_WAIT: begin
          if (inval_done_i || !HasCache) begin
            inval_granted_q <= inval_granted_q | inval_rings_q;
            inval_state_q   <= INV_IDLE;
          end
        end
        default: inval_state_q <= INV_IDLE;
      endcase
      for (int r = 0; r < NumRings; r++) begin
        if (ring_dispatch[r] || !ring_enable[r]) begin
          inval_granted_q[r] <= 1'b0;
        end
      end
    end
  end

  assign inval_req_o = inval_req_q;

  // register file
  assign inval_reg_clear = inval_state_q == INV_WAIT && (inval_done_i || !HasCache)
      && inval_from_reg_q;

  always_comb begin
    aborting = '0;
    jobs = '0;
    for (int t = 0; t < NumJobs; t++) begin
      if (in_use_q[t] && tag_abort_q[t]) begin
        aborting[tag_ring_q[t]] = 1'b1;
      end
      jobs = jobs + 3'(in_use_q[t]);
    end
  end

  // a ring disabled or aborted with its read-ahead in flight has no work left, so
  // idle also waits for every read on the descriptor and feature ports
  assign idle = in_use_q == '0 && !busy_q && ring_work == '0 && inval_state_q == INV_IDLE
      && !inval_reg && !req_valid_q && desc_idle_i && &feat_idle_i;

  abx_cmd_regs #(
      .FeatPorts(FeatPorts)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_en_i           (wr_en),
      .wr_addr_i         (wr_addr),
      .wr_data_i         (wr_data),
      .wr_mask_i         (wr_mask),
      .rd_addr_i         (rd_addr),
      .rd_capture_i      (rd_capture),
      .rd_data_o         (rd_data),
      .ring_base_lo_i    (ring_base_lo),
      .ring_base_hi_i    (ring_base_hi),
      .ring_size_i       (ring_size),
      .ring_enable_i     (ring_enable),
      .ring_prio_i       (ring_prio),
      .ring_tail_i       (ring_tail),
      .ring_head_i       (ring_head),
      .port1_active_i    (port1_active_i),
      .idle_i            (idle),
      .jobs_i            (jobs),
      .inval_busy_i      (inval_state_q != INV_IDLE),
      .inval_reg_busy_i  (inval_state_q != INV_IDLE && inval_from_reg_q),
      .inval_reg_clear_i (inval_reg_clear),
      .aborting_i        (aborting),
      .done_valid_i      (cpl_done_valid_i),
      .done_ok_i         (cpl_done_i.record_ok),
      .done_status_i     (cpl_done_i.status),
      .done_err_i        (cpl_done_i.err),
      .done_node_i       (cpl_done_i.err_node),
      .done_edge_i       (cpl_done_i.err_edge),
      .done_ring_i       (done_ctx.ring),
      .done_job_id_i     (done_ctx.job_id),
      .done_ring_index_i (done_ctx.ring_index),
      .done_irq_en_i     (done_ctx.irq_en),
      .done_fetch_error_i(done_ctx.fetch_error),
      .cnt_rd_idx_o      (cnt_rd_idx_o),
      .cnt_rd_data_i     (cnt_rd_data_i),
      .cnt_clear_o       (cnt_clear_o),
      .port1_enable_o    (port1_enable_o),
      .inval_reg_o       (inval_reg),
      .split_threshold_o (split_threshold_o),
      .cpl_base_o        (cpl_base_o),
      .cpl_size_log2_o   (cpl_size_log2_o),
      .cpl_size_ok_o     (cpl_size_ok),
      .cpl_mask_o        (cpl_mask),
      .cpl_cons_o        (cpl_cons),
      .cpl_reset_o       (cpl_reset),
      .cpl_hold_o        (cpl_hold),
      .abort_o           (abort_mask),
      .irq_o             (irq_o)
  );

  always_comb begin
    events_o = '0;
    events_o.active = in_use_q != '0;
  end

  `ABX_ASSERT_HANDSHAKE(DescReqHeld, desc_req_valid_o, desc_req_ready_i, desc_req_o)
  `ABX_ASSERT_HANDSHAKE(JobStartHeld, job_start_valid_o, job_start_ready_i, job_start_tag_o)
  `ABX_ASSERT_NEVER(DoneForFreeTag, cpl_done_valid_i && !in_use_q[done_tag])
  `ABX_ASSERT_NEVER(DispatchWithoutTag, dispatch_go && !tag_free)
  `ABX_ASSERT_NEVER(ProbeMeetsDispatch, probe_go && dispatch_go)
  `ABX_ASSERT_NEVER(StartOfProbe, start_valid_q && probe_q)
  `ABX_ASSERT_NEVER(
      FlaggedDispatchUnchecked,
      dispatch_go && (head_fence[pick] || head_inval[pick]) && ring_busy_q[pick] != '0 && !(head_checked[pick] && head_invalid[pick]))
  `ABX_ASSERT_NEVER(DoneMeetsDispatch, dispatch_go && cpl_done_valid_i && free_tag == done_tag)
  `ABX_ASSERT_NEVER(RspDestUnknown,
                    desc_rsp_valid_i && desc_rsp_i.dest[DescDestW-1:RingSlotW+2] != '0)
  `ABX_ASSERT_NEVER(CheckWhileIdle, check_valid && !busy_q)
  `ABX_ASSERT_NEVER(AbortOfFreeTag, |(job_abort_o & ~in_use_q))

endmodule
