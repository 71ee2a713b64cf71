`include "abx_assert.svh"

module abx_writeback
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    // output rows
    input  logic       out_valid_i,
    output logic       out_ready_o,
    input  out_piece_t out_i,

    // list records
    input  logic      list_valid_i,
    output logic      list_ready_o,
    input  list_rec_t list_i,

    // completion ring
    input  addr_t           cpl_base_i,
    input  logic      [4:0] cpl_size_log2_i,
    output logic            cpl_done_valid_o,
    output cpl_done_t       cpl_done_o,

    // counters
    input  events_t                   events_i,
    input  logic    [CounterIdxW-1:0] cnt_rd_idx_i,
    output logic    [           63:0] cnt_rd_data_o,
    input  logic                      cnt_clear_i,
    output events_t                   events_o,

    // output write manager
    output logic  [OutIdW-1:0] m_axi_awid_o,
    output addr_t              m_axi_awaddr_o,
    output logic  [       7:0] m_axi_awlen_o,
    output logic  [       2:0] m_axi_awsize_o,
    output logic  [       1:0] m_axi_awburst_o,
    output logic               m_axi_awlock_o,
    output logic  [       3:0] m_axi_awcache_o,
    output logic  [       2:0] m_axi_awprot_o,
    output logic  [       3:0] m_axi_awqos_o,
    output logic               m_axi_awvalid_o,
    input  logic               m_axi_awready_i,
    output line_t              m_axi_wdata_o,
    output logic  [      63:0] m_axi_wstrb_o,
    output logic               m_axi_wlast_o,
    output logic               m_axi_wvalid_o,
    input  logic               m_axi_wready_i,
    input  logic  [OutIdW-1:0] m_axi_bid_i,
    input  logic  [       1:0] m_axi_bresp_i,
    input  logic               m_axi_bvalid_i,
    output logic               m_axi_bready_o
);

  localparam int unsigned LineAddrW = AddrW - 6;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned LenW = $clog2(MaxBeats);
  localparam int unsigned BurstRowsW = 10;
  // specified burst limit
  localparam int unsigned RespDepth = 16;
  localparam int unsigned SchedDepth = 8;
  localparam int unsigned PendingW = 16;
  localparam int unsigned AgeW = 8;
  localparam int unsigned ListDepth = 4;

  typedef enum logic [1:0] {
    W_SEND   = 2'd0,
    W_DROP   = 2'd1,
    W_RECORD = 2'd2
  } w_kind_e;

  localparam int unsigned SchedW = 2 + LenW + JobTagW;
  localparam int unsigned RespW = 1 + JobTagW + BurstRowsW + 1 + 32;

  logic live_q;

  // list and pieces into the combiner
  logic head_valid;
  logic head_ready;
  list_rec_t head;
  logic head_job;
  logic rows_list_ready;
  logic rows_valid;
  logic rows_ready;
  out_piece_t rows_piece;
  logic rows_end_valid;
  job_tag_t rows_end_tag;
  err_e rows_end_err;
  node_t rows_end_node;
  edge_idx_t rows_end_edge;
  // parked job end fields
  typedef struct packed {
    job_tag_t tag;
    node_t node;
    status_e status;
    err_e err;
    node_t err_node;
    edge_idx_t err_edge;
  } parked_t;

  logic parked_q;
  parked_t parked_piece_q;
  out_piece_t parked_piece;
  logic front_valid;
  out_piece_t front;
  logic out_end;
  logic out_sample;
  logic out_allowed;
  logic out_take;
  logic park;
  out_piece_t norm_piece;
  logic piece_valid;
  logic piece_ready;
  out_piece_t piece;
  logic [$clog2(ListDepth+1)-1:0] unused_list_count;

  // combined lines
  logic line_valid;
  logic line_ready;
  logic line_end;
  job_tag_t line_tag;
  logic [LineAddrW-1:0] line_addr;
  line_t line_data;
  logic [LineBytes-1:0] line_strb;
  logic [5:0] line_rows;
  node_t line_node;
  logic line_mid;
  status_e end_status;
  err_e end_err;
  node_t end_node;
  edge_idx_t end_edge;
  logic end_take;

  // bursts
  logic burst_valid;
  logic burst_ready;
  logic burst_end;
  job_tag_t burst_tag;
  logic [LineAddrW-1:0] burst_line;
  logic [LenW-1:0] burst_len;
  logic [BurstRowsW-1:0] burst_rows;
  node_t burst_node;
  logic burst_mid;
  logic data_valid;
  logic data_ready;
  line_t data;
  logic [LineBytes-1:0] strb;

  // address channel
  logic aw_valid_q;
  logic [LineAddrW-1:0] aw_line_q;
  logic [LenW-1:0] aw_len_q;
  logic aw_free;
  logic burst_stopped;
  logic burst_drop;
  logic load_burst;
  logic load_record;
  logic drop_burst;
  logic pass_end;

  // write schedule and response queue
  logic sched_push;
  logic [SchedW-1:0] sched_push_data;
  logic sched_ready;
  logic sched_valid;
  logic sched_pop;
  logic [SchedW-1:0] sched_data;
  w_kind_e sched_kind;
  logic [LenW-1:0] sched_len;
  job_tag_t sched_tag;
  logic record_beat;
  logic [LenW-1:0] beat_q;

  logic resp_push;
  logic [RespW-1:0] resp_push_data;
  logic resp_ready;
  logic resp_valid;
  logic [RespW-1:0] resp_data;
  logic resp_record;
  job_tag_t resp_tag;
  logic [BurstRowsW-1:0] resp_rows;
  logic resp_mid;
  node_t resp_node;
  logic b_take;
  logic b_ok;

  // records awaiting responses
  logic recq_valid;
  logic recq_ready;
  job_tag_t recq_tag;
  logic rec_idle;
  logic [15:0] rec_cpl_index;
  line_t record_data;
  logic [15:0] cpl_mask;
  logic [LineAddrW-1:0] ring_line_q;
  logic [25:0] ring_upper_q;
  logic [15:0] ring_mask_q;
  logic [16:0] record_low;
  logic [LineAddrW-1:0] record_line;

  // rows written
  logic carry_ok_q;
  logic [BurstRowsW-1:0] rows_counted;
  logic [PendingW-1:0] rows_pending_q;
  logic [3:0] rows_drain;
  events_t events_q;

  logic [$clog2(NumJobs+1)-1:0] unused_record_count;
  logic [$clog2(SchedDepth+1)-1:0] unused_sched_count;
  logic [$clog2(RespDepth+1)-1:0] unused_resp_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  abx_fifo #(
      .Width($bits(list_rec_t)),
      .Depth(ListDepth)
  ) u_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(list_valid_i),
      .push_ready_o(list_ready_o),
      .push_data_i (list_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_ready),
      .pop_data_o  (head),
      .count_o     (unused_list_count)
  );

  assign head_job = head.kind == LIST_JOB;

  abx_writeback_rows u_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_ctx_i    (job_ctx_i),
      .job_abort_i  (job_abort_i),
      .list_valid_i (head_valid && !head_job),
      .list_ready_o (rows_list_ready),
      .list_i       (head),
      .piece_valid_o(rows_valid),
      .piece_ready_i(rows_ready),
      .piece_o      (rows_piece),
      .end_valid_o  (rows_end_valid),
      .end_tag_o    (rows_end_tag),
      .end_err_o    (rows_end_err),
      .end_node_o   (rows_end_node),
      .end_edge_o   (rows_end_edge),
      .end_done_i   (out_take && out_end && out_sample)
  );

  // a job end waits for its list record (LIST_JOB, or LIST_END for a SAMPLE
  // job). it waits in a register so that the ready to normalization comes from flops.
  assign front_valid = parked_q || out_valid_i;
  always_comb begin
    parked_piece = '0;
    parked_piece.kind = OUT_JOB_END;
    parked_piece.tag = parked_piece_q.tag;
    parked_piece.node = parked_piece_q.node;
    parked_piece.status = parked_piece_q.status;
    parked_piece.err = parked_piece_q.err;
    parked_piece.err_node = parked_piece_q.err_node;
    parked_piece.err_edge = parked_piece_q.err_edge;
  end

  assign front = parked_q ? parked_piece : out_i;
  assign out_end = front_valid && front.kind == OUT_JOB_END;
  assign out_sample = job_ctx_i[front.tag].sampled && job_ctx_i[front.tag].op == OP_SAMPLE;
  assign out_allowed = !out_end || (out_sample ? rows_end_valid : head_valid && head_job);

  always_comb begin
    norm_piece = front;
    if (out_end && out_sample && rows_end_err != ERR_NONE) begin
      norm_piece.status   = STATUS_ERROR;
      norm_piece.err      = rows_end_err;
      norm_piece.err_node = rows_end_node;
      norm_piece.err_edge = rows_end_edge;
    end
  end

  // sampled rows first
  assign piece_valid = rows_valid || (front_valid && out_allowed);
  assign piece = rows_valid ? rows_piece : norm_piece;
  assign rows_ready = piece_ready;
  assign out_ready_o = piece_ready && !rows_valid && !parked_q;
  assign out_take = front_valid && out_allowed && !rows_valid && piece_ready;
  assign park = !parked_q && out_valid_i && out_ready_o && !out_allowed;
  assign head_ready = head_job ? out_take && out_end && !out_sample : rows_list_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= 1'b0;
    end else if (park) begin
      parked_q <= 1'b1;
    end else if (out_take) begin
      parked_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      parked_piece_q <= '{
          tag: out_i.tag,
          node: out_i.node,
          status: out_i.status,
          err: out_i.err,
          err_node: out_i.err_node,
          err_edge: out_i.err_edge
      };
    end
  end

  abx_writeback_combine u_combine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_ctx_i   (job_ctx_i),
      .out_valid_i (piece_valid),
      .out_ready_o (piece_ready),
      .out_i       (piece),
      .line_valid_o(line_valid),
      .line_ready_i(line_ready),
      .line_end_o  (line_end),
      .line_tag_o  (line_tag),
      .line_addr_o (line_addr),
      .line_data_o (line_data),
      .line_strb_o (line_strb),
      .line_rows_o (line_rows),
      .line_node_o (line_node),
      .line_mid_o  (line_mid),
      .end_status_o(end_status),
      .end_err_o   (end_err),
      .end_node_o  (end_node),
      .end_edge_o  (end_edge)
  );

  abx_writeback_burst #(
      .MaxBeats(MaxBeats)
  ) u_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .line_valid_i (line_valid),
      .line_ready_o (line_ready),
      .line_end_i   (line_end),
      .line_tag_i   (line_tag),
      .line_addr_i  (line_addr),
      .line_data_i  (line_data),
      .line_strb_i  (line_strb),
      .line_rows_i  (line_rows),
      .line_node_i  (line_node),
      .line_mid_i   (line_mid),
      .burst_valid_o(burst_valid),
      .burst_ready_i(burst_ready),
      .burst_end_o  (burst_end),
      .burst_tag_o  (burst_tag),
      .burst_line_o (burst_line),
      .burst_len_o  (burst_len),
      .burst_rows_o (burst_rows),
      .burst_node_o (burst_node),
      .burst_mid_o  (burst_mid),
      .data_valid_o (data_valid),
      .data_ready_i (data_ready),
      .data_o       (data),
      .strb_o       (strb)
  );

  abx_writeback_counters u_counters (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i (events_i),
      .rd_idx_i (cnt_rd_idx_i),
      .rd_data_o(cnt_rd_data_o),
      .clear_i  (cnt_clear_i)
  );

  abx_writeback_jobs #(
      .RespDepth(RespDepth)
  ) u_jobs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx_i),
      .job_abort_i       (job_abort_i),
      .end_take_i        (end_take),
      .end_tag_i         (line_tag),
      .end_status_i      (end_status),
      .end_err_i         (end_err),
      .end_node_i        (end_node),
      .end_edge_i        (end_edge),
      .load_burst_i      (load_burst),
      .burst_tag_i       (burst_tag),
      .burst_stopped_o   (burst_stopped),
      .b_take_i          (b_take),
      .resp_record_i     (resp_record),
      .resp_tag_i        (resp_tag),
      .b_ok_i            (b_ok),
      .resp_node_i       (resp_node),
      .rows_counted_i    (rows_counted),
      .load_record_i     (load_record),
      .record_tag_i      (recq_tag),
      .record_idle_o     (rec_idle),
      .record_cpl_index_o(rec_cpl_index),
      .beat_record_i     (record_beat),
      .beat_tag_i        (sched_tag),
      .record_data_o     (record_data),
      .cpl_done_valid_o  (cpl_done_valid_o),
      .cpl_done_o        (cpl_done_o)
  );

  assign end_take = line_valid && line_ready && line_end;
  assign record_beat = sched_valid && sched_kind == W_RECORD;

  // job end queue
  abx_fifo #(
      .Width(JobTagW),
      .Depth(NumJobs)
  ) u_records (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pass_end),
      .push_ready_o(recq_ready),
      .push_data_i (burst_tag),
      .pop_valid_o (recq_valid),
      .pop_ready_i (load_record),
      .pop_data_o  (recq_tag),
      .count_o     (unused_record_count)
  );

  // address stage
  assign aw_free = !aw_valid_q || m_axi_awready_i;
  // an error response drops the job's next burst in the cycle it arrives, so
  // that no AW of the job is raised after it
  assign burst_drop = burst_stopped || (b_take && !resp_record && !b_ok && resp_tag == burst_tag);

  assign load_record = recq_valid && rec_idle && rows_pending_q == '0 && aw_free && resp_ready
      && sched_ready;
  assign pass_end = !load_record && burst_valid && burst_end;
  assign drop_burst = !load_record && burst_valid && !burst_end && burst_drop && sched_ready;
  assign load_burst = !load_record && burst_valid && !burst_end && !burst_drop && aw_free
      && resp_ready && sched_ready;
  assign burst_ready = pass_end || drop_burst || load_burst;

  assign cpl_mask = 16'(~(17'h1ffff << cpl_size_log2_i));

  // ring base and slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_line_q  <= '0;
      ring_upper_q <= '0;
      ring_mask_q  <= '0;
    end else begin
      ring_line_q  <= cpl_base_i[AddrW-1:6];
      ring_upper_q <= cpl_base_i[AddrW-1:22] + 26'd1;
      ring_mask_q  <= cpl_mask;
    end
  end

  assign record_low = {1'b0, ring_line_q[15:0]} + 17'(rec_cpl_index & ring_mask_q);
  assign record_line = {
    record_low[16] ? ring_upper_q : ring_line_q[LineAddrW-1:16], record_low[15:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_line_q  <= '0;
      aw_len_q   <= '0;
    end else begin
      if (load_record) begin
        aw_valid_q <= 1'b1;
        aw_line_q  <= record_line;
        aw_len_q   <= '0;
      end else if (load_burst) begin
        aw_valid_q <= 1'b1;
        aw_line_q  <= burst_line;
        aw_len_q   <= burst_len;
      end else if (m_axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = {aw_line_q, 6'b0};
  assign m_axi_awlen_o = 8'(aw_len_q);
  assign m_axi_awsize_o = 3'd6;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awqos_o = 4'd0;
  assign m_axi_awvalid_o = aw_valid_q;

  // address-order write schedule
  always_comb begin
    sched_push = 1'b0;
    sched_push_data = '0;
    if (load_record) begin
      sched_push = 1'b1;
      sched_push_data = {W_RECORD, LenW'(0), recq_tag};
    end else if (load_burst) begin
      sched_push = 1'b1;
      sched_push_data = {W_SEND, burst_len, burst_tag};
    end else if (drop_burst) begin
      sched_push = 1'b1;
      sched_push_data = {W_DROP, burst_len, burst_tag};
    end
  end

  abx_fifo #(
      .Width(SchedW),
      .Depth(SchedDepth)
  ) u_sched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(sched_push),
      .push_ready_o(sched_ready),
      .push_data_i (sched_push_data),
      .pop_valid_o (sched_valid),
      .pop_ready_i (sched_pop),
      .pop_data_o  (sched_data),
      .count_o     (unused_sched_count)
  );

  assign sched_kind = w_kind_e'(sched_data[SchedW-1-:2]);
  assign sched_len  = sched_data[JobTagW+:LenW];
  assign sched_tag  = sched_data[JobTagW-1:0];

  // data stage
  always_comb begin
    m_axi_wvalid_o = 1'b0;
    m_axi_wdata_o = data;
    m_axi_wstrb_o = strb;
    m_axi_wlast_o = beat_q == sched_len;
    data_ready = 1'b0;
    sched_pop = 1'b0;
    if (sched_valid) begin
      case (sched_kind)
        W_SEND: begin
          m_axi_wvalid_o = data_valid;
          data_ready = m_axi_wready_i;
          sched_pop = data_valid && m_axi_wready_i && beat_q == sched_len;
        end
        W_DROP: begin
          data_ready = 1'b1;
          sched_pop  = data_valid && beat_q == sched_len;
        end
        W_RECORD: begin
          m_axi_wvalid_o = 1'b1;
          m_axi_wdata_o = record_data;
          m_axi_wstrb_o = '1;
          m_axi_wlast_o = 1'b1;
          sched_pop = m_axi_wready_i;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (sched_pop) begin
      beat_q <= '0;
    end else if (sched_valid && data_valid && data_ready && sched_kind != W_RECORD) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // every burst uses ID 0, so responses return in issue order
  assign resp_push = load_record || load_burst;
  assign resp_push_data = load_record ? {1'b1, recq_tag, BurstRowsW'(0), 1'b0, 32'd0}
      : {1'b0, burst_tag, burst_rows, burst_mid, burst_node};

  abx_fifo #(
      .Width(RespW),
      .Depth(RespDepth)
  ) u_resp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(resp_push),
      .push_ready_o(resp_ready),
      .push_data_i (resp_push_data),
      .pop_valid_o (resp_valid),
      .pop_ready_i (b_take),
      .pop_data_o  (resp_data),
      .count_o     (unused_resp_count)
  );

  assign {resp_record, resp_tag, resp_rows, resp_mid, resp_node} = resp_data;
  assign m_axi_bready_o = live_q;
  assign b_take = m_axi_bvalid_i && m_axi_bready_o;
  assign b_ok = m_axi_bresp_i == 2'b00;

  // only the first row of a burst can have begun in an earlier burst, and
  // carry_ok holds whether those earlier bursts were all OKAY
  always_comb begin
    rows_counted = '0;
    if (b_ok) begin
      rows_counted = resp_rows;
      if (resp_mid && resp_rows != '0 && !carry_ok_q) begin
        rows_counted = resp_rows - 1'b1;
      end
    end
  end

  assign rows_drain = (rows_pending_q > PendingW'(15)) ? 4'd15 : 4'(rows_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_ok_q     <= 1'b1;
      rows_pending_q <= '0;
      events_q       <= '0;
    end else begin
      if (b_take && !resp_record) begin
        carry_ok_q <= (!resp_mid || resp_rows != '0) ? b_ok : carry_ok_q && b_ok;
      end

      rows_pending_q <= rows_pending_q + PendingW'(b_take && !resp_record ? rows_counted : '0)
          - PendingW'(rows_drain);
      events_q <= '0;
      events_q.rows <= rows_drain;
    end
  end

  assign events_o = events_q;

  // aligned base
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid_i, cpl_base_i[5:0]};

  // list against job ends
  `ABX_ASSERT_HANDSHAKE(ListInHeld, list_valid_i, list_ready_o, list_i)
  `ABX_ASSERT_IMPLIES(JobEndMeetsListJob, out_take && out_end && !out_sample,
                      head_valid && head_job && head.tag == front.tag)
  `ABX_ASSERT_IMPLIES(SampleEndAfterListEnd, out_take && out_end && out_sample,
                      rows_end_valid && rows_end_tag == front.tag)
  `ABX_ASSERT_IMPLIES(ListJobNotSample, list_valid_i && list_i.kind == LIST_JOB,
                      !(job_ctx_i[list_i.tag].sampled && job_ctx_i[list_i.tag].op == OP_SAMPLE))
  `ABX_ASSERT_IMPLIES(ListRecordsOfSample, list_valid_i && list_i.kind != LIST_JOB,
                      job_ctx_i[list_i.tag].sampled && job_ctx_i[list_i.tag].op == OP_SAMPLE)
  `ABX_ASSERT_NEVER(RowSourcesMeet, rows_valid && front_valid && !out_end)
  `ABX_ASSERT_IMPLIES(ParkOnlyJobEnds, park, out_end)

