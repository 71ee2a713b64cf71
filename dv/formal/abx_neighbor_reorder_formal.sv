module abx_neighbor_reorder_formal
  import abx_pkg::*;
#(
    parameter int unsigned RobEntries = 16,
    parameter int unsigned HeadBound  = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [EdgesPerBeat-1:0]      alloc_valid_i,
    input logic [EdgesPerBeat-1:0]      alloc_marker_i,
    input logic [EdgesPerBeat-1:0][6:0] alloc_bytes_i,

    input logic [           1:0]                         port_valid_i,
    input logic [           1:0][$clog2(RobEntries)-1:0] port_entry_i,
    input logic [           1:0]                         port_err_i,
    input logic [CacheBanks-1:0]                         cache_valid_i,
    input logic [CacheBanks-1:0][$clog2(RobEntries)-1:0] cache_entry_i,
    input logic [CacheBanks-1:0]                         cache_err_i,

    input logic retire_ready_i,

    // free choice of the tracked allocation
    input logic       pick_i,
    input logic [1:0] pick_lane_i
);

  localparam int unsigned IdxW = $clog2(RobEntries);

  typedef logic [IdxW-1:0] idx_t;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // harness pointers: tail, and release as the free count sees it
  idx_t tail_q;
  idx_t rel_q;
  logic [IdxW:0] free_q;
  // entries already released can still wait in the output buffer, so up to
  // twice the buffer size is allocated and not yet popped
  logic [IdxW+1:0] inflight_q;
  logic [2:0] alloc_count;
  logic [3:0] retired_count;

  // entry shadow, indexed by entry
  logic [RobEntries-1:0] busy_q;
  logic [RobEntries-1:0] marker_q;
  logic [RobEntries-1:0] written_q;
  logic [RobEntries-1:0] queued_q;

  // tracked allocation
  logic picked_q;
  idx_t track_q;
  logic track_marker_q;
  logic track_written_q;
  logic track_released_q;
  logic track_popped_q;
  logic [IdxW+1:0] ahead_q;
  logic track_live;

  assign track_live = picked_q && !track_released_q;

  // allocation: lanes from 0, within the free count
  logic [EdgesPerBeat-1:0] alloc_pick;
  rob_meta_t [EdgesPerBeat-1:0] alloc_meta;

  always_comb begin
    alloc_count = '0;
    for (int j = 0; j < EdgesPerBeat; j++) begin
      alloc_count = alloc_count + 3'(alloc_valid_i[j]);
      alloc_pick[j] = rst_ni && !picked_q && pick_i && pick_lane_i == 2'(j) && alloc_valid_i[j];
      alloc_meta[j] = '0;
      alloc_meta[j].kind = alloc_marker_i[j] ? ENT_MARKER : ENT_DATA;
      alloc_meta[j].byte_len = alloc_bytes_i[j];
      alloc_meta[j].weight[0] = alloc_pick[j];
      assume (alloc_bytes_i[j] <= 7'd64);
      if (j > 0 && alloc_valid_i[j]) begin
        assume (alloc_valid_i[j-1]);
      end
    end
    assume ((IdxW + 1)'(alloc_count) <= free_q);
  end

  // writes: allocated data entries only, each once, port p on parity p
  rob_write_t [1:0] port_wr;
  rob_write_t [CacheBanks-1:0] cache_wr;
  logic [CacheBanks-1:0] cache_ready;
  logic [CacheBanks-1:0] cache_wait_q;
  idx_t [CacheBanks-1:0] cache_entry_q;
  logic [CacheBanks-1:0] cache_err_q;

  function automatic logic writable(input idx_t entry);
    return busy_q[entry] && !marker_q[entry] && !written_q[entry] && !queued_q[entry];
  endfunction

  function automatic logic is_track(input idx_t entry);
    return track_live && entry == track_q;
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      port_wr[p].entry = rob_idx_t'(port_entry_i[p]);
      port_wr[p].err   = port_err_i[p];
      port_wr[p].data  = '0;
      if (port_valid_i[p]) begin
        assume (writable(port_entry_i[p]));
        assume (port_entry_i[p][0] == 1'(p));
      end
    end
    for (int c = 0; c < CacheBanks; c++) begin
      cache_wr[c].entry = rob_idx_t'(cache_entry_i[c]);
      cache_wr[c].err   = cache_err_i[c];
      cache_wr[c].data  = '0;
      if (cache_wait_q[c]) begin
        assume (cache_valid_i[c] && cache_entry_i[c] == cache_entry_q[c]
                && cache_err_i[c] == cache_err_q[c]);
      end else if (cache_valid_i[c]) begin
        assume (writable(cache_entry_i[c]));
        assume (cache_entry_i[c][2:0] == 3'(c));
        for (int d = 0; d < CacheBanks; d++) begin
          if (d != c && cache_valid_i[d]) begin
            assume (cache_entry_i[d] != cache_entry_i[c]);
          end
        end
        for (int p = 0; p < 2; p++) begin
          if (port_valid_i[p]) begin
            assume (port_entry_i[p] != cache_entry_i[c]);
          end
        end
      end
    end
  end

  logic [RetireWidth-1:0] retire_valid;
  retire_t [RetireWidth-1:0] retire;
  logic [RetireWidth-1:0] slot_free_valid;

  abx_neighbor_reorder #(
      .RobEntries(RobEntries),
      .DestSlots (8),
      .FeatPorts (2)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_meta_i     (alloc_meta),
      .retired_count_o  (retired_count),
      .port_wr_valid_i  (port_valid_i),
      .port_wr_i        (port_wr),
      .cache_wr_valid_i (cache_valid_i),
      .cache_wr_ready_o (cache_ready),
      .cache_wr_i       (cache_wr),
      .slot_info_valid_i(1'b0),
      .slot_info_slot_i ('0),
      .slot_info_i      ('0),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o      (),
      .retire_valid_o   (retire_valid),
      .retire_ready_i   (retire_ready_i),
      .retire_o         (retire)
  );

  // retire side
  logic pop;
  logic [3:0] pop_count;
  logic [RetireWidth-1:0] marked;

  assign pop = retire_valid[0] && retire_ready_i;

  always_comb begin
    pop_count = '0;
    for (int i = 0; i < RetireWidth; i++) begin
      pop_count = pop_count + 4'(retire_valid[i]);
      marked[i] = retire_valid[i] && retire[i].meta.weight[0];
    end
  end

  // oldest entry written, or a marker
  idx_t head;
  logic head_ready;
  logic [2:0] head_wait_q;

  assign head = u_dut.head_q;
  assign head_ready = busy_q[head] && (written_q[head] || marker_q[head]);

  // shadow updates
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tail_q <= '0;
      rel_q <= '0;
      free_q <= (IdxW + 1)'(RobEntries);
      inflight_q <= '0;
      busy_q <= '0;
      marker_q <= '0;
      written_q <= '0;
      queued_q <= '0;
      cache_wait_q <= '0;
      picked_q <= 1'b0;
      track_q <= '0;
      track_marker_q <= 1'b0;
      track_written_q <= 1'b0;
      track_released_q <= 1'b0;
      track_popped_q <= 1'b0;
      ahead_q <= '0;
      head_wait_q <= '0;
    end else begin
      tail_q <= tail_q + idx_t'(alloc_count);
      rel_q <= rel_q + idx_t'(retired_count);
      free_q <= free_q + (IdxW + 1)'(retired_count) - (IdxW + 1)'(alloc_count);
      inflight_q <= inflight_q + (IdxW + 2)'(alloc_count) - (pop ? (IdxW + 2)'(pop_count) : '0);

      for (int k = 0; k < 8; k++) begin
        if (k < int'(retired_count)) begin
          busy_q[rel_q+idx_t'(k)] <= 1'b0;
          written_q[rel_q+idx_t'(k)] <= 1'b0;
          marker_q[rel_q+idx_t'(k)] <= 1'b0;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (port_valid_i[p]) begin
          written_q[port_entry_i[p]] <= 1'b1;
        end
      end
      for (int c = 0; c < CacheBanks; c++) begin
        cache_wait_q[c]  <= cache_valid_i[c] && !cache_ready[c];
        cache_entry_q[c] <= cache_entry_i[c];
        cache_err_q[c]   <= cache_err_i[c];
        if (cache_valid_i[c]) begin
          queued_q[cache_entry_i[c]] <= !cache_ready[c];
          if (cache_ready[c]) begin
            written_q[cache_entry_i[c]] <= 1'b1;
          end
        end
      end
      for (int j = 0; j < EdgesPerBeat; j++) begin
        if (alloc_valid_i[j]) begin
          busy_q[tail_q+idx_t'(j)]   <= 1'b1;
          marker_q[tail_q+idx_t'(j)] <= alloc_marker_i[j];
        end
        if (alloc_pick[j]) begin
          picked_q <= 1'b1;
          track_q <= tail_q + idx_t'(j);
          track_marker_q <= alloc_marker_i[j];
          ahead_q <= inflight_q - (pop ? (IdxW + 2)'(pop_count) : '0) + (IdxW + 2)'(j);
        end
      end

      // tracked entry written, released and popped
      for (int p = 0; p < 2; p++) begin
        if (port_valid_i[p] && is_track(port_entry_i[p])) begin
          track_written_q <= 1'b1;
        end
      end
      for (int c = 0; c < CacheBanks; c++) begin
        if (cache_valid_i[c] && cache_ready[c] && is_track(cache_entry_i[c])) begin
          track_written_q <= 1'b1;
        end
      end
      if (track_live && 32'(idx_t'(track_q - rel_q)) < 32'(retired_count)) begin
        track_released_q <= 1'b1;
      end
      if (pop && picked_q && !track_popped_q) begin
        if (marked != '0) begin
          track_popped_q <= 1'b1;
        end else begin
          ahead_q <= ahead_q - (IdxW + 2)'(pop_count);
        end
      end
      if (head_ready && retire_ready_i && !u_dut.take[0]) begin
        head_wait_q <= head_wait_q + 1'b1;
      end else begin
        head_wait_q <= '0;
      end
    end
  end

  // proof obligations
  always_comb begin
    if (rst_ni) begin
      // lanes from 0, never more than are allocated
      if (retire_valid != '0) begin
        assert (retire_valid[0]);
        assert ((IdxW + 2)'(pop_count) <= inflight_q);
      end

      // at most one tracked lane, at its allocation position, only once
      if (pop) begin
        assert ((marked & (marked - 1'b1)) == '0);
        if (!picked_q || track_popped_q) begin
          assert (marked == '0);
        end else if (marked == '0) begin
          assert (32'(pop_count) <= 32'(ahead_q));
        end
      end
      for (int i = 0; i < RetireWidth; i++) begin
        if (pop && marked[i] && picked_q && !track_popped_q) begin
          assert (32'(ahead_q) == i);
          assert (track_marker_q || track_written_q);
        end
      end

      // the oldest entry, once ready, leaves while the consumer is ready
      assert (head_wait_q <= 3'(HeadBound));
    end
  end

endmodule
