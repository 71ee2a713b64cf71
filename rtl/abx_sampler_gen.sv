`include "abx_assert.svh"

module abx_sampler_gen
  import abx_pkg::*;
  import abx_sampler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic       item_valid_i,
    output logic       item_ready_o,
    input  slot_item_t item_i,

    output logic       pair_valid_o,
    input  logic       pair_ready_i,
    output pick_pair_t pair_o,

    output logic [1:0] picks_o,
    output logic [1:0] replaced_o
);

  localparam int unsigned CreditW = $clog2(GenDepth + 1);

  // node sequencer
  logic it_valid_q;
  slot_item_t it_q;
  pick_mode_e it_mode_q;
  logic [PickIdxW-1:0] it_index_q;
  logic [PickIdxW-1:0] it_left_q;
  logic [CreditW-1:0] credit_q;
  logic credit_ok;
  logic it_abort;
  logic it_pass;
  logic issue;
  logic issue_last;
  logic item_load;
  block_t issue_block;
  pick_mode_e item_mode;
  job_ctx_t item_ctx;
  logic pair_pop;
  logic out_of_reset_q;

  assign item_ctx = job_ctx_i[item_i.tag];

  always_comb begin
    if (item_i.kind != ITEM_NODE || item_i.err != ERR_NONE || item_i.degree == '0) begin
      item_mode = MODE_PASS;
    end else if (item_ctx.replace) begin
      item_mode = MODE_REPLACE;
    end else if (item_i.graph_degree <= 32'(item_ctx.fanout)) begin
      item_mode = MODE_DIRECT;
    end else begin
      item_mode = MODE_FLOYD;
    end
  end

  // output queue credits
  assign credit_ok = credit_q < CreditW'(GenDepth);
  assign it_abort = job_abort_i[it_q.tag];
  assign it_pass = it_mode_q == MODE_PASS || it_abort;
  assign issue_last = it_pass || it_left_q <= PickIdxW'(2);
  assign issue = it_valid_q && credit_ok;

  // no item during reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign item_ready_o = out_of_reset_q && (!it_valid_q || (credit_ok && issue_last));
  assign item_load = item_valid_i && item_ready_o;

  always_comb begin
    issue_block.kind = it_q.kind;
    issue_block.tag = it_q.tag;
    issue_block.slot = it_q.slot;
    issue_block.err = it_q.err;
    issue_block.first = it_index_q == '0;
    issue_block.last = issue_last;
    issue_block.count = it_pass ? 2'd0 : (it_left_q >= PickIdxW'(2) ? 2'd2 : 2'(it_left_q));
    issue_block.index = it_index_q;
    issue_block.mode = it_pass ? MODE_PASS : it_mode_q;
    issue_block.degree = it_q.graph_degree;
    issue_block.edge_base = it_q.kind == ITEM_ZERO ? it_q.zero_run : it_q.edge_base;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      it_valid_q <= 1'b0;
      it_q <= '0;
      it_mode_q <= MODE_PASS;
      it_index_q <= '0;
      it_left_q <= '0;
    end else begin
      if (issue) begin
        it_index_q <= it_index_q + PickIdxW'(2);
        it_left_q  <= it_left_q - PickIdxW'(2);
        if (issue_last) begin
          it_valid_q <= 1'b0;
        end
      end
      if (item_load) begin
        it_valid_q <= 1'b1;
        it_q <= item_i;
        it_mode_q <= item_mode;
        it_index_q <= '0;
        it_left_q <= PickIdxW'(item_i.degree);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (issue != pair_pop) begin
      credit_q <= issue ? credit_q + 1'b1 : credit_q - 1'b1;
    end
  end

  // random words
  logic tf_valid;
  block_t tf_block;
  logic [1:0][31:0] tf_word;
  logic [NumJobs-1:0][63:0] seeds;

  for (genvar j = 0; j < NumJobs; j++) begin : g_seed
    assign seeds[j] = job_ctx_i[j].seed;
  end

  abx_sampler_threefry u_threefry (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seed_i      (seeds),
      .in_valid_i  (issue),
      .in_block_i  (issue_block),
      .in_counter_i({it_q.node, 32'(it_index_q[PickIdxW-1:1])}),
      .out_valid_o (tf_valid),
      .out_block_o (tf_block),
      .out_word_o  (tf_word)
  );

  // multiplicands
  logic m0_valid_q;
  block_t m0_block_q;
  logic [1:0][31:0] m0_word_q;
  (* keep *) logic [1:0][1:0][31:0] m0_mult_q;
  logic [31:0] m0_floor_q;
  logic [2:0][7:0] tf_step;

  // small signed steps
  for (genvar k = 0; k < 3; k++) begin : g_step
    assign tf_step[k] = 8'(tf_block.index) + 8'(k) - 8'(job_ctx_i[tf_block.tag].fanout);
  end

  // registered steps
  logic st_valid_q;
  block_t st_block_q;
  logic [1:0][31:0] st_word_q;
  logic [2:0][7:0] st_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_valid_q <= 1'b0;
      m0_valid_q <= 1'b0;
    end else begin
      st_valid_q <= tf_valid;
      m0_valid_q <= st_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tf_valid) begin
      st_block_q <= tf_block;
      st_word_q  <= tf_word;
      st_step_q  <= tf_step;
    end
    if (st_valid_q) begin
      m0_block_q <= st_block_q;
      m0_word_q  <= st_word_q;
      if (st_block_q.mode == MODE_REPLACE) begin
        m0_mult_q[0] <= {2{st_block_q.degree}};
        m0_mult_q[1] <= {2{st_block_q.degree}};
      end else begin
        m0_mult_q[0] <= {2{st_block_q.degree + {{24{st_step_q[1][7]}}, st_step_q[1]}}};
        m0_mult_q[1] <= {2{st_block_q.degree + {{24{st_step_q[2][7]}}, st_step_q[2]}}};
      end
      m0_floor_q <= st_block_q.degree + {{24{st_step_q[0][7]}}, st_step_q[0]};
    end
  end

  // a 16 by 16 product misses the clock, and so does a 16 by 8 one unless
  // each word half reads a multiplicand copy of its own
  logic h_valid_q;
  block_t h_block_q;
  logic [1:0][3:0][1:0][23:0] h_half_q;
  logic [1:0][31:0] h_jump_q;
  logic m1_valid_q;
  block_t m1_block_q;
  logic [1:0][3:0][31:0] m1_part_q;
  logic [1:0][31:0] m1_jump_q;
  logic m2_valid_q;
  block_t m2_block_q;
  logic [1:0][33:0] m2_middle_q;
  logic [1:0][31:0] m2_high_q;
  logic [1:0][31:0] m2_jump_q;
  logic m3_valid_q;
  block_t m3_block_q;
  logic [1:0][31:0] m3_cand_q;
  logic [1:0][31:0] m3_jump_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q  <= 1'b0;
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else begin
      h_valid_q  <= m0_valid_q;
      m1_valid_q <= h_valid_q;
      m2_valid_q <= m1_valid_q;
      m3_valid_q <= m2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m0_valid_q) begin
      h_block_q   <= m0_block_q;
      h_jump_q[0] <= m0_floor_q;
      h_jump_q[1] <= m0_mult_q[0][0];
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 4; p++) begin
          for (int b = 0; b < 2; b++) begin
            h_half_q[l][p][b] <= 24'(m0_word_q[l][16*(p/2)+:16]) * 24'(m0_mult_q[l][p/2][16*(p%2)+8*b+:8]);
          end
        end
      end
    end
    if (h_valid_q) begin
      m1_block_q <= h_block_q;
      m1_jump_q  <= h_jump_q;
      for (int l = 0; l < 2; l++) begin
        for (int p = 0; p < 4; p++) begin
          m1_part_q[l][p] <= 32'(h_half_q[l][p][0]) + {h_half_q[l][p][1], 8'd0};
        end
      end
    end
    if (m1_valid_q) begin
      m2_block_q <= m1_block_q;
      m2_jump_q  <= m1_jump_q;
      for (int l = 0; l < 2; l++) begin
        m2_middle_q[l] <= 34'(m1_part_q[l][1]) + 34'(m1_part_q[l][2]) + 34'(m1_part_q[l][0][31:16]);
        m2_high_q[l] <= m1_part_q[l][3];
      end
    end
    if (m2_valid_q) begin
      m3_block_q <= m2_block_q;
      m3_jump_q  <= m2_jump_q;
      for (int l = 0; l < 2; l++) begin
        m3_cand_q[l] <= m2_high_q[l] + 32'(m2_middle_q[l][33:16]);
      end
    end
  end

  // Floyd duplicate check
  logic [MaxFanout-1:0][31:0] set_q;
  logic [MaxFanout-1:0] set_live;
  logic [1:0][MaxFanout-1:0] set_hit;
  logic [1:0] seen;
  logic [1:0] replace;
  logic [1:0][31:0] pick;
  logic [1:0] pick_valid;
  logic floyd;

  assign floyd = m3_valid_q && m3_block_q.mode == MODE_FLOYD;

  always_comb begin
    for (int k = 0; k < MaxFanout; k++) begin
      set_live[k] = PickIdxW'(k) < m3_block_q.index;
    end
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < MaxFanout; k++) begin
        set_hit[l][k] = set_live[k] && set_q[k] == m3_cand_q[l];
      end
      seen[l] = |set_hit[l];
    end
    pick_valid[0] = m3_block_q.count != '0;
    pick_valid[1] = m3_block_q.count == 2'd2;
    replace[0] = floyd && pick_valid[0] && seen[0];
    replace[1] = floyd && pick_valid[1] && (seen[1] || (replace[0] ?
        m3_cand_q[1] == m3_jump_q[0] : m3_cand_q[1] == m3_cand_q[0]));
    for (int l = 0; l < 2; l++) begin
      unique case (m3_block_q.mode)
        MODE_DIRECT: pick[l] = 32'(m3_block_q.index) + 32'(l);
        MODE_FLOYD: pick[l] = replace[l] ? m3_jump_q[l] : m3_cand_q[l];
        default: pick[l] = m3_cand_q[l];
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (floyd) begin
      for (int l = 0; l < 2; l++) begin
        if (pick_valid[l]) begin
          set_q[6'(m3_block_q.index)+6'(l)] <= pick[l];
        end
      end
    end
  end

  // picks of a block aborted in the pipeline are not formed, and the block goes
  // on so that the lookup and the beat former turn it into a marker
  logic m3_aborted;

  assign m3_aborted = job_abort_i[m3_block_q.tag];

  // output register and queue
  logic f_valid_q;
  pick_pair_t f_pair_q;
  logic f_push_ready;
  logic [$clog2(GenDepth + 1)-1:0] unused_pair_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
      picks_o <= '0;
      replaced_o <= '0;
    end else begin
      f_valid_q <= m3_valid_q;
      picks_o <= m3_valid_q && !m3_aborted ? 2'(pick_valid[0]) + 2'(pick_valid[1]) : 2'd0;
      replaced_o <= m3_aborted ? 2'd0 : 2'(replace[0]) + 2'(replace[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (m3_valid_q) begin
      f_pair_q.kind <= m3_block_q.kind;
      f_pair_q.tag <= m3_block_q.tag;
      f_pair_q.slot <= m3_block_q.slot;
      f_pair_q.err <= m3_block_q.err;
      f_pair_q.first <= m3_block_q.first;
      f_pair_q.last <= m3_block_q.last;
      f_pair_q.count <= m3_block_q.count;
      f_pair_q.index <= m3_block_q.index;
      f_pair_q.edge_base <= m3_block_q.edge_base;
      f_pair_q.offset[0] <= pick_valid[0] ? pick[0] : '0;
      f_pair_q.offset[1] <= pick_valid[1] ? pick[1] : '0;
    end
  end

  abx_fifo #(
      .Width($bits(pick_pair_t)),
      .Depth(GenDepth)
  ) u_pair_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(f_valid_q),
      .push_ready_o(f_push_ready),
      .push_data_i (f_pair_q),
      .pop_valid_o (pair_valid_o),
      .pop_ready_i (pair_ready_i),
      .pop_data_o  (pair_o),
      .count_o     (unused_pair_count)
  );

  assign pair_pop = pair_valid_o && pair_ready_i;

  // an item may change in the cycle the reset ends, so the check starts a cycle later
  `ABX_ASSERT_HANDSHAKE(ItemStable, item_valid_i && out_of_reset_q, item_ready_o, item_i)
  `ABX_ASSERT_KNOWN(ItemReadyKnown, item_ready_o)
  `ABX_ASSERT_NEVER(PairOverflow, f_valid_q && !f_push_ready)
  `ABX_ASSERT_NEVER(CreditUnderflow, pair_pop && credit_q == '0)
  `ABX_ASSERT_IMPLIES(SampledNodeFits, item_valid_i && item_i.kind == ITEM_NODE,
                      item_i.degree <= 32'(MaxFanout))
  `ABX_ASSERT_IMPLIES(FloydAboveFanout, item_load && item_mode == MODE_FLOYD,
                      item_i.degree == 32'(item_ctx.fanout))
  `ABX_ASSERT_IMPLIES(
      PickBelowDegree, m3_valid_q && m3_block_q.mode != MODE_PASS && m3_block_q.mode != MODE_DIRECT,
      (!pick_valid[0] || pick[0] < m3_block_q.degree) && (!pick_valid[1] || pick[1] < m3_block_q.degree))
  `ABX_ASSERT_IMPLIES(FloydDistinct, floyd && pick_valid[1], pick[0] != pick[1])

endmodule
