`include "abx_assert.svh"

module abx_csr_walker_request
  import abx_pkg::*;
#(
    parameter  int unsigned BufLines      = 16,
    parameter  int unsigned JobQueueDepth = 4,
    localparam int unsigned BufIdxW       = $clog2(BufLines)
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic     job_start_valid_i,
    output logic     job_start_ready_o,
    input  job_tag_t job_start_tag_i,

    input  logic [       31:0]       split_threshold_i,
    output logic [NumJobs-1:0][25:0] job_threshold_o,

    output logic      rp_req_valid_o,
    input  logic      rp_req_ready_i,
    output desc_req_t rp_req_o,

    // walk failures
    input logic     failed_i,
    input job_tag_t failed_tag_i,

    // window fill
    input  logic [BufIdxW:0] cons_ptr_i,
    output logic [BufIdxW:0] req_ptr_o,

    // started jobs to the opener
    output logic           start_valid_o,
    input  logic           start_ready_i,
    output job_tag_t       start_tag_o,
    output logic           start_reads_o,
    output logic           start_weighted_o,
    output logic           start_sampled_o,
    output logic           start_one_line_o,
    output logic     [3:0] start_final_word_o,
    output logic     [3:0] start_first_word_o,

    // requested lines per job
    output logic        count_valid_o,
    input  logic        count_ready_i,
    output logic [31:0] count_o
);

  localparam int unsigned WordsPerLine = LineBytes / 4;

  // a job that failed its fetch or its check is walked as an unsampled one
  function automatic logic sampled_of(input job_ctx_t ctx);
    return ctx.sampled && !ctx.invalid && !ctx.fetch_error;
  endfunction

  typedef logic [BufIdxW:0] buf_ptr_t;
  typedef logic [AddrW-7:0] line_addr_t;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_FINAL,
    REQ_STREAM
  } req_state_e;

  req_state_e req_state_q, req_state_d;
  job_tag_t req_tag_q, req_tag_d;
  line_addr_t req_line_q, req_line_d;
  line_addr_t req_next_q, req_next_d;
  line_addr_t req_last_q, req_last_d;
  line_addr_t req_first_q, req_first_d;
  logic req_one_q, req_one_d;
  logic [31:0] req_count_q, req_count_d;
  buf_ptr_t req_ptr_q;

  logic count_push_valid;
  logic count_push_ready;

  logic buf_room;
  logic req_fire;
  logic reads_none;

  // registered start
  logic start_valid_q;
  job_tag_t start_tag_q;
  logic start_take;
  logic start_accept;

  assign job_start_ready_o = !start_valid_q;
  assign start_accept = job_start_valid_i && job_start_ready_o;
  assign start_take = start_valid_q && (req_state_q == REQ_IDLE) && start_ready_i
      && count_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
      start_tag_q   <= '0;
    end else if (start_accept) begin
      start_valid_q <= 1'b1;
      start_tag_q   <= job_start_tag_i;
    end else if (start_take) begin
      start_valid_q <= 1'b0;
    end
  end

  // per-job threshold, 64-edge units
  logic [NumJobs-1:0][25:0] job_threshold_q;
  logic [5:0] unused_split;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_threshold_q <= {NumJobs{26'd1}};
    end else if (start_accept) begin
      job_threshold_q[job_start_tag_i] <= (split_threshold_i[31:6] == '0) ? 26'd1
          : split_threshold_i[31:6];
    end
  end

  assign job_threshold_o = job_threshold_q;
  assign unused_split = split_threshold_i[5:0];

  // the copy of the context equals the live one, because the command processor
  // writes it as it raises the start and keeps it until the job completes.
  localparam int unsigned LineAddrW = AddrW - 6;
  localparam int unsigned BlockW = LineAddrW / 3;
  localparam int unsigned TopW = LineAddrW - 2 * BlockW;

  job_ctx_t accept_ctx;
  line_addr_t accept_base_line;
  line_addr_t accept_first_high;
  line_addr_t accept_count_high;
  logic [6:0] accept_low_first;
  logic [7:0] accept_low_final;
  line_addr_t accept_final_carry;

  assign accept_ctx = job_ctx_i[job_start_tag_i];
  assign accept_base_line = accept_ctx.rowptr_base[AddrW-1:6];
  assign accept_first_high = line_addr_t'(accept_ctx.node_first[31:4]);
  assign accept_count_high = line_addr_t'(accept_ctx.node_count[31:4]);
  assign accept_low_first = 7'(accept_ctx.rowptr_base[5:0]) + 7'({accept_ctx.node_first[3:0], 2'b00});
  assign accept_low_final = 8'(accept_low_first) + 8'({accept_ctx.node_count[3:0], 2'b00});

  // a low carry of two enters as two carries of one, the second in the free
  // lowest bit of the carry word
  always_comb begin
    accept_final_carry = ((accept_base_line & accept_first_high)
        | (accept_base_line & accept_count_high) | (accept_first_high & accept_count_high)) << 1;
    accept_final_carry[0] = accept_low_final[7];
  end

  line_addr_t start_base_line_q;
  line_addr_t start_first_high_q;
  logic start_first_in_q;
  line_addr_t start_final_sum_q;
  line_addr_t start_final_carry_q;
  logic start_final_in_q;
  logic [3:0] start_first_word_q;
  logic [3:0] start_final_word_q;
  logic start_one_line_q;
  logic start_reads_q;
  logic start_weighted_q;
  logic start_sampled_q;

  always_ff @(posedge clk_i) begin
    if (start_accept) begin
      start_base_line_q <= accept_base_line;
      start_first_high_q <= accept_first_high;
      start_first_in_q <= accept_low_first[6];
      start_final_sum_q <= accept_base_line ^ accept_first_high ^ accept_count_high;
      start_final_carry_q <= accept_final_carry;
      start_final_in_q <= |accept_low_final[7:6];
      start_first_word_q <= accept_low_first[5:2];
      start_final_word_q <= accept_low_final[5:2];
      start_one_line_q <= accept_ctx.node_count[31:4] == '0
          && 5'(accept_low_first[5:2]) + 5'(accept_ctx.node_count[3:0]) < 5'(WordsPerLine);
      start_reads_q <= !(accept_ctx.invalid || accept_ctx.fetch_error
          || accept_ctx.node_count == '0);
      start_weighted_q <= accept_ctx.op == OP_WSUM;
      start_sampled_q <= sampled_of(accept_ctx);
    end
  end

  // 14-bit blocks whose upper two are formed for both carries in, because
  // synthesis otherwise leaves one ripple chain
  function automatic line_addr_t line_add(input line_addr_t a, input line_addr_t b,
                                          input logic carry_in);
    logic [BlockW:0] block0;
    logic [1:0][BlockW:0] block1;
    logic [1:0][TopW:0] block2;
    logic carry1;
    logic carry2;
    block0 = (BlockW + 1)'(a[BlockW-1:0]) + (BlockW + 1)'(b[BlockW-1:0]) + (BlockW + 1)'(carry_in);
    for (int k = 0; k < 2; k++) begin
      block1[k] = (BlockW + 1)'(a[2*BlockW-1:BlockW]) + (BlockW + 1)'(b[2*BlockW-1:BlockW])
          + (BlockW + 1)'(k);
      block2[k] = (TopW + 1)'(a[LineAddrW-1:2*BlockW]) + (TopW + 1)'(b[LineAddrW-1:2*BlockW])
          + (TopW + 1)'(k);
    end
    carry1 = block0[BlockW];
    carry2 = block1[carry1][BlockW];
    return {block2[carry2][TopW-1:0], block1[carry1][BlockW-1:0], block0[BlockW-1:0]};
  endfunction

  line_addr_t start_first_line;
  line_addr_t start_final_line;

  assign start_first_line = line_add(start_base_line_q, start_first_high_q, start_first_in_q);
  assign start_final_line = line_add(start_final_sum_q, start_final_carry_q, start_final_in_q);
  assign buf_room = (buf_ptr_t'(req_ptr_q - cons_ptr_i) < buf_ptr_t'(BufLines));
  assign reads_none = !start_reads_q;

  // start to the opener
  assign start_valid_o = start_take;
  assign start_tag_o = start_tag_q;
  assign start_reads_o = !reads_none;
  assign start_weighted_o = start_weighted_q;
  assign start_sampled_o = start_sampled_q;
  assign start_one_line_o = start_one_line_q;
  assign start_final_word_o = start_final_word_q;
  assign start_first_word_o = start_first_word_q;
  assign req_ptr_o = req_ptr_q;

  // a job that failed or was aborted in the walk reads no further pointers,
  // but a request already shown stays up until it is taken
  logic req_stop;
  logic req_shown_q;
  logic req_drop;

  assign req_stop = job_abort_i[req_tag_q] || (failed_i && failed_tag_i == req_tag_q);
  assign req_drop = req_stop && !req_shown_q;
  assign rp_req_valid_o = (req_state_q != REQ_IDLE) && buf_room && !req_drop;
  assign rp_req_o.addr = {req_line_q, 6'b0};
  assign rp_req_o.dest = DescDestW'(req_ptr_q[BufIdxW-1:0]);
  assign req_fire = rp_req_valid_o && rp_req_ready_i;

  always_comb begin
    req_state_d = req_state_q;
    req_tag_d = req_tag_q;
    req_line_d = req_line_q;
    req_next_d = req_next_q;
    req_last_d = req_last_q;
    req_first_d = req_first_q;
    req_one_d = req_one_q;
    req_count_d = req_count_q;
    count_push_valid = 1'b0;

    unique case (req_state_q)
      REQ_IDLE: begin
        if (start_take) begin
          req_tag_d   = start_tag_q;
          req_count_d = '0;
          req_line_d  = start_final_line;
          req_last_d  = start_final_line;
          req_first_d = start_first_line;
          req_one_d   = start_one_line_q;
          if (!reads_none) begin
            req_state_d = REQ_FINAL;
          end
        end
      end
      REQ_FINAL: begin
        if (req_drop) begin
          req_state_d = REQ_IDLE;
        end else if (req_fire) begin
          // final line closes the stream
          req_count_d = req_count_q + 32'd1;
          req_line_d  = req_first_q;
          req_next_d  = req_first_q + line_addr_t'(1);
          if (req_one_q) begin
            req_state_d = REQ_IDLE;
          end else begin
            req_state_d = REQ_STREAM;
          end
        end
      end
      REQ_STREAM: begin
        if (req_drop) begin
          req_state_d = REQ_IDLE;
        end else if (req_fire) begin
          req_count_d = req_count_q + 32'd1;
          // registered next line
          req_line_d  = req_next_q;
          req_next_d  = req_next_q + line_addr_t'(1);
          if (req_next_q == req_last_q) begin
            req_state_d = REQ_IDLE;
          end
        end
      end
      default: req_state_d = REQ_IDLE;
    endcase

    // report the line count
    if (req_state_q != REQ_IDLE && req_state_d == REQ_IDLE) begin
      count_push_valid = 1'b1;
    end
  end

  logic [$clog2(JobQueueDepth+1)-1:0] unused_count;

  // zero count without reads
  logic start_no_reads;
  assign start_no_reads = start_take && reads_none;

  abx_fifo #(
      .Width(32),
      .Depth(JobQueueDepth)
  ) u_counts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(count_push_valid || start_no_reads),
      .push_ready_o(count_push_ready),
      .push_data_i (start_no_reads ? 32'd0 : req_count_d),
      .pop_valid_o (count_valid_o),
      .pop_ready_i (count_ready_i),
      .pop_data_o  (count_o),
      .count_o     (unused_count)
  );

  // request state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= REQ_IDLE;
      req_tag_q   <= '0;
      req_line_q  <= '0;
      req_next_q  <= '0;
      req_last_q  <= '0;
      req_first_q <= '0;
      req_one_q   <= 1'b0;
      req_count_q <= '0;
      req_ptr_q   <= '0;
      req_shown_q <= 1'b0;
    end else begin
      req_shown_q <= rp_req_valid_o && !rp_req_ready_i;
      req_state_q <= req_state_d;
      req_tag_q   <= req_tag_d;
      req_line_q  <= req_line_d;
      req_next_q  <= req_next_d;
      req_count_q <= req_count_d;
      req_last_q  <= req_last_d;
      req_first_q <= req_first_d;
      req_one_q   <= req_one_d;
      if (req_fire) begin
        req_ptr_q <= req_ptr_q + buf_ptr_t'(1);
      end
    end
  end

  // checks
  `ABX_ASSERT_HANDSHAKE(ReqStable, rp_req_valid_o, rp_req_ready_i, rp_req_o)
  `ABX_ASSERT_NEVER(CountLost, count_push_valid && !count_push_ready)
  `ABX_ASSERT_IMPLIES(NextLineHeld, req_state_q == REQ_STREAM,
                      req_next_q == req_line_q + line_addr_t'(1))
  `ABX_ASSERT_NEVER(BufferOverrun, buf_ptr_t'(req_ptr_q - cons_ptr_i) > buf_ptr_t'(BufLines))
`ifndef SYNTHESIS
  // reference pointer addresses
  job_ctx_t start_check_ctx;
  addr_t start_check_first;
  addr_t start_check_final;
  logic start_check_lines;
  logic start_check_flags;
  logic start_check_none;
  logic start_check_sampled;

  assign start_check_ctx = job_ctx_i[start_tag_q];
  assign start_check_first = start_check_ctx.rowptr_base
      + AddrW'({start_check_ctx.node_first, 2'b00});
  assign start_check_final = start_check_first + AddrW'({start_check_ctx.node_count, 2'b00});
  assign start_check_lines = {start_first_line, start_first_word_q} == start_check_first[AddrW-1:2]
      && {start_final_line, start_final_word_q} == start_check_final[AddrW-1:2]
      && start_one_line_q == (start_check_first[AddrW-1:6] == start_check_final[AddrW-1:6]);
  assign start_check_none = start_check_ctx.invalid || start_check_ctx.fetch_error
      || start_check_ctx.node_count == '0;
  assign start_check_sampled = sampled_of(start_check_ctx);
  assign start_check_flags = reads_none == start_check_none
      && start_weighted_q == (start_check_ctx.op == OP_WSUM)
      && start_sampled_q == start_check_sampled;
`endif

  `ABX_ASSERT_IMPLIES(StartLinesHeld, start_valid_q, start_check_lines && start_check_flags)

endmodule
