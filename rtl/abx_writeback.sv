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
  // one response entry per burst outstanding, the specification's limit
  localparam int unsigned RespDepth = 16;
  localparam int unsigned SchedDepth = 8;
  localparam int unsigned OutstandingW = $clog2(RespDepth + 1);
  localparam int unsigned PendingW = 16;
  localparam int unsigned AgeW = 8;

  typedef enum logic [1:0] {
    W_SEND   = 2'd0,
    W_DROP   = 2'd1,
    W_RECORD = 2'd2
  } w_kind_e;

  localparam int unsigned SchedW = 2 + LenW + JobTagW;
  localparam int unsigned RespW = 1 + JobTagW + BurstRowsW + 1 + 32;

  logic live_q;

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

  // records waiting for the responses of their job
  logic recq_valid;
  logic recq_ready;
  job_tag_t recq_tag;
  logic [15:0] rec_cpl_index;
  logic rec_fetch_error;
  logic rec_invalid;
  status_e rec_status;
  err_e rec_err;
  node_t rec_node;
  edge_idx_t rec_edge;
  line_t record_data;
  logic [15:0] w_job_id;
  logic [1:0] w_ring;
  logic [15:0] w_ring_index;
  logic [BadBits-1:0] w_bad;
  logic [15:0] cpl_mask;
  logic [LineAddrW-1:0] ring_line_q;
  logic [25:0] ring_upper_q;
  logic [15:0] ring_mask_q;
  logic [16:0] record_low;
  logic [LineAddrW-1:0] record_line;

  // record fields of each job's context
  typedef struct packed {
    logic [15:0] job_id;
    logic [1:0] ring;
    logic [15:0] ring_index;
    logic [15:0] cpl_index;
    logic [BadBits-1:0] bad;
    logic invalid;
    logic fetch_error;
  } record_ctx_t;

  function automatic record_ctx_t record_ctx_of(input job_ctx_t ctx);
    record_ctx_t fields;
    fields.job_id = ctx.job_id;
    fields.ring = ctx.ring;
    fields.ring_index = ctx.ring_index;
    fields.cpl_index = ctx.cpl_index;
    fields.bad = ctx.bad;
    fields.invalid = ctx.invalid;
    fields.fetch_error = ctx.fetch_error;
    return fields;
  endfunction

  record_ctx_t [NumJobs-1:0] record_ctx_q;

  // per-job state
  logic [NumJobs-1:0] abort_seen_q;
  logic [NumJobs-1:0] wr_err_q;
  node_t [NumJobs-1:0] wr_err_node_q;
  logic [NumJobs-1:0][31:0] rows_q;
  logic [NumJobs-1:0][OutstandingW-1:0] outstanding_q;
  status_e [NumJobs-1:0] end_status_q;
  err_e [NumJobs-1:0] end_err_q;
  node_t [NumJobs-1:0] end_node_q;
  edge_idx_t [NumJobs-1:0] end_edge_q;
  status_e [NumJobs-1:0] rec_status_q;
  err_e [NumJobs-1:0] rec_err_q;
  node_t [NumJobs-1:0] rec_node_q;
  edge_idx_t [NumJobs-1:0] rec_edge_q;
  logic [NumJobs-1:0][31:0] rec_rows_q;
  logic [NumJobs-1:0] rec_sent_q;

  // rows written
  logic carry_ok_q;
  logic [BurstRowsW-1:0] rows_counted;
  logic [PendingW-1:0] rows_pending_q;
  logic [3:0] rows_drain;
  events_t events_q;

  logic cpl_done_valid_q;
  cpl_done_t cpl_done_q;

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

  abx_writeback_combine u_combine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_ctx_i   (job_ctx_i),
      .out_valid_i (out_valid_i),
      .out_ready_o (out_ready_o),
      .out_i       (out_i),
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

  // job ends queue up for their records, which follow every response of the job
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

  // address stage: one burst, drop, job end or record per cycle
  assign aw_free = !aw_valid_q || m_axi_awready_i;
  // an error response drops the job's next burst in the cycle it arrives, so
  // that no AW of the job is raised after it.
  assign burst_drop = abort_seen_q[burst_tag] || job_abort_i[burst_tag] || wr_err_q[burst_tag]
      || (b_take && !resp_record && !b_ok && resp_tag == burst_tag);

  assign load_record = recq_valid && outstanding_q[recq_tag] == '0 && rows_pending_q == '0
      && aw_free && resp_ready && sched_ready;
  assign pass_end = !load_record && burst_valid && burst_end;
  assign drop_burst = !load_record && burst_valid && !burst_end && burst_drop && sched_ready;
  assign load_burst = !load_record && burst_valid && !burst_end && !burst_drop && aw_free
      && resp_ready && sched_ready;
  assign burst_ready = pass_end || drop_burst || load_burst;

  // the record reads a registered copy of its job's context, so no path runs
  // from the context to the W channel. a context is written before its job
  // starts and holds until the job's completion frees the tag, and a record
  // comes long after the start, so the copy is always current here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_ctx_q <= '0;
    end else begin
      for (int job = 0; job < NumJobs; job++) begin
        record_ctx_q[job] <= record_ctx_of(job_ctx_i[job]);
      end
    end
  end

  assign rec_cpl_index = record_ctx_q[recq_tag].cpl_index;
  assign rec_fetch_error = record_ctx_q[recq_tag].fetch_error;
  assign rec_invalid = record_ctx_q[recq_tag].invalid;
  assign cpl_mask = 16'(~(17'h1ffff << cpl_size_log2_i));

  // the ring base, its upper part plus one and the slot mask are taken a cycle
  // late from flops, which is safe because they change only while idle; the
  // index is added to the low 16 bits, and the carry picks the upper part, so
  // that the record path holds no 42-bit carry chain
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
  assign m_axi_awcache_o = 4'b0010;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awqos_o = 4'd0;
  assign m_axi_awvalid_o = aw_valid_q;

  // record status, first match wins
  always_comb begin
    rec_status = STATUS_OK;
    rec_err = ERR_NONE;
    rec_node = '0;
    rec_edge = '0;
    if (rec_fetch_error) begin
      rec_status = STATUS_ERROR;
      rec_err = ERR_DESC_FETCH;
    end else if (rec_invalid) begin
      rec_status = STATUS_INVALID;
      rec_err = ERR_DESC_CHECK;
    end else if (wr_err_q[recq_tag]) begin
      rec_status = STATUS_ERROR;
      rec_err = ERR_OUT_WRITE;
      rec_node = wr_err_node_q[recq_tag];
    end else if (end_status_q[recq_tag] != STATUS_OK) begin
      rec_status = end_status_q[recq_tag];
      rec_err = end_err_q[recq_tag];
      rec_node = end_node_q[recq_tag];
      rec_edge = end_edge_q[recq_tag];
    end else if (abort_seen_q[recq_tag] || job_abort_i[recq_tag]) begin
      rec_status = STATUS_ABORTED;
      rec_err = ERR_ABORT;
    end
  end

  // write schedule, in address order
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
  assign sched_len = sched_data[JobTagW+:LenW];
  assign sched_tag = sched_data[JobTagW-1:0];

  // data stage
  assign w_job_id = record_ctx_q[sched_tag].job_id;
  assign w_ring = record_ctx_q[sched_tag].ring;
  assign w_ring_index = record_ctx_q[sched_tag].ring_index;
  assign w_bad = record_ctx_q[sched_tag].bad;
  always_comb begin
    record_data = '0;
    record_data[15:0] = w_job_id;
    record_data[17:16] = w_ring;
    record_data[23:20] = rec_status_q[sched_tag];
    record_data[31:24] = rec_err_q[sched_tag];
    record_data[47:32] = w_ring_index;
    record_data[95:64] = rec_node_q[sched_tag];
    record_data[127:96] = rec_edge_q[sched_tag];
    record_data[159:128] = rec_rows_q[sched_tag];
    record_data[160+:BadBits] = w_bad;
  end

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

  // write responses return in issue order, since every burst uses ID 0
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
  assign b_ok = !m_axi_bresp_i[1];

  // a row counts when every burst holding one of its bytes was answered OKAY.
  // only the first row of a burst can have begun in an earlier burst, and
  // carry_ok holds whether those earlier bursts were all OKAY.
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
      carry_ok_q       <= 1'b1;
      rows_pending_q   <= '0;
      events_q         <= '0;
      abort_seen_q     <= '0;
      wr_err_q         <= '0;
      wr_err_node_q    <= '0;
      rows_q           <= '0;
      outstanding_q    <= '0;
      end_status_q     <= '{default: STATUS_OK};
      end_err_q        <= '{default: ERR_NONE};
      end_node_q       <= '0;
      end_edge_q       <= '0;
      rec_status_q     <= '{default: STATUS_OK};
      rec_err_q        <= '{default: ERR_NONE};
      rec_node_q       <= '0;
      rec_edge_q       <= '0;
      rec_rows_q       <= '0;
      rec_sent_q       <= '0;
      cpl_done_valid_q <= 1'b0;
      cpl_done_q       <= '0;
    end else begin
      cpl_done_valid_q <= 1'b0;

      if (b_take && !resp_record) begin
        carry_ok_q <= (!resp_mid || resp_rows != '0) ? b_ok : carry_ok_q && b_ok;
      end

      rows_pending_q <= rows_pending_q + PendingW'(b_take && !resp_record ? rows_counted : '0)
          - PendingW'(rows_drain);
      events_q <= '0;
      events_q.rows <= rows_drain;

      for (int t = 0; t < NumJobs; t++) begin
        // the tag's abort input stays high for one cycle after cpl_done, so the
        // state of a finished job is cleared in the cycle cpl_done is shown.
        if (cpl_done_valid_q && cpl_done_q.tag == job_tag_t'(t)) begin
          abort_seen_q[t]  <= 1'b0;
          wr_err_q[t]      <= 1'b0;
          wr_err_node_q[t] <= '0;
          rows_q[t]        <= '0;
          end_status_q[t]  <= STATUS_OK;
          end_err_q[t]     <= ERR_NONE;
          end_node_q[t]    <= '0;
          end_edge_q[t]    <= '0;
          rec_sent_q[t]    <= 1'b0;
        end else begin
          if (job_abort_i[t]) begin
            abort_seen_q[t] <= 1'b1;
          end
          if (b_take && !resp_record && resp_tag == job_tag_t'(t)) begin
            rows_q[t] <= rows_q[t] + 32'(rows_counted);
            if (!b_ok && !wr_err_q[t]) begin
              wr_err_q[t]      <= 1'b1;
              wr_err_node_q[t] <= resp_node;
            end
          end
          if (line_valid && line_ready && line_end && line_tag == job_tag_t'(t)) begin
            end_status_q[t] <= end_status;
            end_err_q[t]    <= end_err;
            end_node_q[t]   <= end_node;
            end_edge_q[t]   <= end_edge;
          end
          if (load_record && recq_tag == job_tag_t'(t)) begin
            rec_sent_q[t]   <= 1'b1;
            rec_status_q[t] <= rec_status;
            rec_err_q[t]    <= rec_err;
            rec_node_q[t]   <= rec_node;
            rec_edge_q[t]   <= rec_edge;
            rec_rows_q[t]   <= (rec_fetch_error || rec_invalid) ? '0 : rows_q[t];
          end
        end

        outstanding_q[t] <= outstanding_q[t]
            + OutstandingW'(load_burst && burst_tag == job_tag_t'(t))
            - OutstandingW'(b_take && !resp_record && resp_tag == job_tag_t'(t));
      end

      if (b_take && resp_record) begin
        cpl_done_valid_q        <= 1'b1;
        cpl_done_q.tag          <= resp_tag;
        cpl_done_q.record_ok    <= b_ok;
        cpl_done_q.status       <= rec_status_q[resp_tag];
        cpl_done_q.err          <= rec_err_q[resp_tag];
        cpl_done_q.err_node     <= rec_node_q[resp_tag];
        cpl_done_q.err_edge     <= rec_edge_q[resp_tag];
        cpl_done_q.rows_written <= rec_rows_q[resp_tag];
      end
    end
  end

  assign cpl_done_valid_o = cpl_done_valid_q;
  assign cpl_done_o = cpl_done_q;
  assign events_o = events_q;

  // the ring base is line aligned, and OKAY and EXOKAY count alike
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid_i, m_axi_bresp_i[0], cpl_base_i[5:0]};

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
        if (cpl_done_valid_q && cpl_done_q.tag == job_tag_t'(t)) begin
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
  `ABX_ASSERT_NEVER(TwoRecords, load_record && rec_sent_q[recq_tag])
  `ABX_ASSERT_NEVER(RecordQueueFull, pass_end && !recq_ready)
  `ABX_ASSERT_NEVER(BurstCrossesPage, load_burst && 7'(burst_line[5:0]) + 7'(burst_len) > 7'd63)
  `ABX_ASSERT_NEVER(ResponseWithoutBurst, m_axi_bvalid_i && !resp_valid)
  `ABX_ASSERT_HANDSHAKE(AwHeld, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `ABX_ASSERT_HANDSHAKE(WHeld, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                m_axi_wlast_o})
  `ABX_ASSERT_NEVER(PendingOverflow, rows_pending_q > PendingW'(60000))

  // the copies read by a record must match the live context
  logic load_ctx_current;
  logic beat_ctx_current;

  assign load_ctx_current = record_ctx_q[recq_tag] == record_ctx_of(job_ctx_i[recq_tag]);
  assign beat_ctx_current = record_ctx_q[sched_tag] == record_ctx_of(job_ctx_i[sched_tag]);

  `ABX_ASSERT_IMPLIES(RecordLoadCopyCurrent, load_record, load_ctx_current)
  `ABX_ASSERT_IMPLIES(RecordBeatCopyCurrent, sched_valid && sched_kind == W_RECORD,
                      beat_ctx_current)
`endif

endmodule
