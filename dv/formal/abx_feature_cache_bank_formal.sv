module abx_feature_cache_bank_formal
  import abx_pkg::*;
#(
    parameter int unsigned LineBits = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [CacheLanes-1:0]               push_i,
    input logic [CacheLanes-1:0][LineBits-1:0] push_line_i,
    input logic [CacheLanes-1:0]               push_entry_i,

    input logic rd_ready_i,

    input logic [1:0]      ret_valid_i,
    input logic [1:0][2:0] ret_mshr_i,
    input logic [1:0]      ret_err_i,

    input logic hit_ready_i,
    input logic deliver_ready_i,

    input logic hold_i,
    input logic clear_i,

    // free choice, held for the whole run
    input logic                track_entry,
    input logic [LineBits-1:0] track_line
);

  localparam int unsigned Mshrs = 8;
  localparam int unsigned Ways = 8;
  localparam int unsigned OffsetW = 6;
  localparam int unsigned SetLsb = 9;

  typedef logic [LineBits-1:0] line_t_h;

  // lines of bank 0, set from the low bit, so each of the two sets holds
  // twice as many lines as it has ways
  function automatic addr_t addr_of(input line_t_h line);
    return addr_t'(line) << SetLsb;
  endfunction

  function automatic line_t_h line_of(input addr_t addr);
    return addr[SetLsb+:LineBits];
  endfunction

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic track_entry_q;
  line_t_h track_line_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    track_entry_q <= track_entry;
    track_line_q <= track_line;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (track_entry == track_entry_q && track_line == track_line_q);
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
    assume (32'(queue_count) + 32'(push_count) <= 5);
  end

  // invalidate: hold stays up until the clear, which comes only once the
  // bank is idle and nothing is pushed. memory changes at a clear, so every
  // line reads back with the epoch of its fill, besides a bit that marks the
  // tracked line.
  logic idle;
  logic hold_q;
  logic clear_q;
  logic epoch_q;

  always_comb begin
    if (hold_q && !clear_q) begin
      assume (hold_i);
    end
    if (clear_i) begin
      assume (hold_i && idle && push_i == '0);
    end
  end

  // fill returns only for fill reads in flight, with the line's data
  logic rd_valid;
  feat_req_t rd_req;
  logic [Mshrs-1:0] fill_out_q;
  line_t_h [Mshrs-1:0] fill_line_q;
  line_t [1:0] ret_data;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
`ifdef FORMAL_DATA
      ret_data[p] = line_t'({epoch_q, fill_line_q[ret_mshr_i[p]] == track_line});
`else
      ret_data[p] = '0;
`endif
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
      .rd_req_o       (rd_req),
      .rd_ready_i     (rd_ready_i),
      .ret_valid_i    (ret_valid_i),
      .ret_bank_i     ('0),
      .ret_mshr_i     (ret_mshr_i),
      .ret_data_i     (ret_data),
      .ret_err_i      (ret_err_i),
      .hit_valid_o    (hit_valid),
      .hit_o          (hit),
      .hit_ready_i    (hit_ready_i),
      .deliver_valid_o(deliver_valid),
      .deliver_o      (deliver),
      .deliver_ready_i(deliver_ready_i),
      .hold_i         (hold_i),
      .clear_i        (clear_i),
      .idle_o         (idle),
      .ev_hit_o       (),
      .ev_miss_o      (),
      .ev_merge_o     (),
      .ev_nonalloc_o  ()
  );

  logic rd_fire;
  logic fill_fire;
  logic bypass_fire;
  logic hit_fire;
  logic deliver_fire;
  logic [Mshrs-1:0] ret_err_q;

  assign rd_fire = rd_valid && rd_ready_i;
  assign fill_fire = rd_fire && rd_req.dest[FeatDestW-1];
  assign bypass_fire = rd_fire && !rd_req.dest[FeatDestW-1];
  assign hit_fire = hit_valid && hit_ready_i;
  assign deliver_fire = deliver_valid && deliver_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_out_q <= '0;
      hold_q <= 1'b0;
      clear_q <= 1'b0;
      epoch_q <= 1'b0;
    end else begin
      hold_q  <= hold_i;
      clear_q <= clear_i;
      if (clear_i) begin
        epoch_q <= !epoch_q;
      end
      for (int p = 0; p < 2; p++) begin
        if (ret_valid_i[p]) begin
          fill_out_q[ret_mshr_i[p]] <= 1'b0;
          ret_err_q[ret_mshr_i[p]]  <= ret_err_i[p];
        end
      end
      if (fill_fire) begin
        fill_out_q[rd_req.dest[2:0]]  <= 1'b1;
        fill_line_q[rd_req.dest[2:0]] <= line_of(rd_req.addr);
      end
    end
  end

  // tracked request: the one request that ever carries track_entry
  logic track_push;
  logic pushed_q;
  logic answered_q;
  logic joined_q;
  logic [2:0] track_mshr_q;
  logic track_hit;
  logic track_deliver;
  logic track_bypass;

  always_comb begin
    track_push = 1'b0;
    for (int k = 0; k < CacheLanes; k++) begin
      if (push_i[k] && push_entry_i[k] == track_entry) begin
        track_push = 1'b1;
        assume (!pushed_q && push_line_i[k] == track_line);
        for (int j = 0; j < k; j++) begin
          assume (!(push_i[j] && push_entry_i[j] == track_entry));
        end
      end
    end
  end

  assign track_hit = hit_fire && hit.entry[0] == track_entry;
  assign track_deliver = deliver_fire && deliver.entry[0] == track_entry;
  assign track_bypass = bypass_fire && rd_req.dest[0] == track_entry;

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
      if (track_hit || track_deliver || track_bypass) begin
        answered_q <= 1'b1;
      end
      if ((u_dut.alloc || u_dut.merge) && s2_track) begin
        joined_q <= 1'b1;
        track_mshr_q <= u_dut.update_mshr;
      end
    end
  end

  // wrap counts for the cover run
  logic [3:0] alloc_total_q;
  logic evicted_q;
  logic cleared_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_total_q <= '0;
      evicted_q <= 1'b0;
      cleared_q <= 1'b0;
    end else begin
      if (u_dut.alloc && alloc_total_q != '1) begin
        alloc_total_q <= alloc_total_q + 1'b1;
      end
      if (u_dut.fill_write && u_dut.valid_q[u_dut.fill_set] == '1) begin
        evicted_q <= 1'b1;
      end
      if (clear_i) begin
        cleared_q <= 1'b1;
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

      // the tracked request is answered once, by a hit, a fill target or a
      // read of its own, and never before it was pushed
      assert (32'(track_hit) + 32'(track_deliver) + 32'(track_bypass) <= 1);
      if (track_hit || track_deliver || track_bypass) begin
        assert (pushed_q && !answered_q);
      end
      if (track_deliver) begin
        assert (joined_q);
      end
      if (track_bypass) begin
        assert (line_of(rd_req.addr) == track_line);
      end

      // a hit never carries an error, and a target carries its own fill's
      if (track_hit) begin
        assert (!hit.err);
      end
      if (track_deliver) begin
        assert (deliver.err == ret_err_q[track_mshr_q]);
      end

`ifdef FORMAL_DATA
      // the line itself, as filled since the last clear, in a run of its own
      // that is too slow to go as deep
      if (track_hit) begin
        assert (hit.data[1:0] == {epoch_q, 1'b1});
      end
      if (track_deliver && !deliver.err) begin
        assert (deliver.data[1:0] == {epoch_q, 1'b1});
      end
`endif

      // a target is delivered before its MSHR is released
      if (joined_q && !answered_q) begin
        assert (u_dut.u_mshr.state_q[track_mshr_q] != 3'd0);
      end

      // idle means nothing is pending, so a clear loses no request
      if (idle) begin
        assert (fill_out_q == '0);
        assert (!pushed_q || answered_q);
      end
    end
  end

`ifdef FORMAL_COVER
  // the MSHR table wraps, a set evicts, a clear is followed by a hit, and an
  // errored fill reaches a target. memory and the reorder buffer never wait
  // here, which only shortens the search for these traces.
  always_comb begin
    assume (rd_ready_i && hit_ready_i && deliver_ready_i);
    if (rst_ni) begin
      cover (alloc_total_q > 4'(Mshrs));
      cover (evicted_q);
      cover (cleared_q && hit_fire);
      cover (track_deliver && deliver.err);
    end
  end
`endif

endmodule