`ifndef SYNTHESIS
  logic [NumJobs-1:0][AgeW-1:0] abort_age_q;
  logic [NumJobs-1:0][LineAddrW-1:0] last_line_q;
  logic [NumJobs-1:0] wrote_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_age_q <= '0;
      last_line_q <= '0;
      wrote_q     <= '0;
    end else begin
      for (int t = 0; t < NumJobs; t++) begin
        if (!job_abort_i[t]) begin
          abort_age_q[t] <= '0;
        end else if (abort_age_q[t] != '1) begin
          abort_age_q[t] <= abort_age_q[t] + 1'b1;
        end
        if (cpl_done_valid_o && cpl_done_o.tag == job_tag_t'(t)) begin
          wrote_q[t] <= 1'b0;
        end else if (load_burst && burst_tag == job_tag_t'(t)) begin
          wrote_q[t]     <= 1'b1;
          last_line_q[t] <= burst_line + LineAddrW'(burst_len);
        end
      end
    end
  end

  `ABX_ASSERT_NEVER(WriteAfterAbortDrain,
                    load_burst && abort_age_q[burst_tag] > AgeW'(AbortDrainCycles))
  `ABX_ASSERT_NEVER(LineWrittenTwice,
                    load_burst && wrote_q[burst_tag] && burst_line <= last_line_q[burst_tag])
  `ABX_ASSERT_NEVER(RecordQueueFull, pass_end && !recq_ready)
  `ABX_ASSERT_NEVER(BurstCrossesPage, load_burst && 7'(burst_line[5:0]) + 7'(burst_len) > 7'd63)
  `ABX_ASSERT_NEVER(ResponseWithoutBurst, m_axi_bvalid_i && !resp_valid)
  `ABX_ASSERT_HANDSHAKE(AwHeld, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `ABX_ASSERT_HANDSHAKE(WHeld, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                m_axi_wlast_o})
  `ABX_ASSERT_NEVER(PendingOverflow, rows_pending_q > PendingW'(60000))

`endif

endmodule
