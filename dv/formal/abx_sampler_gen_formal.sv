module abx_sampler_gen_formal
  import abx_pkg::*;
  import abx_sampler_pkg::*;
#(
    parameter int unsigned MaxPicks = 8,
    parameter int unsigned DegreeW  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // job contexts, taken in the first cycle and held
    input logic [NumJobs-1:0][6:0] fanout_i,
    input logic [NumJobs-1:0]      replace_i,
    input logic [NumJobs-1:0]      job_abort_i,

    input logic       item_valid_i,
    input slot_item_t item_i,
    input logic       pair_ready_i
);

  // cycles from a block's issue to the Floyd stage with the one-stage cut
  localparam int unsigned Latency = 7;
  localparam int unsigned IdW = 4;

  typedef logic [DegreeW-1:0] degree_t;
  typedef logic [PickIdxW-1:0] index_t;

  typedef struct packed {
    logic [IdW-1:0] id;
    logic pass;
    logic replace;
    logic floyd;
    degree_t degree;
    logic [6:0] fanout;
    index_t picks;
  } facts_t;

  typedef struct packed {
    logic valid;
    facts_t node;
    index_t index;
    logic [1:0] count;
  } block_rec_t;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  logic [NumJobs-1:0][6:0] fanout_q;
  logic [NumJobs-1:0] replace_q;
  job_ctx_t [NumJobs-1:0] job_ctx;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      fanout_q  <= fanout_i;
      replace_q <= replace_i;
    end
  end

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      assume (fanout_q[j] != '0 && 32'(fanout_q[j]) <= MaxPicks);
      job_ctx[j] = '0;
      job_ctx[j].sampled = 1'b1;
      job_ctx[j].fanout = fanout_q[j];
      job_ctx[j].replace = replace_q[j];
    end
  end

  logic pair_valid;
  pick_pair_t pair;
  logic [1:0] picks;
  logic [1:0] replaced;
  logic item_ready;

  abx_sampler_gen u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_ctx_i   (job_ctx),
      .job_abort_i (job_abort_i),
      .item_valid_i(item_valid_i),
      .item_ready_o(item_ready),
      .item_i      (item_i),
      .pair_valid_o(pair_valid),
      .pair_ready_i(pair_ready_i),
      .pair_o      (pair),
      .picks_o     (picks),
      .replaced_o  (replaced)
  );

  // items as the walker forms them: d' from d and the context, small d, and
  // held until taken
  logic hold_q;
  slot_item_t held_q;
  logic item_load;
  facts_t item_facts;

  assign item_load = item_valid_i && item_ready;

  function automatic logic [31:0] sampled_degree(input slot_item_t item);
    logic [6:0] fanout;
    fanout = fanout_q[item.tag];
    if (item.graph_degree == '0) begin
      return '0;
    end else if (replace_q[item.tag] || item.graph_degree > 32'(fanout)) begin
      return 32'(fanout);
    end
    return item.graph_degree;
  endfunction

  function automatic logic item_ok(input slot_item_t item);
    return item.kind != ITEM_NODE
        || item.graph_degree < 2 ** DegreeW && item.degree == sampled_degree(item);
  endfunction

  function automatic facts_t facts_of(input slot_item_t item);
    facts_t facts;
    facts = '0;
    facts.pass = item.kind != ITEM_NODE || item.err != ERR_NONE || item.degree == '0;
    facts.replace = replace_q[item.tag];
    facts.floyd = !facts.replace && item.graph_degree > 32'(fanout_q[item.tag]);
    facts.degree = degree_t'(item.graph_degree);
    facts.fanout = fanout_q[item.tag];
    facts.picks = index_t'(item.degree);
    return facts;
  endfunction

  assign item_facts = facts_of(item_i);

  always_comb begin
    if (item_valid_i) begin
      assume (item_ok(item_i));
    end
    if (hold_q) begin
      assume (item_valid_i && item_i == held_q);
    end
  end

  // node sequence as the harness expects it
  logic node_valid_q;
  facts_t node_q;
  slot_item_t node_item_q;
  index_t index_q;
  index_t left_q;
  logic [IdW-1:0] id_q;
  logic issue;
  logic issue_pass;
  block_rec_t issue_rec;
  logic issue_last;

  assign issue = u_dut.issue;
  assign issue_pass = node_q.pass || job_abort_i[node_item_q.tag];
  assign issue_last = issue_pass || left_q <= index_t'(2);

  always_comb begin
    issue_rec.valid = issue;
    issue_rec.node = node_q;
    issue_rec.index = index_q;
    issue_rec.count = issue_pass ? 2'd0 : (left_q >= index_t'(2) ? 2'd2 : 2'(left_q));
  end

  // blocks in flight, the oldest at the Floyd stage
  block_rec_t [Latency-1:0] rec_q;
  block_rec_t rec;

  assign rec = rec_q[Latency-1];

  // picks of the node last seen at the Floyd stage
  facts_t seen_node_q;
  index_t seen_count_q;
  degree_t [MaxPicks-1:0] seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      node_valid_q <= 1'b0;
      node_q <= '0;
      node_item_q <= '0;
      index_q <= '0;
      left_q <= '0;
      id_q <= '0;
      rec_q <= '0;
      seen_node_q <= '0;
      seen_count_q <= '0;
    end else begin
      hold_q <= item_valid_i && !item_ready;
      held_q <= item_i;

      if (issue) begin
        index_q <= index_q + index_t'(2);
        left_q  <= left_q - index_t'(2);
        if (issue_last) begin
          node_valid_q <= 1'b0;
        end
      end
      if (item_load) begin
        node_valid_q <= 1'b1;
        node_q <= item_facts;
        node_q.id <= id_q + 1'b1;
        node_item_q <= item_i;
        index_q <= '0;
        left_q <= index_t'(item_i.degree);
        id_q <= id_q + 1'b1;
      end

      rec_q <= {rec_q[Latency-2:0], issue_rec};

      if (rec.valid && rec.count != '0) begin
        seen_node_q  <= rec.node;
        seen_count_q <= rec.index + index_t'(rec.count);
        for (int l = 0; l < 2; l++) begin
          if (32'(l) < 32'(rec.count) && 32'(rec.index) + l < MaxPicks) begin
            seen_q[32'(rec.index)+l] <= degree_t'(u_dut.pick[l]);
          end
        end
      end
    end
  end

  // proof obligations at the Floyd stage: every block in order with its
  // count, each pick below d, and without replacement none equal to another
  // pick of its node
  logic [1:0][31:0] pick;
  logic [1:0] pick_valid;

  assign pick = u_dut.pick;
  assign pick_valid = u_dut.pick_valid;

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.m3_valid_q == rec.valid);
      if (rec.valid) begin
        assert (pick_valid[0] == (rec.count != '0));
        assert (pick_valid[1] == (rec.count == 2'd2));
        if (rec.count != '0 && rec.index != '0) begin
          assert (seen_node_q == rec.node && seen_count_q == rec.index);
        end
        for (int l = 0; l < 2; l++) begin
          if (pick_valid[l]) begin
            assert (pick[l] < 32'(rec.node.degree));
            if (rec.node.floyd) begin
              assert (pick[l] <= 32'(rec.node.degree) - 32'(rec.node.fanout) + 32'(rec.index) + l);
            end else if (!rec.node.replace) begin
              assert (pick[l] == 32'(rec.index) + l);
            end
            if (!rec.node.replace) begin
              for (int k = 0; k < MaxPicks; k++) begin
                if (k < 32'(rec.index)) begin
                  assert (pick[l] != 32'(seen_q[k]));
                end
              end
            end
          end
        end
        if (!rec.node.replace && pick_valid[1]) begin
          assert (pick[0] != pick[1]);
        end
      end
    end
  end

  // induction aids: the sequencer holds the harness's node, blocks of a
  // node follow each other in order, and the picks already seen keep
  // Floyd's invariant and sit in the generator's pick set
  always_comb begin
    facts_t chain_node;
    index_t chain_next;
    facts_t node_facts;

    if (rst_ni) begin
      assert (u_dut.it_valid_q == node_valid_q);
      if (node_valid_q) begin
        assert (u_dut.it_q == node_item_q);
        assert (item_ok(node_item_q));
        node_facts = facts_of(node_item_q);
        node_facts.id = node_q.id;
        assert (node_q == node_facts);
        assert (u_dut.it_index_q == index_q);
        assert (u_dut.it_left_q == left_q);
        if (node_q.pass) begin
          assert (u_dut.it_mode_q == MODE_PASS);
        end else if (node_q.replace) begin
          assert (u_dut.it_mode_q == MODE_REPLACE);
        end else if (node_q.floyd) begin
          assert (u_dut.it_mode_q == MODE_FLOYD);
        end else begin
          assert (u_dut.it_mode_q == MODE_DIRECT);
        end
        if (!node_q.pass) begin
          assert (index_q[0] == 1'b0 && index_q < node_q.picks && index_q + left_q == node_q.picks);
          assert (node_q.picks != '0 && 32'(node_q.picks) <= MaxPicks);
          assert (node_q.picks == (node_q.replace || node_q.floyd ? index_t'(node_q.fanout)
              : index_t'(node_q.degree)));
          assert (node_q.floyd == (!node_q.replace && 7'(node_q.degree) > node_q.fanout));
        end
      end

      chain_node = seen_node_q;
      chain_next = seen_count_q;
      for (int s = Latency - 1; s >= 0; s--) begin
        if (rec_q[s].valid && rec_q[s].count != '0) begin
          if (rec_q[s].index != '0) begin
            assert (rec_q[s].node == chain_node && rec_q[s].index == chain_next);
          end
          chain_node = rec_q[s].node;
          chain_next = rec_q[s].index + index_t'(rec_q[s].count);
        end
      end
      if (node_valid_q && !node_q.pass && index_q != '0) begin
        assert (node_q == chain_node && index_q == chain_next);
      end

      assert (32'(seen_count_q) <= MaxPicks);
      for (int k = 0; k < MaxPicks; k++) begin
        if (k < 32'(seen_count_q)) begin
          assert (seen_q[k] < seen_node_q.degree);
          if (seen_node_q.floyd) begin
            assert (32'(seen_q[k]) <= 32'(seen_node_q.degree) - 32'(seen_node_q.fanout) + k);
            assert (u_dut.set_q[k] == 32'(seen_q[k]));
          end else if (!seen_node_q.replace) begin
            assert (32'(seen_q[k]) == k);
          end
          for (int m = 0; m < k; m++) begin
            if (!seen_node_q.replace) begin
              assert (seen_q[m] != seen_q[k]);
            end
          end
        end
      end
    end
  end

endmodule
