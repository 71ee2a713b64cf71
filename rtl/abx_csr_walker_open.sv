`include "abx_assert.svh"

module abx_csr_walker_open
  import abx_pkg::*;
#(
    parameter  int unsigned BufLines      = 16,
    parameter  int unsigned JobQueueDepth = 4,
    localparam int unsigned BufIdxW       = $clog2(BufLines)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumJobs-1:0] job_abort_i,

    // jobs in start order
    input  logic                 start_valid_i,
    output logic                 start_ready_o,
    input  job_tag_t             start_tag_i,
    input  logic                 start_reads_i,
    input  logic                 start_weighted_i,
    input  logic                 start_sampled_i,
    input  logic     [BufIdxW:0] start_final_ptr_i,
    input  logic                 start_one_line_i,
    input  logic     [      3:0] start_final_word_i,
    input  logic     [      3:0] start_first_word_i,

    // row-pointer line window
    input logic [BufLines-1:0][1:0]                buf_valid_i,
    input logic [BufLines-1:0]                     buf_err_i,
    input logic [BufLines-1:0][1:0][DescDataW-1:0] buf_data_i,
    input logic [   BufIdxW:0]                     req_ptr_i,
    input logic [   BufIdxW:0]                     cons_ptr_i,
    input logic                                    cons_pop_i,

    output logic         so_valid_o,
    input  logic         so_ready_i,
    output stream_open_t so_o,

    output logic     walk_valid_o,
    input  logic     walk_ready_i,
    output job_tag_t walk_tag_o,
    output logic     walk_sampled_o
);

  typedef logic [BufIdxW:0] buf_ptr_t;

  typedef struct packed {
    job_tag_t tag;
    logic reads;
    logic weighted;
    logic sampled;
    buf_ptr_t final_ptr;
    logic one_line;
    logic [3:0] final_word;
    logic [3:0] first_word;
  } open_job_t;

  // jobs waiting for their range
  open_job_t start_job;
  open_job_t job;
  logic job_valid;
  logic job_pop;
  logic [$clog2(JobQueueDepth+1)-1:0] unused_job_count;

  assign start_job.tag = start_tag_i;
  assign start_job.reads = start_reads_i;
  assign start_job.weighted = start_weighted_i;
  assign start_job.sampled = start_sampled_i;
  assign start_job.final_ptr = start_final_ptr_i;
  assign start_job.one_line = start_one_line_i;
  assign start_job.final_word = start_final_word_i;
  assign start_job.first_word = start_first_word_i;

  abx_fifo #(
      .Width($bits(open_job_t)),
      .Depth(JobQueueDepth)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(start_valid_i),
      .push_ready_o(start_ready_o),
      .push_data_i (start_job),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job),
      .count_o     (unused_job_count)
  );

  typedef enum logic [1:0] {
    O_IDLE,
    O_FINAL,
    O_FIRST,
    O_SEND
  } open_state_e;

  open_state_e state_q, state_d;
  open_job_t job_q, job_d;
  buf_ptr_t ptr_q, ptr_d;
  logic [31:0] final_q, final_d;
  logic [31:0] first_q, first_d;
  logic live_q, live_d;

  logic [BufIdxW-1:0] slot;
  logic [3:0] word;
  logic requested;
  logic line_ready;
  logic aborted;
  logic [31:0] value;
  logic so_load;
  stream_open_t so_d;
  logic so_busy;
  logic walk_push;
  logic walk_push_ready;

  assign slot = ptr_q[BufIdxW-1:0];
  assign word = (state_q == O_FINAL) ? job_q.final_word : job_q.first_word;
  // the slot may still hold an older line until this job's own line has been requested
  assign requested = buf_ptr_t'(ptr_q - cons_ptr_i) < buf_ptr_t'(req_ptr_i - cons_ptr_i);
  assign line_ready = requested && (&buf_valid_i[slot]);
  assign aborted = job_abort_i[job_q.tag];
  assign value = buf_data_i[slot][word[3]][word[2:0]*32+:32];
  assign so_busy = so_valid_o && !so_ready_i;

  always_comb begin
    state_d = state_q;
    job_d = job_q;
    ptr_d = ptr_q;
    final_d = final_q;
    first_d = first_q;
    live_d = live_q;
    job_pop = 1'b0;
    walk_push = 1'b0;
    so_load = 1'b0;
    so_d = '0;

    unique case (state_q)
      O_IDLE: begin
        if (job_valid) begin
          job_pop = 1'b1;
          job_d   = job;
          ptr_d   = job.final_ptr;
          live_d  = 1'b0;
          state_d = (job.reads && !job.sampled) ? O_FINAL : O_SEND;
        end
      end

      // an aborted job may never request its lines, so the abort is checked first
      O_FINAL: begin
        if (aborted) begin
          state_d = O_SEND;
        end else if (line_ready) begin
          final_d = value;
          if (buf_err_i[slot]) begin
            state_d = O_SEND;
          end else begin
            ptr_d   = job_q.one_line ? ptr_q : ptr_q + buf_ptr_t'(1);
            state_d = O_FIRST;
          end
        end
      end

      O_FIRST: begin
        if (aborted) begin
          state_d = O_SEND;
        end else if (line_ready) begin
          first_d = value;
          live_d  = !buf_err_i[slot] && value <= final_q;
          state_d = O_SEND;
        end
      end

      // send the range
      O_SEND: begin
        if (!so_busy && walk_push_ready) begin
          so_load  = 1'b1;
          so_d.tag = job_q.tag;
          if (live_q) begin
            so_d.edge_first = first_q;
            so_d.edge_end   = final_q;
            so_d.weighted   = job_q.weighted;
          end
          walk_push = 1'b1;
          state_d   = O_IDLE;
        end
      end

      default: state_d = O_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= O_IDLE;
      job_q   <= '0;
      ptr_q   <= '0;
      final_q <= '0;
      first_q <= '0;
      live_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      job_q   <= job_d;
      ptr_q   <= ptr_d;
      final_q <= final_d;
      first_q <= first_d;
      live_q  <= live_d;
    end
  end

  // range register
  stream_open_t so_q;
  logic so_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      so_valid_q <= 1'b0;
      so_q <= '0;
    end else if (so_load) begin
      so_valid_q <= 1'b1;
      so_q <= so_d;
    end else if (so_ready_i) begin
      so_valid_q <= 1'b0;
    end
  end

  assign so_valid_o = so_valid_q;
  assign so_o = so_q;

  // opened jobs for the walk
  logic [$clog2(JobQueueDepth+1)-1:0] unused_walk_count;

  abx_fifo #(
      .Width(JobTagW + 1),
      .Depth(JobQueueDepth)
  ) u_walk_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(walk_push),
      .push_ready_o(walk_push_ready),
      .push_data_i ({job_q.sampled, job_q.tag}),
      .pop_valid_o (walk_valid_o),
      .pop_ready_i (walk_ready_i),
      .pop_data_o  ({walk_sampled_o, walk_tag_o}),
      .count_o     (unused_walk_count)
  );

  // checks
  `ABX_ASSERT_HANDSHAKE(SoStable, so_valid_o, so_ready_i, so_o)
  `ABX_ASSERT_NEVER(StartLost, start_valid_i && !start_ready_o)
  `ABX_ASSERT_NEVER(SampledJobReads, state_q != O_IDLE && state_q != O_SEND && job_q.sampled)
  `ABX_ASSERT_IMPLIES(SampledRangeEmpty, so_load && job_q.sampled,
                      so_d.edge_first == '0 && so_d.edge_end == '0 && !so_d.weighted)
  `ABX_ASSERT_NEVER(
      PopLineBeforeOpen,
      cons_pop_i && (state_q == O_FINAL || state_q == O_FIRST) && requested && cons_ptr_i[BufIdxW-1:0] == slot)
  `ABX_ASSERT_NEVER(
      LineBeyondWindow,
      (state_q == O_FINAL || state_q == O_FIRST) && buf_ptr_t'(ptr_q - cons_ptr_i) > buf_ptr_t'(BufLines))

endmodule
