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

    output logic       smp_item_valid_o,
    input  logic       smp_item_ready_i,
    output slot_item_t smp_item_o,

    output logic     src_valid_o,
    input  logic     src_ready_i,
    output job_src_t src_o,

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

  job_tag_t c_tag_q;
  logic c_failed;
  buf_ptr_t req_ptr;
  buf_ptr_t cons_ptr_q;

  logic start_take;
  job_tag_t start_tag;
  logic start_reads;
  logic start_weighted;
  logic start_sampled;
  logic start_one_line;
  logic [3:0] start_final_word;
  logic [3:0] start_first_word;
  logic open_ready;
  logic src_room;
  logic slot_take;
  logic slot_any;
  slot_t slot_next;
  logic walk_valid;
  logic walk_ready;
  job_tag_t walk_tag;
  logic walk_sampled;

  logic rc_pop_valid;
  logic rc_pop_ready;
  logic [31:0] rc_count;
  logic [NumJobs-1:0][25:0] job_threshold;

  // the abort is taken a cycle late. every unit keeps a tag's abort until the tag
  // is freed, so the delay changes no outcome.
  logic [NumJobs-1:0] job_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_abort_q <= '0;
    end else begin
      job_abort_q <= job_abort_i;
    end
  end

  // request side
  abx_csr_walker_request #(
      .BufLines     (BufLines),
      .JobQueueDepth(JobQueueDepth)
  ) u_request (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx_i),
      .job_abort_i       (job_abort_q),
      .job_start_valid_i (job_start_valid_i),
      .job_start_ready_o (job_start_ready_o),
      .job_start_tag_i   (job_start_tag_i),
      .split_threshold_i (split_threshold_i),
      .job_threshold_o   (job_threshold),
      .rp_req_valid_o    (rp_req_valid_o),
      .rp_req_ready_i    (rp_req_ready_i),
      .rp_req_o          (rp_req_o),
      .failed_i          (c_failed),
      .failed_tag_i      (c_tag_q),
      .cons_ptr_i        (cons_ptr_q),
      .req_ptr_o         (req_ptr),
      .start_valid_o     (start_take),
      .start_ready_i     (open_ready && src_room),
      .start_tag_o       (start_tag),
      .start_reads_o     (start_reads),
      .start_weighted_o  (start_weighted),
      .start_sampled_o   (start_sampled),
      .start_one_line_o  (start_one_line),
      .start_final_word_o(start_final_word),
      .start_first_word_o(start_first_word),
      .count_valid_o     (rc_pop_valid),
      .count_ready_i     (rc_pop_ready),
      .count_o           (rc_count)
  );

  // carry of the line span
  function automatic logic span_carry_of(input job_ctx_t ctx);
    logic [4:0] words;
    words = 5'(ctx.node_count[3:0]) + 5'(first_word_of(ctx));
    return words[4];
  endfunction

  // line buffer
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

  // range opener
  abx_csr_walker_open #(
      .BufLines     (BufLines),
      .JobQueueDepth(JobQueueDepth)
  ) u_open (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_abort_i       (job_abort_q),
      .start_valid_i     (start_take),
      .start_ready_o     (open_ready),
      .start_tag_i       (start_tag),
      .start_reads_i     (start_reads),
      .start_weighted_i  (start_weighted),
      .start_sampled_i   (start_sampled),
      .start_final_ptr_i (req_ptr),
      .start_one_line_i  (start_one_line),
      .start_final_word_i(start_final_word),
      .start_first_word_i(start_first_word),
      .buf_valid_i       (buf_valid_q),
      .buf_err_i         (buf_err_q),
      .buf_data_i        (buf_data_q),
      .req_ptr_i         (req_ptr),
      .cons_ptr_i        (cons_ptr_q),
      .cons_pop_i        (cons_pop),
      .so_valid_o        (so_valid_o),
      .so_ready_i        (so_ready_i),
      .so_o              (so_o),
      .walk_valid_o      (walk_valid),
      .walk_ready_i      (walk_ready),
      .walk_tag_o        (walk_tag),
      .walk_sampled_o    (walk_sampled)
  );

  // pointer walk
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
  logic c_sampled_q;
  logic c_sample_q;
  logic c_replace_q;
  logic [6:0] c_fanout_q;
  logic c_span_carry_q, c_span_carry_d;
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
  logic [32:0] split_sum;
  logic [32:0] split_bound;
  logic split;
  logic emit;
  item_kind_e emit_kind;
  logic next_node;
  err_e fail;

  assign c_ctx = job_ctx_i[c_tag_q];
  assign c_failed = (c_state_q == C_END || c_state_q == C_DRAIN || c_state_q == C_HOLD)
      && (c_err_q != ERR_NONE);
  assign c_abort = job_abort_q[c_tag_q];
  // final line after the stream
  assign line_ready = c_fin_q || (&buf_valid_q[cons_slot]);
  assign line_err = !c_fin_q && buf_err_q[cons_slot];
  assign word_value = c_fin_q ? final_line_q[c_word_q]
      : buf_data_q[cons_slot][c_word_q[3]][c_word_q[2:0]*32+:32];
  assign degree = word_value - c_prev_q;
  assign last_word = (c_word_q == 4'(WordsPerLine - 1));

  logic item_room;
  logic end_next;
  logic slotless;

  // a SAMPLE job's nodes and degree-0 runs go to writeback as list records
  // without a reorder entry, so only its job end takes a slot
  assign end_next = c_state_q == C_END && !c_zero_q;
  assign slotless = c_sample_q && !end_next;

  assign seg_rest = c_seg_q ? c_end_q - c_base_q : degree;

  // threshold in 64-edge units
  logic [25:0] c_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_threshold_q <= 26'd1;
      c_sampled_q <= 1'b0;
      c_sample_q <= 1'b0;
      c_replace_q <= 1'b0;
      c_fanout_q <= '0;
    end else if (walk_ready) begin
      c_threshold_q <= walk_sampled ? '0 : job_threshold[walk_tag];
      c_sampled_q <= walk_sampled;
      c_sample_q <= walk_sampled && job_ctx_i[walk_tag].op == OP_SAMPLE;
      c_replace_q <= job_ctx_i[walk_tag].replace;
      c_fanout_q <= job_ctx_i[walk_tag].fanout;
    end
  end

  assign threshold = {c_threshold_q, 6'b0};

  // a sampled node is never split, because its job takes a zero threshold and its
  // bound gets bit 32, which no pointer reaches.
  assign split_sum = 33'(c_prev_q) + 33'(threshold);
  assign split_bound = {split_sum[32] || c_sampled_q, split_sum[31:0]};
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
    c_span_carry_d = c_span_carry_q;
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
          c_buf_left_d = 32'(job_ctx_i[walk_tag].node_count[31:4]);
          c_span_carry_d = span_carry_of(job_ctx_i[walk_tag]);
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
          c_buf_left_d = c_buf_left_q + 32'(c_span_carry_q);
          c_fin_d = c_buf_left_q == '0 && !c_span_carry_q;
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
          // remaining hub segments
          emit = 1'b1;
        end else if (c_left_q == '0) begin
          c_state_d = C_END;
        end else if (line_ready && line_err) begin
          fail = ERR_ROWPTR_READ;
        end else if (line_ready && (word_value < c_prev_q || word_value > c_final_q)) begin
          fail = ERR_ROWPTR_BAD;
        end else if (line_ready && word_value == c_prev_q) begin
          // extend the zero run
          c_zero_d = 1'b1;
          if (!c_zero_q) begin
            c_zero_node_d = c_node_q;
            c_zero_run_d  = 32'd1;
          end else begin
            c_zero_run_d = c_zero_run_q + 32'd1;
          end
          next_node = 1'b1;
        end else if (line_ready) begin
          // close the zero run
          emit = 1'b1;
          emit_kind = c_zero_q ? ITEM_ZERO : ITEM_NODE;
        end
      end

      C_END: begin
        emit = 1'b1;
        emit_kind = c_zero_q ? ITEM_ZERO : ITEM_JOB_END;
      end

      C_DRAIN: begin
        // return unwalked lines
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

    // item building
    if (emit && item_room && (slot_any || slotless)) begin
      slot_take = !slotless;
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
          // current segment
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

    // free a finished line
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
      c_span_carry_q <= 1'b0;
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
      c_span_carry_q <= c_span_carry_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_load) begin
      final_line_q <= buf_data_q[cons_slot];
    end
  end

  // slots, items and sources
  logic main_room;
  logic smp_room;

  assign item_room = end_next ? main_room && smp_room : (c_sampled_q ? smp_room : main_room);

  abx_csr_walker_items #(
      .DestSlots(DestSlots)
  ) u_items (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_ctx_i        (job_ctx_i),
      .start_valid_i    (start_take),
      .start_ready_o    (src_room),
      .start_tag_i      (start_tag),
      .start_sampled_i  (start_sampled),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .slot_take_i      (slot_take),
      .slot_any_o       (slot_any),
      .slot_next_o      (slot_next),
      .item_valid_i     (item_load),
      .item_i           (item_d),
      .item_sampled_i   (c_sampled_q),
      .item_replace_i   (c_replace_q),
      .item_fanout_i    (c_fanout_q),
      .main_room_o      (main_room),
      .smp_room_o       (smp_room),
      .item_valid_o     (item_valid_o),
      .item_ready_i     (item_ready_i),
      .item_o           (item_o),
      .smp_item_valid_o (smp_item_valid_o),
      .smp_item_ready_i (smp_item_ready_i),
      .smp_item_o       (smp_item_o),
      .src_valid_o      (src_valid_o),
      .src_ready_i      (src_ready_i),
      .src_o            (src_o),
      .slot_info_valid_o(slot_info_valid_o),
      .slot_info_slot_o (slot_info_slot_o),
      .slot_info_o      (slot_info_o)
  );

  assign events_o = '0;

  // checks
  `ABX_ASSERT_NEVER(RspBeatTwice, rp_rsp_valid_i && buf_valid_q[rsp_slot][rp_rsp_i.beat])
  `ABX_ASSERT_NEVER(PopUnreadyLine, cons_pop && !line_ready)
  `ABX_ASSERT_NEVER(PopSavedLine, cons_pop && c_fin_q)
  `ABX_ASSERT_NEVER(JobEndsOffFinalLine,
                    advance && c_state_q == C_WALK && c_left_q == 32'd1 && !c_fin_q)
  `ABX_ASSERT_NEVER(SampledNodeSplit,
                    item_load && item_d.kind == ITEM_NODE && c_sampled_q && split)
  `ABX_ASSERT_NEVER(
      SampleItemTakesSlot,
      slot_take && item_d.kind != ITEM_JOB_END && c_ctx.sampled && c_ctx.op == OP_SAMPLE)
  `ABX_ASSERT_IMPLIES(ItemWithoutSlot, item_load && !slot_take,
                      item_d.kind != ITEM_JOB_END && c_ctx.sampled && c_ctx.op == OP_SAMPLE)
  `ABX_ASSERT_IMPLIES(SampledBoundHigh, c_sampled_q, split_bound[32] && c_threshold_q == '0)
  `ABX_ASSERT_IMPLIES(RspSlotRequested, rp_rsp_valid_i,
                     buf_ptr_t'(BufIdxW'(rsp_slot - cons_slot)) < buf_ptr_t'(req_ptr - cons_ptr_q))

endmodule
