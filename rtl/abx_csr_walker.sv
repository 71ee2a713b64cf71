`include "abx_assert.svh"

module abx_csr_walker
  import abx_pkg::*;
#(
    parameter int unsigned DestSlots = DefDestSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic     job_start_valid_i,
    output logic     job_start_ready_o,
    input  job_tag_t job_start_tag_i,

    input logic [31:0] split_threshold_i,

    output logic      rp_req_valid_o,
    input  logic      rp_req_ready_i,
    output desc_req_t rp_req_o,
    input  logic      rp_rsp_valid_i,
    input  desc_rsp_t rp_rsp_i,

    output logic         so_valid_o,
    input  logic         so_ready_i,
    output stream_open_t so_o,

    output logic       item_valid_o,
    input  logic       item_ready_i,
    output slot_item_t item_o,

    output logic       slot_info_valid_o,
    output slot_t      slot_info_slot_o,
    output slot_info_t slot_info_o,

    input logic  [RetireWidth-1:0] slot_free_valid_i,
    input slot_t [RetireWidth-1:0] slot_free_i,

    output events_t events_o
);

  localparam int unsigned BufLines = 16;
  localparam int unsigned BufIdxW = $clog2(BufLines);
  localparam int unsigned JobQueueDepth = 4;
  localparam int unsigned WordsPerLine = LineBytes / 4;

  typedef logic [BufIdxW:0] buf_ptr_t;
  typedef logic [AddrW-7:0] line_addr_t;

  // request side: the final pointer's line, then every line of the pointer range
  job_tag_t c_tag_q;
  logic c_failed;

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
  buf_ptr_t req_ptr_q, cons_ptr_q;

  logic open_ready;
  logic walk_valid;
  logic walk_ready;
  job_tag_t walk_tag;

  logic rc_push_valid;
  logic rc_push_ready;
  logic rc_pop_valid;
  logic rc_pop_ready;
  logic [31:0] rc_count;

  logic buf_room;
  logic req_fire;
  logic reads_none;

  // a start waits one cycle in a register, so that neither the context lookup nor the
  // ready reaches back to the command processor
  logic start_valid_q;
  job_tag_t start_tag_q;
  logic start_take;
  logic start_accept;

  assign job_start_ready_o = !start_valid_q;
  assign start_accept = job_start_valid_i && job_start_ready_o;
  assign start_take = start_valid_q && (req_state_q == REQ_IDLE) && open_ready && rc_push_ready;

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

  // the started job's pointer lines are prepared as the start is accepted: the
  // word offsets, the carries out of the low six bits and one carry-save step
  // for the final line, so that the lines are two independent two-operand adds
  // when the start is taken. the command processor writes a context in the cycle
  // it raises the start and keeps it until the job completes, so the copy
  // equals the live context.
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
  assign buf_room = (buf_ptr_t'(req_ptr_q - cons_ptr_q) < buf_ptr_t'(BufLines));
  assign reads_none = !start_reads_q;

  // a job that failed or was aborted in the consumer reads no further pointers
  logic req_stop;
  assign req_stop = job_abort_i[req_tag_q] || (c_failed && c_tag_q == req_tag_q);
  assign rp_req_valid_o = (req_state_q != REQ_IDLE) && buf_room && !req_stop;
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
    rc_push_valid = 1'b0;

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
        if (req_stop) begin
          req_state_d = REQ_IDLE;
        end else if (req_fire) begin
          // the final pointer's line also closes the stream, so it is read only once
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
        if (req_stop) begin
          req_state_d = REQ_IDLE;
        end else if (req_fire) begin
          req_count_d = req_count_q + 32'd1;
          // the line after the current one is kept in a register, so that the end
          // of the stream is an equality and not an increment
          req_line_d  = req_next_q;
          req_next_d  = req_next_q + line_addr_t'(1);
          if (req_next_q == req_last_q) begin
            req_state_d = REQ_IDLE;
          end
        end
      end
      default: req_state_d = REQ_IDLE;
    endcase

    // the consumer learns how many lines the job took when the request side lets go of it
    if (req_state_q != REQ_IDLE && req_state_d == REQ_IDLE) begin
      rc_push_valid = 1'b1;
    end
  end

  // lines past the first pointer's line up to the final pointer's line
  function automatic logic [28:0] line_span_of(input job_ctx_t ctx);
    logic [32:0] words;
    words = 33'(ctx.node_count) + 33'(first_word_of(ctx));
    return words[32:4];
  endfunction

  logic [$clog2(JobQueueDepth+1)-1:0] unused_rc_count;
  logic [5:0] unused_split;
  assign unused_split = split_threshold_i[5:0];

  // a job without reads still reports a count of zero
  logic start_no_reads;
  assign start_no_reads = start_take && reads_none;

  abx_fifo #(
      .Width(32),
      .Depth(JobQueueDepth)
  ) u_req_counts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rc_push_valid || start_no_reads),
      .push_ready_o(rc_push_ready),
      .push_data_i (start_no_reads ? 32'd0 : req_count_d),
      .pop_valid_o (rc_pop_valid),
      .pop_ready_i (rc_pop_ready),
      .pop_data_o  (rc_count),
      .count_o     (unused_rc_count)
  );

  // req_count_d is the final count on the cycle the request side goes idle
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
    end else begin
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

  // line buffer, filled out of order by line and in order by beat
  logic [BufLines-1:0][1:0][DescDataW-1:0] buf_data_q;
  logic [BufLines-1:0][1:0] buf_valid_q;
  logic [BufLines-1:0] buf_err_q;
  logic [BufIdxW-1:0] rsp_slot;
  logic cons_pop;
  logic [BufIdxW-1:0] cons_slot;

  assign rsp_slot  = rp_rsp_i.dest[BufIdxW-1:0];
  assign cons_slot = cons_ptr_q[BufIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= '0;
      buf_err_q   <= '0;
      cons_ptr_q  <= '0;
    end else begin
      if (cons_pop) begin
        buf_valid_q[cons_slot] <= 2'b00;
        buf_err_q[cons_slot] <= 1'b0;
        cons_ptr_q <= cons_ptr_q + buf_ptr_t'(1);
      end
      if (rp_rsp_valid_i) begin
        buf_valid_q[rsp_slot][rp_rsp_i.beat] <= 1'b1;
        if (rp_rsp_i.err) begin
          buf_err_q[rsp_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rp_rsp_valid_i) begin
      buf_data_q[rsp_slot][rp_rsp_i.beat] <= rp_rsp_i.data;
    end
  end

  // slot pool: slots retire in the order they were handed out, so the pool is a ring
  localparam int unsigned SlotIdxW = $clog2(DestSlots);
  localparam int unsigned SlotCountW = $clog2(DestSlots + 1);

  logic [SlotIdxW-1:0] slot_tail_q;
  logic [SlotIdxW-1:0] slot_head_q;
  logic [SlotCountW-1:0] slot_used_q;
  logic [SlotCountW-1:0] slot_freed;
  logic slot_take;
  logic slot_any;
  slot_t slot_next;

  assign slot_any  = (slot_used_q != SlotCountW'(DestSlots));
  assign slot_next = slot_t'(slot_tail_q);

  always_comb begin
    slot_freed = '0;
    for (int r = 0; r < RetireWidth; r++) begin
      slot_freed = slot_freed + SlotCountW'(slot_free_valid_i[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_tail_q <= '0;
      slot_head_q <= '0;
      slot_used_q <= '0;
    end else begin
      if (slot_take) begin
        slot_tail_q <= slot_tail_q + SlotIdxW'(1);
      end
      slot_head_q <= slot_head_q + SlotIdxW'(slot_freed);
      slot_used_q <= slot_used_q + SlotCountW'(slot_take) - slot_freed;
    end
  end

  // the k-th slot freed in a cycle is the k-th oldest in use
  logic [RetireWidth-1:0] free_out_of_order;
  always_comb begin
    logic [SlotIdxW-1:0] expect_slot;
    expect_slot = slot_head_q;
    free_out_of_order = '0;
    for (int r = 0; r < RetireWidth; r++) begin
      if (slot_free_valid_i[r]) begin
        free_out_of_order[r] = (slot_free_i[r] != slot_t'(expect_slot));
        expect_slot = expect_slot + SlotIdxW'(1);
      end
    end
  end

  // the opener sends each job's edge range as soon as its two pointer lines are in, while
  // earlier jobs may still be walked. the request side is idle at a start, so the final
  // pointer's line takes the next buffer line.
  abx_csr_walker_open #(
      .BufLines     (BufLines),
      .JobQueueDepth(JobQueueDepth)
  ) u_open (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_abort_i       (job_abort_i),
      .start_valid_i     (start_take),
      .start_ready_o     (open_ready),
      .start_tag_i       (start_tag_q),
      .start_reads_i     (!reads_none),
      .start_weighted_i  (start_weighted_q),
      .start_final_ptr_i (req_ptr_q),
      .start_one_line_i  (start_one_line_q),
      .start_final_word_i(start_final_word_q),
      .start_first_word_i(start_first_word_q),
      .buf_valid_i       (buf_valid_q),
      .buf_err_i         (buf_err_q),
      .buf_data_i        (buf_data_q),
      .req_ptr_i         (req_ptr_q),
      .cons_ptr_i        (cons_ptr_q),
      .cons_pop_i        (cons_pop),
      .so_valid_o        (so_valid_o),
      .so_ready_i        (so_ready_i),
      .so_o              (so_o),
      .walk_valid_o      (walk_valid),
      .walk_ready_i      (walk_ready),
      .walk_tag_o        (walk_tag)
  );

  // consumer: walks the pointers of one job at a time
  typedef enum logic [2:0] {
    C_IDLE,
    C_FINAL,
    C_FIRST,
    C_WALK,
    C_END,
    C_DRAIN,
    C_HOLD
  } cons_state_e;

  cons_state_e c_state_q, c_state_d;
  job_tag_t c_tag_d;
  logic [3:0] c_word_q, c_word_d;
  logic [31:0] c_final_q, c_final_d;
  logic [31:0] c_prev_q, c_prev_d;
  node_t c_node_q, c_node_d;
  logic [31:0] c_left_q, c_left_d;
  logic [31:0] c_lines_q, c_lines_d;
  logic c_seg_q, c_seg_d;
  logic [31:0] c_seg_pos_q, c_seg_pos_d;
  logic [31:0] c_end_q, c_end_d;
  logic [31:0] c_base_q, c_base_d;
  logic [33:0] c_bound_q, c_bound_d;
  logic c_zero_q, c_zero_d;
  node_t c_zero_node_q, c_zero_node_d;
  logic [31:0] c_zero_run_q, c_zero_run_d;
  err_e c_err_q, c_err_d;
  node_t c_err_node_q, c_err_node_d;
  logic c_fin_q, c_fin_d;
  logic [31:0] c_buf_left_q, c_buf_left_d;
  logic [WordsPerLine-1:0][31:0] final_line_q;
  logic final_load;
  logic advance;

  job_ctx_t c_ctx;
  logic line_ready;
  logic line_err;
  logic [31:0] word_value;
  logic [31:0] threshold;
  logic [31:0] degree;
  logic c_abort;
  logic last_word;

  logic item_load;
  slot_item_t item_d;
  logic [31:0] seg_rest;
  logic [32:0] split_bound;
  logic split;
  logic emit;
  item_kind_e emit_kind;
  logic next_node;
  err_e fail;

  assign c_ctx = job_ctx_i[c_tag_q];
  assign c_failed = (c_state_q == C_END || c_state_q == C_DRAIN || c_state_q == C_HOLD)
      && (c_err_q != ERR_NONE);
  assign c_abort = job_abort_i[c_tag_q];
  // once the buffered stream lines are used up, the current line is the saved final one
  assign line_ready = c_fin_q || (&buf_valid_q[cons_slot]);
  assign line_err = !c_fin_q && buf_err_q[cons_slot];
  assign word_value = c_fin_q ? final_line_q[c_word_q]
      : buf_data_q[cons_slot][c_word_q[3]][c_word_q[2:0]*32+:32];
  assign degree = word_value - c_prev_q;
  assign last_word = (c_word_q == 4'(WordsPerLine - 1));

  logic item_room;
  assign seg_rest = c_seg_q ? c_end_q - c_base_q : degree;

  // each job keeps the threshold of its start, in units of 64 edges
  logic [NumJobs-1:0][25:0] job_threshold_q;
  logic [25:0] c_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_threshold_q <= {NumJobs{26'd1}};
    end else if (start_accept) begin
      job_threshold_q[job_start_tag_i] <= (split_threshold_i[31:6] == '0) ? 26'd1
          : split_threshold_i[31:6];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_threshold_q <= 26'd1;
    end else if (walk_ready) begin
      c_threshold_q <= job_threshold_q[walk_tag];
    end
  end

  assign threshold = {c_threshold_q, 6'b0};

  // a new node is split when its end pointer passes the previous one by more
  // than the threshold, which keeps the degree subtract off the decision path.
  // a hub keeps its end pointer and the start and bound of its next segment,
  // so that no arithmetic follows the pointer window's read.
  assign split_bound = 33'(c_prev_q) + 33'(threshold);
  assign split = c_seg_q ? 34'(c_end_q) > c_bound_q : 33'(word_value) > split_bound;

  always_comb begin
    c_state_d = c_state_q;
    c_tag_d = c_tag_q;
    c_word_d = c_word_q;
    c_final_d = c_final_q;
    c_prev_d = c_prev_q;
    c_node_d = c_node_q;
    c_left_d = c_left_q;
    c_lines_d = c_lines_q;
    c_seg_d = c_seg_q;
    c_seg_pos_d = c_seg_pos_q;
    c_end_d = c_end_q;
    c_base_d = c_base_q;
    c_bound_d = c_bound_q;
    c_zero_d = c_zero_q;
    c_zero_node_d = c_zero_node_q;
    c_zero_run_d = c_zero_run_q;
    c_err_d = c_err_q;
    c_err_node_d = c_err_node_q;
    c_fin_d = c_fin_q;
    c_buf_left_d = c_buf_left_q;
    final_load = 1'b0;
    advance = 1'b0;
    walk_ready = 1'b0;
    rc_pop_ready = 1'b0;
    cons_pop = 1'b0;
    slot_take = 1'b0;
    item_load = 1'b0;
    item_d = '0;
    emit = 1'b0;
    emit_kind = ITEM_NODE;
    fail = ERR_NONE;
    next_node = 1'b0;

    unique case (c_state_q)
      C_IDLE: begin
        if (walk_valid) begin
          walk_ready = 1'b1;
          c_tag_d = walk_tag;
          c_lines_d = '0;
          c_seg_d = 1'b0;
          c_seg_pos_d = '0;
          c_zero_d = 1'b0;
          c_err_d = ERR_NONE;
          c_err_node_d = '0;
          c_fin_d = 1'b0;
          c_node_d = job_ctx_i[walk_tag].node_first;
          c_left_d = job_ctx_i[walk_tag].node_count;
          c_word_d = 4'(final_word_of(job_ctx_i[walk_tag]));
          c_buf_left_d = 32'(line_span_of(job_ctx_i[walk_tag]));
          if (job_ctx_i[walk_tag].invalid || job_ctx_i[walk_tag].fetch_error
              || job_ctx_i[walk_tag].node_count == '0) begin
            c_state_d = C_END;
          end else begin
            c_state_d = C_FINAL;
          end
        end
      end

      C_FINAL: begin
        if (c_abort) begin
          fail = ERR_ABORT;
        end else if (line_ready) begin
          cons_pop = 1'b1;
          final_load = 1'b1;
          c_lines_d = c_lines_q + 32'd1;
          c_final_d = word_value;
          c_word_d = 4'(first_word_of(c_ctx));
          c_fin_d = c_buf_left_q == '0;
          if (line_err) begin
            fail = ERR_ROWPTR_READ;
          end else begin
            c_state_d = C_FIRST;
          end
        end
      end

      C_FIRST: begin
        if (c_abort) begin
          fail = ERR_ABORT;
        end else if (line_ready) begin
          c_word_d = c_word_q + 4'd1;
          c_prev_d = word_value;
          advance  = 1'b1;
          if (line_err) begin
            fail = ERR_ROWPTR_READ;
          end else if (word_value > c_final_q) begin
            fail = ERR_ROWPTR_BAD;
          end else begin
            c_state_d = C_WALK;
          end
        end
      end

      C_WALK: begin
        if (c_abort) begin
          fail = ERR_ABORT;
        end else if (c_seg_q) begin
          // the rest of a hub, one segment per cycle
          emit = 1'b1;
        end else if (c_left_q == '0) begin
          c_state_d = C_END;
        end else if (line_ready && line_err) begin
          fail = ERR_ROWPTR_READ;
        end else if (line_ready && (word_value < c_prev_q || word_value > c_final_q)) begin
          fail = ERR_ROWPTR_BAD;
        end else if (line_ready && word_value == c_prev_q) begin
          // degree-0 nodes join the open run
          c_zero_d = 1'b1;
          if (!c_zero_q) begin
            c_zero_node_d = c_node_q;
            c_zero_run_d  = 32'd1;
          end else begin
            c_zero_run_d = c_zero_run_q + 32'd1;
          end
          next_node = 1'b1;
        end else if (line_ready) begin
          // an open run closes before the next node
          emit = 1'b1;
          emit_kind = c_zero_q ? ITEM_ZERO : ITEM_NODE;
        end
      end

      C_END: begin
        emit = 1'b1;
        emit_kind = c_zero_q ? ITEM_ZERO : ITEM_JOB_END;
      end

      C_DRAIN: begin
        // lines requested but not walked are taken back once the request side is done
        if (rc_pop_valid) begin
          if (c_lines_q == rc_count) begin
            rc_pop_ready = 1'b1;
            c_state_d = C_IDLE;
          end else if (line_ready) begin
            cons_pop  = 1'b1;
            c_lines_d = c_lines_q + 32'd1;
          end
        end
      end

      // a failed job's end waits for every pointer line it requested, so that its record
      // cannot pass a read still in flight
      C_HOLD: begin
        if (rc_pop_valid) begin
          if (c_lines_q == rc_count) begin
            c_state_d = C_END;
          end else if (line_ready) begin
            cons_pop  = 1'b1;
            c_lines_d = c_lines_q + 32'd1;
          end
        end
      end

      default: c_state_d = C_IDLE;
    endcase

    if (fail != ERR_NONE) begin
      c_err_d = fail;
      c_err_node_d = c_node_q;
      c_state_d = C_HOLD;
    end

    // item building, one slot each
    if (emit && item_room && slot_any) begin
      slot_take = 1'b1;
      item_load = 1'b1;
      item_d.kind = emit_kind;
      item_d.tag = c_tag_q;
      item_d.slot = slot_next;
      item_d.node = c_node_q;
      item_d.seg_first = 1'b1;
      item_d.seg_last = 1'b1;
      unique case (emit_kind)
        ITEM_ZERO: begin
          item_d.node = c_zero_node_q;
          item_d.zero_run = c_zero_run_q;
          c_zero_d = 1'b0;
        end
        ITEM_JOB_END: begin
          item_d.node = c_err_node_q;
          item_d.err  = c_err_q;
          c_state_d   = C_DRAIN;
        end
        default: begin
          // one segment of the current node, the whole node unless it is a hub
          item_d.degree = degree;
          item_d.edge_base = c_seg_q ? c_base_q : c_prev_q;
          item_d.seg_pos = c_seg_pos_q;
          item_d.seg_first = !c_seg_q;
          if (split) begin
            item_d.seg_edges = threshold;
            item_d.seg_last = 1'b0;
            c_seg_d = 1'b1;
            c_seg_pos_d = c_seg_pos_q + threshold;
            if (c_seg_q) begin
              c_base_d  = c_bound_q[31:0];
              c_bound_d = c_bound_q + 34'(threshold);
            end else begin
              c_end_d   = word_value;
              c_base_d  = split_bound[31:0];
              c_bound_d = 34'(c_prev_q) + 34'({c_threshold_q, 7'b0});
            end
          end else begin
            item_d.seg_edges = seg_rest;
            c_seg_d = 1'b0;
            c_seg_pos_d = '0;
            c_prev_d = word_value;
            next_node = 1'b1;
          end
        end
      endcase
    end

    if (next_node) begin
      c_node_d = c_node_q + 32'd1;
      c_left_d = c_left_q - 32'd1;
      c_word_d = c_word_q + 4'd1;
      advance  = 1'b1;
      if (c_left_q == 32'd1) begin
        c_state_d = C_END;
      end
    end

    // leaving a buffered line at its last word frees it
    if (advance && last_word && !c_fin_q) begin
      cons_pop = 1'b1;
      c_lines_d = c_lines_q + 32'd1;
      c_buf_left_d = c_buf_left_q - 32'd1;
      c_fin_d = (c_buf_left_q == 32'd1);
    end
  end

  function automatic logic [3:0] first_word_of(input job_ctx_t ctx);
    addr_t a;
    a = ctx.rowptr_base + AddrW'({ctx.node_first, 2'b00});
    return a[5:2];
  endfunction

  function automatic logic [3:0] final_word_of(input job_ctx_t ctx);
    addr_t a;
    a = ctx.rowptr_base + AddrW'({ctx.node_first, 2'b00}) + AddrW'({ctx.node_count, 2'b00});
    return a[5:2];
  endfunction


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_state_q <= C_IDLE;
      c_tag_q <= '0;
      c_word_q <= '0;
      c_final_q <= '0;
      c_prev_q <= '0;
      c_node_q <= '0;
      c_left_q <= '0;
      c_lines_q <= '0;
      c_seg_q <= 1'b0;
      c_seg_pos_q <= '0;
      c_end_q <= '0;
      c_base_q <= '0;
      c_bound_q <= '0;
      c_zero_q <= 1'b0;
      c_zero_node_q <= '0;
      c_zero_run_q <= '0;
      c_err_q <= ERR_NONE;
      c_err_node_q <= '0;
      c_fin_q <= 1'b0;
      c_buf_left_q <= '0;
    end else begin
      c_state_q <= c_state_d;
      c_tag_q <= c_tag_d;
      c_word_q <= c_word_d;
      c_final_q <= c_final_d;
      c_prev_q <= c_prev_d;
      c_node_q <= c_node_d;
      c_left_q <= c_left_d;
      c_lines_q <= c_lines_d;
      c_seg_q <= c_seg_d;
      c_seg_pos_q <= c_seg_pos_d;
      c_end_q <= c_end_d;
      c_base_q <= c_base_d;
      c_bound_q <= c_bound_d;
      c_zero_q <= c_zero_d;
      c_zero_node_q <= c_zero_node_d;
      c_zero_run_q <= c_zero_run_d;
      c_err_q <= c_err_d;
      c_err_node_q <= c_err_node_d;
      c_fin_q <= c_fin_d;
      c_buf_left_q <= c_buf_left_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_load) begin
      final_line_q <= buf_data_q[cons_slot];
    end
  end

  // two output entries keep the item ready off the consumer's decisions, at full rate
  logic [1:0] unused_item_count;

  abx_fifo #(
      .Width($bits(slot_item_t)),
      .Depth(2)
  ) u_items (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(item_load),
      .push_ready_o(item_room),
      .push_data_i (item_d),
      .pop_valid_o (item_valid_o),
      .pop_ready_i (item_ready_i),
      .pop_data_o  (item_o),
      .count_o     (unused_item_count)
  );

  // the slot table entry is written as the slot is handed out
  assign slot_info_valid_o = item_load;
  assign slot_info_slot_o = item_d.slot;
  always_comb begin
    slot_info_o = '0;
    slot_info_o.kind = item_d.kind;
    slot_info_o.tag = item_d.tag;
    slot_info_o.node = item_d.node;
    slot_info_o.degree = item_d.degree;
    slot_info_o.zero_run = item_d.zero_run;
    slot_info_o.seg_first = item_d.seg_first;
    slot_info_o.seg_last = item_d.seg_last;
    slot_info_o.err = item_d.err;
  end

  assign events_o = '0;

  // checks
  `ABX_ASSERT_HANDSHAKE(item_stable, item_valid_o, item_ready_i, item_o)
  `ABX_ASSERT_HANDSHAKE(req_stable, rp_req_valid_o, rp_req_ready_i, rp_req_o)
  `ABX_ASSERT_NEVER(rsp_beat_twice, rp_rsp_valid_i && buf_valid_q[rsp_slot][rp_rsp_i.beat])
  `ABX_ASSERT_NEVER(take_without_slot, slot_take && !slot_any)
  `ABX_ASSERT_NEVER(free_more_than_used, slot_freed > slot_used_q)
  `ABX_ASSERT_NEVER(free_out_of_order_slot, |free_out_of_order)
  `ABX_ASSERT_NEVER(pop_unready_line, cons_pop && !line_ready)
  `ABX_ASSERT_NEVER(pop_saved_line, cons_pop && c_fin_q)
  `ABX_ASSERT_NEVER(job_ends_off_final_line,
                    advance && c_state_q == C_WALK && c_left_q == 32'd1 && !c_fin_q)
  `ABX_ASSERT_NEVER(count_lost, rc_push_valid && !rc_push_ready)
  `ABX_ASSERT_IMPLIES(next_line_held, req_state_q == REQ_STREAM,
                      req_next_q == req_line_q + line_addr_t'(1))
  `ABX_ASSERT_NEVER(buffer_overrun, buf_ptr_t'(req_ptr_q - cons_ptr_q) > buf_ptr_t'(BufLines))
  `ABX_ASSERT_IMPLIES(item_slot_in_range, item_valid_o, 32'(item_o.slot) < DestSlots)
`ifndef SYNTHESIS
  // pointer addresses of the started job as two plain adds on the live context
  addr_t start_check_first;
  addr_t start_check_final;

  assign start_check_first = job_ctx_i[start_tag_q].rowptr_base
      + AddrW'({job_ctx_i[start_tag_q].node_first, 2'b00});
  assign start_check_final = start_check_first + AddrW'({job_ctx_i[start_tag_q].node_count, 2'b00});
`endif

  `ABX_ASSERT_IMPLIES(start_lines_held, start_valid_q,
                      {start_first_line, start_first_word_q} == start_check_first[AddrW-1:2]
                      && {start_final_line, start_final_word_q} == start_check_final[AddrW-1:2]
                      && start_one_line_q == (start_check_first[AddrW-1:6] == start_check_final[AddrW-1:6])
                      && reads_none == (job_ctx_i[start_tag_q].invalid
                      || job_ctx_i[start_tag_q].fetch_error || job_ctx_i[start_tag_q].node_count == '0)
                      && start_weighted_q == (job_ctx_i[start_tag_q].op == OP_WSUM))

endmodule
