`include "abx_assert.svh"

module abx_writeback_jobs
  import abx_pkg::*;
#(
    parameter  int unsigned RespDepth    = 16,
    localparam int unsigned OutstandingW = $clog2(RespDepth + 1),
    localparam int unsigned BurstRowsW   = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    // combiner job ends
    input logic      end_take_i,
    input job_tag_t  end_tag_i,
    input status_e   end_status_i,
    input err_e      end_err_i,
    input node_t     end_node_i,
    input edge_idx_t end_edge_i,

    // address stage bursts
    input  logic     load_burst_i,
    input  job_tag_t burst_tag_i,
    output logic     burst_stopped_o,

    // write responses
    input logic                      b_take_i,
    input logic                      resp_record_i,
    input job_tag_t                  resp_tag_i,
    input logic                      b_ok_i,
    input node_t                     resp_node_i,
    input logic     [BurstRowsW-1:0] rows_counted_i,

    // address stage record
    input  logic            load_record_i,
    input  job_tag_t        record_tag_i,
    output logic            record_idle_o,
    output logic     [15:0] record_cpl_index_o,

    // record beat
    input  logic     beat_record_i,
    input  job_tag_t beat_tag_i,
    output line_t    record_data_o,

    output logic      cpl_done_valid_o,
    output cpl_done_t cpl_done_o
);

  // record context fields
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

  logic rec_fetch_error;
  logic rec_invalid;
  status_e rec_status;
  err_e rec_err;
  node_t rec_node;
  edge_idx_t rec_edge;
  logic [15:0] w_job_id;
  logic [1:0] w_ring;
  logic [15:0] w_ring_index;
  logic [BadBits-1:0] w_bad;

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

  logic cpl_done_valid_q;
  cpl_done_t cpl_done_q;

  assign burst_stopped_o = abort_seen_q[burst_tag_i] || job_abort_i[burst_tag_i]
      || wr_err_q[burst_tag_i];
  assign record_idle_o = outstanding_q[record_tag_i] == '0;

  // the registered copy is always current, because a context holds from
  // before its job starts until completion frees the tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_ctx_q <= '0;
    end else begin
      for (int job = 0; job < NumJobs; job++) begin
        record_ctx_q[job] <= record_ctx_of(job_ctx_i[job]);
      end
    end
  end

  assign record_cpl_index_o = record_ctx_q[record_tag_i].cpl_index;
  assign rec_fetch_error = record_ctx_q[record_tag_i].fetch_error;
  assign rec_invalid = record_ctx_q[record_tag_i].invalid;

  // record status priority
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
    end else if (wr_err_q[record_tag_i]) begin
      rec_status = STATUS_ERROR;
      rec_err = ERR_OUT_WRITE;
      rec_node = wr_err_node_q[record_tag_i];
    end else if (end_status_q[record_tag_i] != STATUS_OK) begin
      rec_status = end_status_q[record_tag_i];
      rec_err = end_err_q[record_tag_i];
      rec_node = end_node_q[record_tag_i];
      rec_edge = end_edge_q[record_tag_i];
    end else if (abort_seen_q[record_tag_i] || job_abort_i[record_tag_i]) begin
      rec_status = STATUS_ABORTED;
      rec_err = ERR_ABORT;
    end
  end

  // record beat
  assign w_job_id = record_ctx_q[beat_tag_i].job_id;
  assign w_ring = record_ctx_q[beat_tag_i].ring;
  assign w_ring_index = record_ctx_q[beat_tag_i].ring_index;
  assign w_bad = record_ctx_q[beat_tag_i].bad;
  always_comb begin
    record_data_o = '0;
    record_data_o[15:0] = w_job_id;
    record_data_o[17:16] = w_ring;
    record_data_o[23:20] = rec_status_q[beat_tag_i];
    record_data_o[31:24] = rec_err_q[beat_tag_i];
    record_data_o[47:32] = w_ring_index;
    record_data_o[95:64] = rec_node_q[beat_tag_i];
    record_data_o[127:96] = rec_edge_q[beat_tag_i];
    record_data_o[159:128] = rec_rows_q[beat_tag_i];
    record_data_o[160+:BadBits] = w_bad;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

      for (int t = 0; t < NumJobs; t++) begin
        // the tag's abort input stays high for one cycle after cpl_done, so the
        // state of a finished job is cleared in the cycle cpl_done is shown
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
          if (b_take_i && !resp_record_i && resp_tag_i == job_tag_t'(t)) begin
            rows_q[t] <= rows_q[t] + 32'(rows_counted_i);
            if (!b_ok_i && !wr_err_q[t]) begin
              wr_err_q[t]      <= 1'b1;
              wr_err_node_q[t] <= resp_node_i;
            end
          end
          if (end_take_i && end_tag_i == job_tag_t'(t)) begin
            end_status_q[t] <= end_status_i;
            end_err_q[t]    <= end_err_i;
            end_node_q[t]   <= end_node_i;
            end_edge_q[t]   <= end_edge_i;
          end
          if (load_record_i && record_tag_i == job_tag_t'(t)) begin
            rec_sent_q[t]   <= 1'b1;
            rec_status_q[t] <= rec_status;
            rec_err_q[t]    <= rec_err;
            rec_node_q[t]   <= rec_node;
            rec_edge_q[t]   <= rec_edge;
            rec_rows_q[t]   <= (rec_fetch_error || rec_invalid) ? '0 : rows_q[t];
          end
        end

        outstanding_q[t] <= outstanding_q[t]
            + OutstandingW'(load_burst_i && burst_tag_i == job_tag_t'(t))
            - OutstandingW'(b_take_i && !resp_record_i && resp_tag_i == job_tag_t'(t));
      end

      if (b_take_i && resp_record_i) begin
        cpl_done_valid_q        <= 1'b1;
        cpl_done_q.tag          <= resp_tag_i;
        cpl_done_q.record_ok    <= b_ok_i;
        cpl_done_q.status       <= rec_status_q[resp_tag_i];
        cpl_done_q.err          <= rec_err_q[resp_tag_i];
        cpl_done_q.err_node     <= rec_node_q[resp_tag_i];
        cpl_done_q.err_edge     <= rec_edge_q[resp_tag_i];
        cpl_done_q.rows_written <= rec_rows_q[resp_tag_i];
      end
    end
  end

  assign cpl_done_valid_o = cpl_done_valid_q;
  assign cpl_done_o = cpl_done_q;

  `ABX_ASSERT_NEVER(TwoRecords, load_record_i && rec_sent_q[record_tag_i])
  `ABX_ASSERT_NEVER(ResponseWithoutOutstanding,
                    b_take_i && !resp_record_i && outstanding_q[resp_tag_i] == '0)

`ifndef SYNTHESIS
  // copies match live context
  logic load_ctx_current;
  logic beat_ctx_current;

  assign load_ctx_current = record_ctx_q[record_tag_i] == record_ctx_of(job_ctx_i[record_tag_i]);
  assign beat_ctx_current = record_ctx_q[beat_tag_i] == record_ctx_of(job_ctx_i[beat_tag_i]);

  `ABX_ASSERT_IMPLIES(RecordLoadCopyCurrent, load_record_i, load_ctx_current)
  `ABX_ASSERT_IMPLIES(RecordBeatCopyCurrent, beat_record_i, beat_ctx_current)

  // response queue bound
  logic [7:0] outstanding_total;

  always_comb begin
    outstanding_total = '0;
    for (int t = 0; t < NumJobs; t++) begin
      outstanding_total = outstanding_total + 8'(outstanding_q[t]);
    end
  end

  `ABX_ASSERT_NEVER(OutstandingPastDepth, outstanding_total > 8'(RespDepth))
`endif

  // check-only input
  logic unused_beat_record;
  assign unused_beat_record = beat_record_i;

endmodule
