`include "abx_assert.svh"

module abx_neighbor_reorder
  import abx_pkg::*;
#(
    parameter int unsigned RobEntries = 1024,
    parameter int unsigned DestSlots  = DefDestSlots,
    parameter int unsigned FeatPorts  = DefFeatPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // allocation from gather issue
    input  logic      [EdgesPerBeat-1:0] alloc_valid_i,
    input  rob_meta_t [EdgesPerBeat-1:0] alloc_meta_i,
    output logic      [             3:0] retired_count_o,

    // returns
    input  logic       [           1:0] port_wr_valid_i,
    input  rob_write_t [           1:0] port_wr_i,
    input  logic       [CacheBanks-1:0] cache_wr_valid_i,
    output logic       [CacheBanks-1:0] cache_wr_ready_o,
    input  rob_write_t [CacheBanks-1:0] cache_wr_i,

    // slot table
    input logic       slot_info_valid_i,
    input slot_t      slot_info_slot_i,
    input slot_info_t slot_info_i,

    output logic  [RetireWidth-1:0] slot_free_valid_o,
    output slot_t [RetireWidth-1:0] slot_free_o,

    // in-order retire
    output logic    [RetireWidth-1:0] retire_valid_o,
    input  logic                      retire_ready_i,
    output retire_t [RetireWidth-1:0] retire_o
);

  localparam int unsigned Banks = 8;
  localparam int unsigned BankW = 3;
  localparam int unsigned BankDepth = RobEntries / Banks;
  localparam int unsigned RowW = $clog2(BankDepth);
  localparam int unsigned IdxW = $clog2(RobEntries);
  localparam int unsigned MetaW = $bits(rob_meta_t);
  localparam int unsigned BytesW = 7;
  localparam int unsigned SumW = 10;
  localparam int unsigned SlotRows = DestSlots / Banks;
  localparam int unsigned SlotRowW = (SlotRows > 1) ? $clog2(SlotRows) : 1;
  localparam int unsigned LaneW3 = 3;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [RowW-1:0] row_t;

  function automatic logic [BankW-1:0] bank_of(input rob_idx_t entry);
    return BankW'(entry & rob_idx_t'(Banks - 1));
  endfunction

  function automatic row_t row_of(input rob_idx_t entry);
    return row_t'(entry >> BankW);
  endfunction

  // pointers
  idx_t head_q;
  idx_t tail_q;
  logic [IdxW:0] count_q;
  logic [LaneW3:0] alloc_count;
  logic [LaneW3:0] take_count;

  always_comb begin
    alloc_count = '0;
    for (int j = 0; j < EdgesPerBeat; j++) begin
      alloc_count = alloc_count + (LaneW3 + 1)'(alloc_valid_i[j]);
    end
  end

  // allocation lanes land in distinct banks
  logic [Banks-1:0] alloc_hit;
  row_t [Banks-1:0] alloc_row;
  rob_meta_t [Banks-1:0] alloc_bank_meta;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [BankW-1:0] lane;
      lane = BankW'(b) - tail_q[BankW-1:0];
      alloc_hit[b] = 1'b0;
      alloc_bank_meta[b] = alloc_meta_i[0];
      alloc_row[b] = row_t'((tail_q + idx_t'(lane)) >> BankW);
      if (32'(lane) < EdgesPerBeat) begin
        alloc_hit[b] = alloc_valid_i[lane[1:0]];
        alloc_bank_meta[b] = alloc_meta_i[lane[1:0]];
      end
    end
  end

  // no cache write is taken before the first cycle out of reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // port returns are registered at the border, so that the cache's ready
  // comes from flops and no path runs from a port to an output
  logic [1:0] port_valid_q;
  rob_write_t [1:0] port_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= '0;
    end else begin
      port_valid_q[0] <= port_wr_valid_i[0];
      port_valid_q[1] <= port_wr_valid_i[1] && (FeatPorts > 1);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_port_reg
    always_ff @(posedge clk_i) begin
      if (port_wr_valid_i[p]) begin
        port_wr_q[p] <= port_wr_i[p];
      end
    end
  end

  // write switch: cache bank b writes reorder bank b only, and a port write
  // wins the bank
  logic [1:0] port_active;
  logic [Banks-1:0] wr_en;
  row_t [Banks-1:0] wr_row;
  line_t [Banks-1:0] wr_data;
  logic [Banks-1:0] wr_err;
  logic [Banks-1:0][1:0] port_hit;
  logic [Banks-1:0] cache_ready;
  logic [Banks-1:0] cache_take;

  assign port_active = port_valid_q;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int p = 0; p < 2; p++) begin
        port_hit[b][p] = port_active[p] && bank_of(port_wr_q[p].entry) == BankW'(b);
      end
      cache_ready[b] = active_q && port_hit[b] == '0;
      cache_take[b] = cache_wr_valid_i[b] && cache_ready[b];
      wr_en[b] = port_hit[b] != '0 || cache_take[b];
      if (port_hit[b][1]) begin
        wr_row[b]  = row_of(port_wr_q[1].entry);
        wr_data[b] = port_wr_q[1].data;
        wr_err[b]  = port_wr_q[1].err;
      end else if (port_hit[b][0]) begin
        wr_row[b]  = row_of(port_wr_q[0].entry);
        wr_data[b] = port_wr_q[0].data;
        wr_err[b]  = port_wr_q[0].err;
      end else begin
        wr_row[b]  = row_of(cache_wr_i[b].entry);
        wr_data[b] = cache_wr_i[b].data;
        wr_err[b]  = cache_wr_i[b].err;
      end
    end
  end

  assign cache_wr_ready_o = cache_ready;

  // select state
  logic [Banks-1:0] front_valid_q;
  logic [Banks-1:0][BytesW-1:0] bytes_here;
  logic [Banks-1:0][BytesW-1:0] bytes_next;
  logic [Banks-1:0][BytesW-1:0] bytes_after;
  logic [Banks-1:0] bank_ok;
  logic [Banks-1:0] bank_take;
  row_t [Banks-1:0] cand_row;
  logic go;

  // per-bank arrays
  logic [Banks-1:0] rd_en;
  line_t [Banks-1:0] rd_data;
  rob_meta_t [Banks-1:0] rd_meta;
  logic [Banks-1:0] rd_err;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [BankDepth-1:0] valid_q;
    logic [BytesW-1:0] bytes_q[BankDepth];
    logic [BytesW-1:0] alloc_bytes;
    logic alloc_marker;
    row_t cand_row_q;
    row_t next_row_q;
    row_t after_row;
    logic valid_here;
    logic valid_next;

    assign alloc_marker = alloc_bank_meta[b].kind == ENT_MARKER;
    assign alloc_bytes  = alloc_marker ? '0 : alloc_bank_meta[b].byte_len;

    // the bank's first entry at or after the head, held in flops so that no
    // add of the head sits before the array reads
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_row_q <= '0;
        next_row_q <= row_t'(1);
      end else if (bank_take[b]) begin
        cand_row_q <= next_row_q;
        next_row_q <= next_row_q + 1'b1;
      end
    end

    assign cand_row[b] = cand_row_q;
    assign after_row   = next_row_q + 1'b1;

    logic [BankW-1:0] head_lane;
    assign head_lane = BankW'(b) - head_q[BankW-1:0];

    `ABX_ASSERT(CandidateFollowsHead, cand_row_q == row_t'((head_q + idx_t'(head_lane)) >> BankW))
    `ABX_ASSERT(NextFollowsCandidate, next_row_q == cand_row_q + 1'b1)

    abx_ram_1r1w #(
        .Depth(BankDepth),
        .Width(LineW)
    ) u_data (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en[b]),
        .wr_addr_i(wr_row[b]),
        .wr_data_i(wr_data[b]),
        .rd_en_i  (rd_en[b]),
        .rd_addr_i(cand_row[b]),
        .rd_data_o(rd_data[b])
    );

    abx_ram_1r1w #(
        .Depth(BankDepth),
        .Width(1)
    ) u_err (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en[b]),
        .wr_addr_i(wr_row[b]),
        .wr_data_i(wr_err[b]),
        .rd_en_i  (rd_en[b]),
        .rd_addr_i(cand_row[b]),
        .rd_data_o(rd_err[b])
    );

    abx_ram_1r1w #(
        .Depth(BankDepth),
        .Width(MetaW)
    ) u_meta (
        .clk_i    (clk_i),
        .wr_en_i  (alloc_hit[b]),
        .wr_addr_i(alloc_row[b]),
        .wr_data_i(alloc_bank_meta[b]),
        .rd_en_i  (rd_en[b]),
        .rd_addr_i(cand_row[b]),
        .rd_data_o(rd_meta[b])
    );

    // the read starts whenever the bank's entry is ready to leave, taken or
    // not, so that the consumer's ready does not reach the macro enables.
    // the entry is valid by then, so no write meets the read.
    assign rd_en[b] = bank_ok[b];

    // useful bytes per entry, flops so that the select needs no read
    always_ff @(posedge clk_i) begin
      if (alloc_hit[b]) begin
        bytes_q[alloc_row[b]] <= alloc_bytes;
      end
    end

    // valid bits, formed with and without the take so that the take picks
    // one at the flops
    logic [BankDepth-1:0] valid_set;
    logic [BankDepth-1:0] valid_taken;

    always_comb begin
      valid_set = valid_q;
      for (int p = 0; p < 2; p++) begin
        if (port_hit[b][p]) begin
          valid_set[row_of(port_wr_q[p].entry)] = 1'b1;
        end
      end
      if (cache_take[b]) begin
        valid_set[row_of(cache_wr_i[b].entry)] = 1'b1;
      end
      if (alloc_hit[b] && alloc_marker) begin
        valid_set[alloc_row[b]] = 1'b1;
      end
      valid_taken = valid_set;
      valid_taken[cand_row[b]] = 1'b0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= bank_take[b] ? valid_taken : valid_set;
      end
    end

    // the two rows that can be the candidate next cycle, with this cycle's
    // writes passed through, each source compared on its own so that the
    // write select is not in the way. a marker is not passed through,
    // because the byte budget of the next cycle is formed now, before its
    // bytes are in.
    always_comb begin
      valid_here = valid_q[cand_row[b]]
          || cache_take[b] && row_of(cache_wr_i[b].entry) == cand_row[b];
      valid_next = valid_q[next_row_q]
          || cache_take[b] && row_of(cache_wr_i[b].entry) == next_row_q;
      for (int p = 0; p < 2; p++) begin
        valid_here = valid_here || port_hit[b][p] && row_of(port_wr_q[p].entry) == cand_row[b];
        valid_next = valid_next || port_hit[b][p] && row_of(port_wr_q[p].entry) == next_row_q;
      end
    end

    assign bytes_here[b]  = bytes_q[cand_row[b]];
    assign bytes_next[b]  = bytes_q[next_row_q];
    assign bytes_after[b] = bytes_q[after_row];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        front_valid_q[b] <= 1'b0;
      end else begin
        front_valid_q[b] <= bank_take[b] ? valid_next : valid_here;
      end
    end
  end

  // byte budget, one cycle ahead. the bytes of the sixteen entries from the
  // head are held in lane order, and for every count the select may take now
  // the lanes of the next cycle that fit in one beat are formed from them,
  // so that the count only picks one set.
  logic [3*Banks-1:0][BytesW-1:0] ahead_rows;
  logic [Banks:0][2*Banks-1:0][BytesW-1:0] ahead_shift;
  logic [2*Banks-1:0][BytesW-1:0] ahead_bytes_q;
  logic [Banks:0][RetireWidth-1:0] fit_after;
  logic [RetireWidth-1:0] fit_q;

  always_comb begin
    for (int k = 0; k < 3 * Banks; k++) begin
      logic [BankW-1:0] b;
      b = head_q[BankW-1:0] + BankW'(k);
      if (k < Banks) begin
        ahead_rows[k] = bytes_here[b];
      end else if (k < 2 * Banks) begin
        ahead_rows[k] = bytes_next[b];
      end else begin
        ahead_rows[k] = bytes_after[b];
      end
    end
    for (int n = 0; n <= Banks; n++) begin
      for (int m = 0; m < 2 * Banks; m++) begin
        ahead_shift[n][m] = ahead_rows[n+m];
      end
    end
  end

  // window sums built from pairs and fours, so that no sum is a long chain
  always_comb begin
    logic [2*Banks-2:0][BytesW:0] pair;
    logic [2*Banks-4:0][BytesW+1:0] four;
    for (int m = 0; m < 2 * Banks - 1; m++) begin
      pair[m] = (BytesW + 1)'(ahead_bytes_q[m]) + (BytesW + 1)'(ahead_bytes_q[m+1]);
    end
    for (int m = 0; m < 2 * Banks - 3; m++) begin
      four[m] = (BytesW + 2)'(pair[m]) + (BytesW + 2)'(pair[m+2]);
    end
    for (int n = 0; n <= Banks; n++) begin
      for (int i = 0; i < RetireWidth; i++) begin
        logic [SumW-1:0] total;
        case (i)
          0: total = SumW'(ahead_bytes_q[n]);
          1: total = SumW'(pair[n]);
          2: total = SumW'(pair[n]) + SumW'(ahead_bytes_q[n+2]);
          3: total = SumW'(four[n]);
          4: total = SumW'(four[n]) + SumW'(ahead_bytes_q[n+4]);
          5: total = SumW'(four[n]) + SumW'(pair[n+4]);
          6: total = SumW'(four[n]) + SumW'(pair[n+4]) + SumW'(ahead_bytes_q[n+6]);
          default: total = SumW'(four[n]) + SumW'(four[n+4]);
        endcase
        fit_after[n][i] = total <= SumW'(RetireBytes);
      end
    end
  end

  // retire select, rotated by a one-hot copy of the head so that the select
  // does not share the fan-out of the head's low bits. each next state is
  // formed for the ready lanes and for no take, and go picks one at the
  // flops, because go follows the consumer's ready.
  logic [Banks-1:0] head_onehot_q;
  logic [RetireWidth-1:0] lane_valid;
  logic [RetireWidth-1:0] lane_ok;
  logic [LaneW3:0] ok_count;
  logic [RetireWidth-1:0] take;
  logic [Banks:0] take_onehot;
  logic [Banks:0] ok_onehot;
  logic [Banks-1:0] head_onehot_ok;
  logic [RetireWidth-1:0] fit_ok;
  logic [2*Banks-1:0][BytesW-1:0] ahead_ok;

  always_comb begin
    logic all_valid;
    all_valid = 1'b1;
    for (int i = 0; i < RetireWidth; i++) begin
      lane_valid[i] = 1'b0;
      for (int h = 0; h < Banks; h++) begin
        logic [BankW-1:0] b;
        b = BankW'(h + i);
        lane_valid[i] = lane_valid[i] | head_onehot_q[h] & front_valid_q[b];
      end
      all_valid  = all_valid && lane_valid[i];
      lane_ok[i] = all_valid && fit_q[i];
    end
    for (int b = 0; b < Banks; b++) begin
      bank_ok[b] = 1'b0;
      for (int h = 0; h < Banks; h++) begin
        logic [BankW-1:0] lane;
        lane = BankW'(b - h);
        bank_ok[b] = bank_ok[b] | head_onehot_q[h] & lane_ok[lane];
      end
    end
    ok_count = '0;
    for (int i = 0; i < RetireWidth; i++) begin
      ok_count = ok_count + (LaneW3 + 1)'(lane_ok[i]);
    end
  end

  assign take = go ? lane_ok : '0;
  assign bank_take = go ? bank_ok : '0;
  assign take_count = go ? ok_count : '0;

  // the lanes that are ready are always a run from lane 0, so the count is
  // also found one-hot from the run's end, without the adder
  always_comb begin
    ok_onehot[0] = !lane_ok[0];
    for (int n = 1; n < Banks; n++) begin
      ok_onehot[n] = lane_ok[n-1] && !lane_ok[n];
    end
    ok_onehot[Banks] = lane_ok[Banks-1];
    head_onehot_ok = '0;
    fit_ok = '0;
    ahead_ok = '0;
    for (int n = 0; n <= Banks; n++) begin
      if (ok_onehot[n]) begin
        head_onehot_ok = head_onehot_ok | Banks'({head_onehot_q, head_onehot_q} >> (Banks - n));
        fit_ok = fit_ok | fit_after[n];
        ahead_ok = ahead_ok | ahead_shift[n];
      end
    end
  end

  assign take_onehot = go ? ok_onehot : (Banks + 1)'(1);

  // this cycle's allocations enter the byte window after the count's
  // select, at their distance from the next head, because the allocation
  // arrives late. lane j of the allocation is entry head + count_q + j.
  logic [3*Banks-1:0] alloc_distance;
  logic [EdgesPerBeat-1:0][BytesW-1:0] alloc_lane_bytes;
  logic [2*Banks-1:0][BytesW-1:0] ahead_go;
  logic [2*Banks-1:0][BytesW-1:0] ahead_stop;

  always_comb begin
    for (int d = 0; d < 3 * Banks; d++) begin
      alloc_distance[d] = count_q == (IdxW + 1)'(d);
    end
    for (int j = 0; j < EdgesPerBeat; j++) begin
      alloc_lane_bytes[j] = (alloc_meta_i[j].kind == ENT_MARKER) ? '0
          : BytesW'(alloc_meta_i[j].byte_len);
    end
    for (int m = 0; m < 2 * Banks; m++) begin
      logic land_go;
      logic land_stop;
      logic [BytesW-1:0] bytes_go;
      logic [BytesW-1:0] bytes_stop;
      land_go = 1'b0;
      land_stop = 1'b0;
      bytes_go = '0;
      bytes_stop = '0;
      for (int j = 0; j < EdgesPerBeat; j++) begin
        logic at_go;
        logic at_stop;
        at_go = 1'b0;
        for (int n = 0; n <= Banks; n++) begin
          if (n + m >= j) begin
            at_go = at_go | ok_onehot[n] & alloc_distance[n+m-j];
          end
        end
        at_go   = at_go && alloc_valid_i[j];
        at_stop = 1'b0;
        if (m >= j) begin
          at_stop = alloc_distance[m-j] && alloc_valid_i[j];
        end
        land_go = land_go | at_go;
        land_stop = land_stop | at_stop;
        bytes_go = bytes_go | {BytesW{at_go}} & alloc_lane_bytes[j];
        bytes_stop = bytes_stop | {BytesW{at_stop}} & alloc_lane_bytes[j];
      end
      ahead_go[m]   = land_go ? bytes_go : ahead_ok[m];
      ahead_stop[m] = land_stop ? bytes_stop : ahead_shift[0][m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q <= '1;
      ahead_bytes_q <= '0;
      head_onehot_q <= Banks'(1);
    end else if (go) begin
      head_onehot_q <= head_onehot_ok;
      fit_q <= fit_ok;
      ahead_bytes_q <= ahead_go;
    end else begin
      fit_q <= fit_after[0];
      ahead_bytes_q <= ahead_stop;
    end
  end

  logic [3:0] retired_count_q;
  logic [IdxW:0] count_left;

  assign count_left = count_q - (IdxW + 1)'(ok_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      retired_count_q <= '0;
    end else begin
      if (go) begin
        head_q  <= head_q + idx_t'(ok_count);
        count_q <= count_left + (IdxW + 1)'(alloc_count);
      end else begin
        count_q <= count_q + (IdxW + 1)'(alloc_count);
      end
      tail_q <= tail_q + idx_t'(alloc_count);
      retired_count_q <= take_count;
    end
  end

  assign retired_count_o = retired_count_q;

  // read stage
  logic inflight_q;
  logic [RetireWidth-1:0] s1_take_q;
  logic [BankW-1:0] s1_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
      s1_take_q  <= '0;
      s1_head_q  <= '0;
    end else begin
      inflight_q <= take[0];
      s1_take_q  <= take;
      s1_head_q  <= head_q[BankW-1:0];
    end
  end

  retire_t [RetireWidth-1:0] s1_lane;
  slot_info_t [Banks-1:0] slot_bank_info;
  slot_t first_slot;
  logic unused_slot_bits;

  always_comb begin
    for (int i = 0; i < RetireWidth; i++) begin
      logic [BankW-1:0] b;
      b = s1_head_q + BankW'(i);
      s1_lane[i].meta = rd_meta[b];
      s1_lane[i].data = rd_data[b];
      s1_lane[i].data_err = rd_err[b];
      s1_lane[i].info = slot_bank_info[s1_lane[i].meta.slot[BankW-1:0]];
    end
  end

  assign first_slot = rd_meta[s1_head_q].slot;

  // slot table writes, registered at the border because the walker's load
  // enable arrives late and fans out to every row; an entry of the slot
  // retires several cycles after its load in any case
  logic slot_wr_valid_q;
  slot_t slot_wr_slot_q;
  slot_info_t slot_wr_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wr_valid_q <= 1'b0;
    end else begin
      slot_wr_valid_q <= slot_info_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_info_valid_i) begin
      slot_wr_slot_q <= slot_info_slot_i;
      slot_wr_info_q <= slot_info_i;
    end
  end

  // slot table, banked by slot number because one beat spans at most eight
  // consecutive slots
  for (genvar sb = 0; sb < Banks; sb++) begin : g_slot_bank
    slot_info_t rows_q[SlotRows];
    logic [BankW-1:0] read_lane;
    logic [SlotRowW-1:0] read_row;

    assign read_lane = BankW'(sb) - first_slot[BankW-1:0];

    always_ff @(posedge clk_i) begin
      if (slot_wr_valid_q && slot_wr_slot_q[BankW-1:0] == BankW'(sb)) begin
        rows_q[slot_wr_slot_q[BankW+:SlotRowW]] <= slot_wr_info_q;
      end
    end

    always_comb begin
      read_row = SlotRowW'((first_slot + slot_t'(read_lane)) >> BankW);
      if (32'(read_row) >= SlotRows) begin
        read_row = '0;
      end
    end

    assign slot_bank_info[sb] = rows_q[read_row];
  end

  // slot numbers are wider than the table at small sizes
  assign unused_slot_bits = ^{slot_wr_slot_q, first_slot};

  // two-beat output buffer, sized so that the read never waits on ready
  logic [1:0][RetireWidth-1:0] buf_valid_q;
  retire_t [1:0][RetireWidth-1:0] buf_lane_q;
  logic buf_wr_q;
  logic buf_rd_q;
  logic [1:0] buf_count_q;
  logic pop;

  // the buffer has room for the next beat if it holds at most one beat with
  // the one in flight, or two that a pop now makes room for
  logic room_early;
  logic room_on_pop;

  assign pop = buf_count_q != '0 && retire_ready_i;
  assign room_early = (3'(buf_count_q) + 3'(inflight_q)) < 3'd2;
  assign room_on_pop = (3'(buf_count_q) + 3'(inflight_q)) == 3'd2;
  assign go = room_early || room_on_pop && retire_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q <= 1'b0;
      buf_rd_q <= 1'b0;
      buf_count_q <= '0;
      buf_valid_q <= '0;
    end else begin
      if (inflight_q) begin
        buf_wr_q <= !buf_wr_q;
        buf_valid_q[buf_wr_q] <= s1_take_q;
      end
      if (pop) begin
        buf_rd_q <= !buf_rd_q;
      end
      buf_count_q <= buf_count_q + 2'(inflight_q) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      buf_lane_q[buf_wr_q] <= s1_lane;
    end
  end

  assign retire_valid_o = (buf_count_q != '0) ? buf_valid_q[buf_rd_q] : '0;
  assign retire_o = buf_lane_q[buf_rd_q];

  // slots close in the cycle after their last entry leaves, from a flop,
  // because the pop follows the consumer's ready
  logic  [RetireWidth-1:0] slot_free_valid_q;
  slot_t [RetireWidth-1:0] slot_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_valid_q <= '0;
    end else begin
      for (int i = 0; i < RetireWidth; i++) begin
        slot_free_valid_q[i] <= pop && retire_valid_o[i] && retire_o[i].meta.slot_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      for (int i = 0; i < RetireWidth; i++) begin
        slot_free_q[i] <= retire_o[i].meta.slot;
      end
    end
  end

  assign slot_free_valid_o = slot_free_valid_q;
  assign slot_free_o = slot_free_q;

  // checks
  `ABX_ASSERT_NEVER(PortBankClash, port_active[0] && port_active[1] && bank_of(port_wr_q[0].entry
                    ) == bank_of(port_wr_q[1].entry))
  `ABX_ASSERT_IMPLIES(PortOneOddOnly, port_active[1], port_wr_q[1].entry[0])
  `ABX_ASSERT_NEVER(RobOverflow, count_q + (IdxW + 1)'(alloc_count) > (IdxW + 1)'(RobEntries))
  `ABX_ASSERT_NEVER(RetireBeyondCount, (IdxW + 1)'(take_count) > count_q)
  `ABX_ASSERT_NEVER(
      AllocLanesGap,
      alloc_valid_i[1] && !alloc_valid_i[0] || alloc_valid_i[2] && !alloc_valid_i[1] || alloc_valid_i[3] && !alloc_valid_i[2])
  `ABX_ASSERT(HeadOneHot, head_onehot_q == Banks'(1) << head_q[BankW-1:0])
  `ABX_ASSERT(TakeIsRun, $onehot(take_onehot))
  `ABX_ASSERT_NEVER(BufferOverflow, 3'(buf_count_q) + 3'(inflight_q) > 3'd2 + 3'(pop))
  `ABX_ASSERT_HANDSHAKE(RetireStable, retire_valid_o[0], retire_ready_i, retire_valid_o)
  `ABX_ASSERT_IMPLIES(RetireLanesFromZero, retire_valid_o != '0, retire_valid_o[0])
  `ABX_ASSERT_KNOWN(RetireReadyKnown, retire_ready_i)
  `ABX_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `ABX_ASSERT_KNOWN(PortValidKnown, port_wr_valid_i)
  `ABX_ASSERT_KNOWN(CacheValidKnown, cache_wr_valid_i)

  for (genvar c = 0; c < CacheBanks; c++) begin : g_cache_checks
    `ABX_ASSERT_HANDSHAKE(CacheWriteStable, cache_wr_valid_i[c], cache_wr_ready_o[c], cache_wr_i[c])
    `ABX_ASSERT_IMPLIES(CacheWriteInBank, cache_wr_valid_i[c],
                        bank_of(cache_wr_i[c].entry) == BankW'(c))
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    `ABX_ASSERT(BankTakeIsRotatedTake, bank_take[b] == take[BankW'(b)-head_q[BankW-1:0]])
  end

  for (genvar i = 1; i < RetireWidth; i++) begin : g_lane_checks
    slot_t prev_slot;
    assign prev_slot = s1_lane[i-1].meta.slot;
    `ABX_ASSERT_IMPLIES(SlotsConsecutive, inflight_q && s1_take_q[i],
                        s1_lane[i].meta.slot == prev_slot
                        || s1_lane[i].meta.slot == ((32'(prev_slot) == DestSlots - 1) ? '0
                        : prev_slot + 1'b1))
  end

  if (DestSlots % Banks != 0 || RobEntries % Banks != 0 || (1 << IdxW) != RobEntries
      || CacheBanks != Banks)
  begin : g_bad_size
    $error("reorder sizes must be powers of two and slots a multiple of eight");
  end

`ifndef SYNTHESIS
  // entry life cycle, for the checks only
  logic [RobEntries-1:0] allocated_q;
  logic [RobEntries-1:0] marker_q;
  logic [RobEntries-1:0] written_q;
  logic [Banks-1:0] wr_fault;
  logic [RetireWidth-1:0] retire_fault;
  logic [EdgesPerBeat-1:0] alloc_fault;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      idx_t e;
      e = {wr_row[b], BankW'(b)};
      wr_fault[b] = wr_en[b] && (!allocated_q[e] || marker_q[e] || written_q[e]);
    end
    for (int i = 0; i < RetireWidth; i++) begin
      idx_t e;
      e = head_q + idx_t'(i);
      retire_fault[i] = take[i] && (!allocated_q[e] || !(written_q[e] || marker_q[e]));
    end
    for (int j = 0; j < EdgesPerBeat; j++) begin
      idx_t e;
      e = tail_q + idx_t'(j);
      alloc_fault[j] = alloc_valid_i[j] && allocated_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      marker_q <= '0;
      written_q <= '0;
    end else begin
      for (int i = 0; i < RetireWidth; i++) begin
        if (take[i]) begin
          allocated_q[head_q+idx_t'(i)] <= 1'b0;
          written_q[head_q+idx_t'(i)]   <= 1'b0;
        end
      end
      for (int b = 0; b < Banks; b++) begin
        if (wr_en[b]) begin
          written_q[{wr_row[b], BankW'(b)}] <= 1'b1;
        end
      end
      for (int j = 0; j < EdgesPerBeat; j++) begin
        if (alloc_valid_i[j]) begin
          allocated_q[tail_q+idx_t'(j)] <= 1'b1;
          marker_q[tail_q+idx_t'(j)] <= alloc_meta_i[j].kind == ENT_MARKER;
        end
      end
    end
  end

  `ABX_ASSERT_NEVER(WriteToFreeOrWrittenEntry, wr_fault != '0)
  `ABX_ASSERT_NEVER(RetireUnwrittenEntry, retire_fault != '0)
  `ABX_ASSERT_NEVER(AllocateBusyEntry, alloc_fault != '0)
`endif

`ifndef SYNTHESIS
  // allocation order carried to the retire port, for the checks only
  logic [31:0] alloc_seq_q;
  logic [31:0] pop_seq_q;
  logic [31:0] entry_seq_q[RobEntries];
  logic [RetireWidth-1:0][31:0] s1_seq_q;
  logic [1:0][RetireWidth-1:0][31:0] buf_seq_q;
  logic [RetireWidth-1:0] seq_fault;
  logic [3:0] pop_count;
  logic head_ready;
  logic [1:0] head_wait_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < EdgesPerBeat; j++) begin
      if (alloc_valid_i[j]) begin
        entry_seq_q[tail_q+idx_t'(j)] <= alloc_seq_q + 32'(j);
      end
    end
    for (int i = 0; i < RetireWidth; i++) begin
      s1_seq_q[i] <= entry_seq_q[head_q+idx_t'(i)];
    end
    if (inflight_q) begin
      buf_seq_q[buf_wr_q] <= s1_seq_q;
    end
  end

  always_comb begin
    pop_count = '0;
    for (int i = 0; i < RetireWidth; i++) begin
      seq_fault[i] = pop && retire_valid_o[i] && buf_seq_q[buf_rd_q][i] != pop_seq_q + 32'(i);
      pop_count = pop_count + 4'(retire_valid_o[i]);
    end
  end

  // the oldest entry is ready once written, or at once for a marker
  assign head_ready = allocated_q[head_q] && (written_q[head_q] || marker_q[head_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_seq_q <= '0;
      pop_seq_q   <= '0;
      head_wait_q <= '0;
    end else begin
      alloc_seq_q <= alloc_seq_q + 32'(alloc_count);
      if (pop) begin
        pop_seq_q <= pop_seq_q + 32'(pop_count);
      end
      if (head_ready && retire_ready_i && !take[0]) begin
        head_wait_q <= head_wait_q + 1'b1;
      end else begin
        head_wait_q <= '0;
      end
    end
  end

  `ABX_ASSERT_NEVER(RetireOutOfOrder, seq_fault != '0)
  `ABX_ASSERT_NEVER(RetireBeyondAllocation, pop && 32'(pop_count) > alloc_seq_q - pop_seq_q)
  `ABX_ASSERT_NEVER(HeadRetireLate, head_wait_q == 2'd2)
`endif

endmodule
