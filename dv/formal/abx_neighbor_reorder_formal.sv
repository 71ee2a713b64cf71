module abx_neighbor_reorder_formal
  import abx_pkg::*;
#(
    parameter int unsigned RobEntries = 16,
    parameter int unsigned Slots      = 8,
    parameter int unsigned DataBits   = 1,
    parameter int unsigned InfoBits   = 1,
    parameter int unsigned RetireBase = 3,
    parameter int unsigned HeadBound  = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [EdgesPerBeat-1:0]      alloc_valid_i,
    input logic [EdgesPerBeat-1:0]      alloc_marker_i,
    input logic [EdgesPerBeat-1:0]      alloc_last_i,
    input logic [EdgesPerBeat-1:0][6:0] alloc_bytes_i,

    input logic [           1:0]                         port_valid_i,
    input logic [           1:0][$clog2(RobEntries)-1:0] port_entry_i,
    input logic [           1:0]                         port_err_i,
    input logic [           1:0][          DataBits-1:0] port_data_i,
    input logic [CacheBanks-1:0]                         cache_valid_i,
    input logic [CacheBanks-1:0][$clog2(RobEntries)-1:0] cache_entry_i,
    input logic [CacheBanks-1:0]                         cache_err_i,
    input logic [CacheBanks-1:0][          DataBits-1:0] cache_data_i,

    input logic                slot_info_valid_i,
    input logic [InfoBits-1:0] slot_info_node_i,

    input logic retire_ready_i,

    // free choice of the tracked allocation
    input logic       pick_i,
    input logic [1:0] pick_lane_i
);

  localparam int unsigned IdxW = $clog2(RobEntries);
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned UseW = SlotIdxW + 1;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [UseW-1:0] use_t;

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
  // port writes land in the reorder a cycle after the port
  logic [RobEntries-1:0] landing_q;
  logic [RobEntries-1:0] last_q;
  logic [RobEntries-1:0][6:0] bytes_q;
  logic [RobEntries-1:0][SlotIdxW-1:0] slot_q;
  logic [RobEntries-1:0][DataBits-1:0] data_q;
  logic [RobEntries-1:0] err_q;

  // released entries in release order until they pop, because a released
  // entry can be allocated again while it still waits in the output buffer
  typedef struct packed {
    logic marker;
    logic last;
    logic [6:0] bytes;
    logic [SlotIdxW-1:0] slot;
    logic [DataBits-1:0] data;
    logic err;
  } facts_t;

  localparam int unsigned SeqW = IdxW + 1;

  typedef logic [SeqW-1:0] seq_t;

  facts_t [2*RobEntries-1:0] released_q;
  seq_t rel_seq_q;
  seq_t pop_seq_q;

  // slot uses, counted modulo twice the slot count: written by the walker,
  // started by allocation and freed by the last entry's pop
  use_t info_use_q;
  use_t alloc_use_q;
  logic alloc_closed_q;
  use_t free_use_q;
  logic [Slots-1:0][InfoBits-1:0] info_q;
  use_t info_use;

  assign info_use = info_use_q + use_t'(slot_info_valid_i);

  always_comb begin
    if (slot_info_valid_i) begin
      assume (use_t'(info_use_q - free_use_q) < use_t'(Slots));
    end
  end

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

  // allocation: lanes from 0, within the free count, each entry in the
  // slot use of the entry before it unless that one closed its slot
  logic [EdgesPerBeat-1:0] alloc_pick;
  rob_meta_t [EdgesPerBeat-1:0] alloc_meta;
  use_t [EdgesPerBeat-1:0] lane_use;
  use_t alloc_use_next;
  logic alloc_closed_next;

  always_comb begin
    use_t cur;
    logic closed;
    cur = alloc_use_q;
    closed = alloc_closed_q;
    alloc_count = '0;
    for (int j = 0; j < EdgesPerBeat; j++) begin
      lane_use[j] = closed ? cur + 1'b1 : cur;
      alloc_count = alloc_count + 3'(alloc_valid_i[j]);
      alloc_pick[j] = rst_ni && !picked_q && pick_i && pick_lane_i == 2'(j) && alloc_valid_i[j];
      alloc_meta[j] = '0;
      alloc_meta[j].kind = alloc_marker_i[j] ? ENT_MARKER : ENT_DATA;
      alloc_meta[j].slot = slot_t'(lane_use[j][SlotIdxW-1:0]);
      alloc_meta[j].byte_len = alloc_bytes_i[j];
      alloc_meta[j].slot_last = alloc_last_i[j];
      alloc_meta[j].weight[0] = alloc_pick[j];
      assume (alloc_bytes_i[j] <= 7'd64);
      if (j > 0 && alloc_valid_i[j]) begin
        assume (alloc_valid_i[j-1]);
      end
      if (alloc_valid_i[j]) begin
        // the slot's facts are written by then
        assume (use_t'(info_use - lane_use[j]) != '0);
        assume (use_t'(info_use - lane_use[j]) <= use_t'(Slots));
        cur = lane_use[j];
        closed = alloc_last_i[j];
      end
    end
    alloc_use_next = cur;
    alloc_closed_next = closed;
    assume ((IdxW + 1)'(alloc_count) <= free_q);
  end

  // writes: allocated data entries only, each once, port p on parity p
  rob_write_t [1:0] port_wr;
  rob_write_t [CacheBanks-1:0] cache_wr;
  logic [CacheBanks-1:0] cache_ready;
  logic [CacheBanks-1:0] cache_wait_q;
  idx_t [CacheBanks-1:0] cache_entry_q;
  logic [CacheBanks-1:0] cache_err_q;
  logic [CacheBanks-1:0][DataBits-1:0] cache_data_q;

  function automatic logic writable(input idx_t entry);
    return busy_q[entry] && !marker_q[entry] && !written_q[entry] && !queued_q[entry];
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      port_wr[p].entry = rob_idx_t'(port_entry_i[p]);
      port_wr[p].err   = port_err_i[p];
      port_wr[p].data  = line_t'(port_data_i[p]);
      if (port_valid_i[p]) begin
        assume (writable(port_entry_i[p]));
        assume (port_entry_i[p][0] == 1'(p));
      end
    end
    for (int c = 0; c < CacheBanks; c++) begin
      cache_wr[c].entry = rob_idx_t'(cache_entry_i[c]);
      cache_wr[c].err   = cache_err_i[c];
      cache_wr[c].data  = line_t'(cache_data_i[c]);
      if (cache_wait_q[c]) begin
        assume (cache_valid_i[c] && cache_entry_i[c] == cache_entry_q[c]
                && cache_err_i[c] == cache_err_q[c] && cache_data_i[c] == cache_data_q[c]);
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
  slot_t [RetireWidth-1:0] slot_free;
  slot_info_t slot_info;

  always_comb begin
    slot_info = '0;
    slot_info.node = node_t'(slot_info_node_i);
  end

  abx_neighbor_reorder #(
      .RobEntries(RobEntries),
      .DestSlots (Slots),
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
      .slot_info_valid_i(slot_info_valid_i),
      .slot_info_slot_i (slot_t'(info_use_q[SlotIdxW-1:0])),
      .slot_info_i      (slot_info),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o      (slot_free),
      .retire_valid_o   (retire_valid),
      .retire_ready_i   (retire_ready_i),
      .retire_o         (retire)
  );

  // retire side
  logic pop;
  logic [3:0] pop_count;
  logic [RetireWidth-1:0] marked;
  logic [RetireWidth-1:0] pop_last;
  logic [RetireWidth-1:0] pop_last_q;
  logic [RetireWidth-1:0][SlotIdxW-1:0] pop_slot_q;
  logic [3:0] free_count;

  assign pop = retire_valid[0] && retire_ready_i;

  always_comb begin
    pop_count  = '0;
    free_count = '0;
    for (int i = 0; i < RetireWidth; i++) begin
      pop_count   = pop_count + 4'(retire_valid[i]);
      marked[i]   = retire_valid[i] && retire[i].meta.weight[0];
      pop_last[i] = pop && retire_valid[i] && released_q[pop_seq_q+seq_t'(i)].last;
      free_count  = free_count + 4'(pop_last_q[i]);
    end
  end

  function automatic logic is_track(input idx_t entry);
    return track_live && entry == track_q;
  endfunction

  // the tracked entry and every older one not yet released are ready
  logic track_eligible;
  idx_t track_distance;
  logic eligible_q;
  idx_t distance_q;
  logic [4:0] wait_q;

  always_comb begin
    track_distance = track_q - rel_q;
    track_eligible = track_live;
    for (int k = 0; k < RobEntries; k++) begin
      idx_t e;
      e = rel_q + idx_t'(k);
      if (k <= int'(track_distance)
          && !(busy_q[e] && (written_q[e] && !landing_q[e] || marker_q[e]))) begin
        track_eligible = 1'b0;
      end
    end
  end

  // oldest entry written, or a marker
  idx_t head;
  logic head_ready;
  logic [2:0] head_wait_q;

  assign head = u_dut.head;
  assign head_ready = busy_q[head] && (written_q[head] && !landing_q[head] || marker_q[head]);

  // wrap counts for the cover run
  logic [5:0] popped_total_q;
  logic [4:0] freed_total_q;

  // shadow updates
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tail_q <= '0;
      rel_q <= '0;
      rel_seq_q <= '0;
      pop_seq_q <= '0;
      free_q <= (IdxW + 1)'(RobEntries);
      inflight_q <= '0;
      busy_q <= '0;
      marker_q <= '0;
      written_q <= '0;
      queued_q <= '0;
      landing_q <= '0;
      pop_last_q <= '0;
      cache_wait_q <= '0;
      info_use_q <= '0;
      alloc_use_q <= '1;
      alloc_closed_q <= 1'b1;
      free_use_q <= '0;
      picked_q <= 1'b0;
      track_q <= '0;
      track_marker_q <= 1'b0;
      track_written_q <= 1'b0;
      track_released_q <= 1'b0;
      track_popped_q <= 1'b0;
      ahead_q <= '0;
      head_wait_q <= '0;
      eligible_q <= 1'b0;
      distance_q <= '0;
      wait_q <= '0;
      popped_total_q <= '0;
      freed_total_q <= '0;
    end else begin
      tail_q <= tail_q + idx_t'(alloc_count);
      rel_q <= rel_q + idx_t'(retired_count);
      free_q <= free_q + (IdxW + 1)'(retired_count) - (IdxW + 1)'(alloc_count);
      inflight_q <= inflight_q + (IdxW + 2)'(alloc_count) - (pop ? (IdxW + 2)'(pop_count) : '0);
      alloc_use_q <= alloc_use_next;
      alloc_closed_q <= alloc_closed_next;
      info_use_q <= info_use;
      free_use_q <= free_use_q + use_t'(free_count);
      rel_seq_q <= rel_seq_q + seq_t'(retired_count);
      for (int k = 0; k < 8; k++) begin
        idx_t e;
        e = rel_q + idx_t'(k);
        if (k < int'(retired_count)) begin
          released_q[rel_seq_q+seq_t'(k)] <= '{
              marker: marker_q[e],
              last: last_q[e],
              bytes: bytes_q[e],
              slot: slot_q[e],
              data: data_q[e],
              err: err_q[e]
          };
        end
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + seq_t'(pop_count);
        if (popped_total_q < 6'd63) begin
          popped_total_q <= popped_total_q + 6'(pop_count);
        end
      end
      if (freed_total_q < 5'd31) begin
        freed_total_q <= freed_total_q + 5'(free_count);
      end
      if (slot_info_valid_i) begin
        info_q[info_use_q[SlotIdxW-1:0]] <= slot_info_node_i;
      end

      for (int k = 0; k < 8; k++) begin
        if (k < int'(retired_count)) begin
          busy_q[rel_q+idx_t'(k)] <= 1'b0;
          written_q[rel_q+idx_t'(k)] <= 1'b0;
          marker_q[rel_q+idx_t'(k)] <= 1'b0;
        end
      end
      landing_q  <= '0;
      pop_last_q <= pop_last;
      for (int i = 0; i < RetireWidth; i++) begin
        pop_slot_q[i] <= released_q[pop_seq_q+seq_t'(i)].slot;
      end
      for (int p = 0; p < 2; p++) begin
        if (port_valid_i[p]) begin
          landing_q[port_entry_i[p]] <= 1'b1;
          written_q[port_entry_i[p]] <= 1'b1;
          data_q[port_entry_i[p]] <= port_data_i[p];
          err_q[port_entry_i[p]] <= port_err_i[p];
        end
      end
      for (int c = 0; c < CacheBanks; c++) begin
        cache_wait_q[c]  <= cache_valid_i[c] && !cache_ready[c];
        cache_entry_q[c] <= cache_entry_i[c];
        cache_err_q[c]   <= cache_err_i[c];
        cache_data_q[c]  <= cache_data_i[c];
        if (cache_valid_i[c]) begin
          queued_q[cache_entry_i[c]] <= !cache_ready[c];
          if (cache_ready[c]) begin
            written_q[cache_entry_i[c]] <= 1'b1;
            data_q[cache_entry_i[c]] <= cache_data_i[c];
            err_q[cache_entry_i[c]] <= cache_err_i[c];
          end
        end
      end
      for (int j = 0; j < EdgesPerBeat; j++) begin
        if (alloc_valid_i[j]) begin
          busy_q[tail_q+idx_t'(j)]   <= 1'b1;
          marker_q[tail_q+idx_t'(j)] <= alloc_marker_i[j];
          last_q[tail_q+idx_t'(j)]   <= alloc_last_i[j];
          bytes_q[tail_q+idx_t'(j)]  <= alloc_bytes_i[j];
          slot_q[tail_q+idx_t'(j)]   <= lane_use[j][SlotIdxW-1:0];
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

      // ready cycles from the tracked entry's eligibility to its release
      if (track_eligible && !eligible_q) begin
        eligible_q <= 1'b1;
        distance_q <= track_distance;
      end
      if (track_eligible && retire_ready_i && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // proof obligations: order, once and the bound here, and each lane's facts
  // in a run of their own, which is too slow to go as deep
`ifndef FORMAL_FACTS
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

      // nothing pops before its release is counted
      if (pop) begin
        assert (32'(pop_count) <= 32'(seq_t'(rel_seq_q - pop_seq_q)));
      end

      // the oldest entry, once ready, leaves while the consumer is ready
      assert (head_wait_q <= 3'(HeadBound));

      // an eligible tracked entry leaves within its bound of ready cycles,
      // two entries per cycle being the least that fits the retire budget
      if (eligible_q && !track_released_q) begin
        assert (32'(wait_q) <= RetireBase + 32'(distance_q) / 2);
      end
    end
  end
`else
  always_comb begin
    if (rst_ni) begin
      // every popped lane carries its own entry's facts, line and slot facts
      for (int i = 0; i < RetireWidth; i++) begin
        facts_t facts;
        facts = released_q[pop_seq_q+seq_t'(i)];
        if (pop && retire_valid[i]) begin
          assert (retire[i].meta.kind == (facts.marker ? ENT_MARKER : ENT_DATA));
          assert (retire[i].meta.byte_len == facts.bytes);
          assert (retire[i].meta.slot == slot_t'(facts.slot));
          assert (retire[i].meta.slot_last == facts.last);
          assert (retire[i].info.node[InfoBits-1:0] == info_q[facts.slot]);
          if (!facts.marker) begin
            assert (retire[i].data[DataBits-1:0] == facts.data);
            assert (retire[i].data_err == facts.err);
          end
        end
        assert (slot_free_valid[i] == pop_last_q[i]);
        if (pop_last_q[i]) begin
          assert (slot_free[i] == slot_t'(pop_slot_q[i]));
        end
      end
    end
  end
`endif

`ifdef FORMAL_COVER
  // one full wrap of the entries, the output buffer and the slot table. the
  // consumer never waits here, which only shortens the search for the traces.
  always_comb begin
    assume (retire_ready_i);
    if (rst_ni) begin
      cover (popped_total_q > 6'(RobEntries));
      cover (freed_total_q > 5'(Slots));
    end
  end
`endif

endmodule
