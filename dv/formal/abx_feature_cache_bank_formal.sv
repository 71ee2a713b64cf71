module abx_feature_cache_bank_formal
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [CacheLanes-1:0]      push_i,
    input logic [CacheLanes-1:0][1:0] push_line_i,
    input logic [CacheLanes-1:0]      push_entry_i,

    input logic rd_ready_i,
    input logic use_port1_i,
    input logic drain_i,

    input logic [1:0]      ret_valid_i,
    input logic [1:0][2:0] ret_mshr_i,
    input logic [1:0]      ret_err_i,

    input logic hit_ready_i,
    input logic deliver_ready_i,

    // free choice, held for the whole run
    input logic track_entry
);

  localparam int unsigned Mshrs = 8;
  localparam int unsigned OffsetW = 6;
  localparam int unsigned SetLsb = 9;

  // four lines of bank 0, two in each of its two sets
  function automatic addr_t addr_of(input logic [1:0] line);
    return addr_t'(line) << SetLsb;
  endfunction

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic track_entry_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    track_entry_q <= track_entry;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (track_entry == track_entry_q);
    end
  end

  // requests, within the queue's room
  line_req_t [CacheLanes-1:0] push_req;
  logic [2:0] queue_count;
  logic [2:0] push_count;

  always_comb begin
    push_count = '0;
    for (int k = 0; k < CacheLanes; k++) begin
      push_req[k] = '0;
      push_req[k].addr = addr_of(push_line_i[k]);
      push_req[k].entry = rob_idx_t'(push_entry_i[k]);
      push_count = push_count + 3'(push_i[k]);
    end
    assume (32'(queue_count) + 32'(push_count) <= 4);
  end

  // fill returns only for fill reads in flight
  logic rd_valid;
  logic rd_port;
  feat_req_t rd_req;
  logic [Mshrs-1:0] fill_out_q;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      if (ret_valid_i[p]) begin
        assume (fill_out_q[ret_mshr_i[p]]);
      end
    end
    if (ret_valid_i[0] && ret_valid_i[1]) begin
      assume (ret_mshr_i[0] != ret_mshr_i[1]);
    end
  end

  logic hit_valid;
  rob_write_t hit;
  logic deliver_valid;
  rob_write_t deliver;
  logic idle;

  abx_feature_cache_bank #(
      .CacheKb(8),
      .Bank   (0)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_i),
      .push_req_i     (push_req),
      .queue_count_o  (queue_count),
      .rd_valid_o     (rd_valid),
      .rd_port_o      (rd_port),
      .rd_req_o       (rd_req),
      .rd_ready_i     (rd_ready_i),
      .use_port1_i    (use_port1_i),
      .drain_i        (drain_i),
      .ret_valid_i    (ret_valid_i),
      .ret_mshr_i     (ret_mshr_i),
      .ret_data_i     ('0),
      .ret_err_i      (ret_err_i),
      .hit_valid_o    (hit_valid),
      .hit_o          (hit),
      .hit_ready_i    (hit_ready_i),
      .deliver_valid_o(deliver_valid),
      .deliver_o      (deliver),
      .deliver_ready_i(deliver_ready_i),
      .hold_i         (1'b0),
      .clear_i        (1'b0),
      .idle_o         (idle),
      .ev_hit_o       (),
      .ev_miss_o      (),
      .ev_merge_o     (),
      .ev_nonalloc_o  ()
  );

  logic fill_fire;
  logic deliver_fire;

  assign fill_fire = rd_valid && rd_ready_i && rd_req.dest[FeatDestW-1];
  assign deliver_fire = deliver_valid && deliver_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_out_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (ret_valid_i[p]) begin
          fill_out_q[ret_mshr_i[p]] <= 1'b0;
        end
      end
      if (fill_fire) begin
        fill_out_q[rd_req.dest[2:0]] <= 1'b1;
      end
    end
  end

  // tracked request: the one request that ever carries track_entry
  logic track_push;
  logic pushed_q;
  logic answered_q;
  logic joined_q;
  logic [2:0] track_mshr_q;
  logic track_deliver;

  always_comb begin
    track_push = 1'b0;
    for (int k = 0; k < CacheLanes; k++) begin
      if (push_i[k] && push_entry_i[k] == track_entry) begin
        track_push = 1'b1;
        assume (!pushed_q);
        for (int j = 0; j < k; j++) begin
          assume (!(push_i[j] && push_entry_i[j] == track_entry));
        end
      end
    end
  end

  assign track_deliver = deliver_fire && deliver.entry[0] == track_entry;

  // decision on the tracked request in stage 2
  logic s2_track;

  assign s2_track = u_dut.s2_req_q.entry[0] == track_entry;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
      answered_q <= 1'b0;
      joined_q <= 1'b0;
      track_mshr_q <= '0;
    end else begin
      if (track_push) begin
        pushed_q <= 1'b1;
      end
      if (track_deliver) begin
        answered_q <= 1'b1;
      end
      if ((u_dut.alloc || u_dut.merge) && s2_track) begin
        joined_q <= 1'b1;
        track_mshr_q <= u_dut.update_mshr;
      end
    end
  end

  // proof obligations
  always_comb begin
    if (rst_ni) begin
      // at most one MSHR owns a line
      for (int m = 0; m < Mshrs; m++) begin
        for (int n = m + 1; n < Mshrs; n++) begin
          assert (!(u_dut.mshr_live[m] && u_dut.mshr_live[n]
                    && u_dut.u_mshr.line_q[m] == u_dut.u_mshr.line_q[n]));
        end
      end

      // a merge joins a live MSHR of its own line, never a released one
      if (u_dut.merge) begin
        assert (u_dut.mshr_live[u_dut.update_mshr]);
        assert (u_dut.u_mshr.line_q[u_dut.update_mshr] == u_dut.s2_req_q.addr[AddrW-1:OffsetW]);
      end

      // an errored fill writes neither data nor tag
      if (u_dut.fill_write) begin
        assert (!u_dut.u_mshr.err_q[u_dut.u_mshr.fill_mshr]);
      end

      // the tracked request is delivered as a target once, after it joined
      if (track_deliver) begin
        assert (joined_q && !answered_q);
      end

      // a target is delivered before its MSHR is released
      if (joined_q && !answered_q) begin
        assert (u_dut.u_mshr.state_q[track_mshr_q] != 3'd0);
      end
    end
  end

endmodule
