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
  localparam int unsigned LaneW3 = 3;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [RowW-1:0] row_t;

  function automatic logic [BankW-1:0] bank_of(input rob_idx_t entry);
    return BankW'(entry & rob_idx_t'(Banks - 1));
  endfunction

  function automatic row_t row_of(input rob_idx_t entry);
    return row_t'(entry >> BankW);
  endfunction

  // allocation pointer
  idx_t tail_q;
  logic [LaneW3:0] alloc_count;

  always_comb begin
    alloc_count = '0;
    for (int j = 0; j < EdgesPerBeat; j++) begin
      alloc_count = alloc_count + (LaneW3 + 1)'(alloc_valid_i[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= tail_q + idx_t'(alloc_count);
    end
  end

  // distinct allocation banks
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

  // registered port returns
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

  // write switch, ports first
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
  idx_t head;
  logic [RetireWidth-1:0] take;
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

    // bank front after the head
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
    assign head_lane = BankW'(b) - head[BankW-1:0];

    `ABX_ASSERT(CandidateFollowsHead, cand_row_q == row_t'((head + idx_t'(head_lane)) >> BankW))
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

    // the read starts whenever the bank's entry is ready, taken or not. the entry is
    // valid by then, so no write meets the read.
    assign rd_en[b] = bank_ok[b];

    // useful bytes per entry
    always_ff @(posedge clk_i) begin
      if (alloc_hit[b]) begin
        bytes_q[alloc_row[b]] <= alloc_bytes;
      end
    end

    // valid bits for both takes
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

    // the next candidate rows, with this cycle's writes passed through. a marker is not
    // passed through, because the next byte budget is formed before its bytes are in.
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

  // budget, select and pointers
  abx_neighbor_reorder_select #(
      .RobEntries(RobEntries)
  ) u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_meta_i   (alloc_meta_i),
      .alloc_count_i  (alloc_count),
      .front_valid_i  (front_valid_q),
      .bytes_here_i   (bytes_here),
      .bytes_next_i   (bytes_next),
      .bytes_after_i  (bytes_after),
      .go_i           (go),
      .head_o         (head),
      .take_o         (take),
      .bank_ok_o      (bank_ok),
      .bank_take_o    (bank_take),
      .retired_count_o(retired_count_o)
  );

  // read stage and output buffer
  abx_neighbor_reorder_retire #(
      .DestSlots(DestSlots)
  ) u_retire (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_i           (take),
      .head_bank_i      (head[BankW-1:0]),
      .go_o             (go),
      .rd_data_i        (rd_data),
      .rd_meta_i        (rd_meta),
      .rd_err_i         (rd_err),
      .slot_info_valid_i(slot_info_valid_i),
      .slot_info_slot_i (slot_info_slot_i),
      .slot_info_i      (slot_info_i),
      .slot_free_valid_o(slot_free_valid_o),
      .slot_free_o      (slot_free_o),
      .retire_valid_o   (retire_valid_o),
      .retire_ready_i   (retire_ready_i),
      .retire_o         (retire_o)
  );

  // checks
  `ABX_ASSERT_NEVER(PortBankClash, port_active[0] && port_active[1] && bank_of(port_wr_q[0].entry
                    ) == bank_of(port_wr_q[1].entry))
  `ABX_ASSERT_IMPLIES(PortOneOddOnly, port_active[1], port_wr_q[1].entry[0])
  `ABX_ASSERT_NEVER(
      AllocLanesGap,
      alloc_valid_i[1] && !alloc_valid_i[0] || alloc_valid_i[2] && !alloc_valid_i[1] || alloc_valid_i[3] && !alloc_valid_i[2])
  `ABX_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `ABX_ASSERT_KNOWN(PortValidKnown, port_wr_valid_i)
  `ABX_ASSERT_KNOWN(CacheValidKnown, cache_wr_valid_i)

  for (genvar c = 0; c < CacheBanks; c++) begin : g_cache_checks
    `ABX_ASSERT_HANDSHAKE(CacheWriteStable, cache_wr_valid_i[c], cache_wr_ready_o[c], cache_wr_i[c])
    `ABX_ASSERT_IMPLIES(CacheWriteInBank, cache_wr_valid_i[c],
                        bank_of(cache_wr_i[c].entry) == BankW'(c))
  end

  if (DestSlots % Banks != 0 || RobEntries % Banks != 0 || (1 << IdxW) != RobEntries
      || CacheBanks != Banks)
  begin : g_bad_size
    $error("reorder sizes must be powers of two and slots a multiple of eight");
  end

`ifndef SYNTHESIS
  // entry life cycle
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
      e = head + idx_t'(i);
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
          allocated_q[head+idx_t'(i)] <= 1'b0;
          written_q[head+idx_t'(i)]   <= 1'b0;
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
  // allocation order check
  logic [31:0] alloc_seq_q;
  logic [31:0] pop_seq_q;
  logic [31:0] entry_seq_q[RobEntries];
  logic [RetireWidth-1:0][31:0] s1_seq_q;
  logic [1:0][RetireWidth-1:0][31:0] buf_seq_q;
  logic [RetireWidth-1:0] seq_fault;
  logic [3:0] pop_count;
  logic head_ready;
  logic [1:0] head_wait_q;
  logic seq_inflight_q;
  logic seq_wr_q;
  logic seq_rd_q;
  logic pop;

  assign pop = retire_valid_o[0] && retire_ready_i;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < EdgesPerBeat; j++) begin
      if (alloc_valid_i[j]) begin
        entry_seq_q[tail_q+idx_t'(j)] <= alloc_seq_q + 32'(j);
      end
    end
    for (int i = 0; i < RetireWidth; i++) begin
      s1_seq_q[i] <= entry_seq_q[head+idx_t'(i)];
    end
    if (seq_inflight_q) begin
      buf_seq_q[seq_wr_q] <= s1_seq_q;
    end
  end

  always_comb begin
    pop_count = '0;
    for (int i = 0; i < RetireWidth; i++) begin
      seq_fault[i] = pop && retire_valid_o[i] && buf_seq_q[seq_rd_q][i] != pop_seq_q + 32'(i);
      pop_count = pop_count + 4'(retire_valid_o[i]);
    end
  end

  // head entry ready
  assign head_ready = allocated_q[head] && (written_q[head] || marker_q[head]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_seq_q <= '0;
      pop_seq_q <= '0;
      head_wait_q <= '0;
      seq_inflight_q <= 1'b0;
      seq_wr_q <= 1'b0;
      seq_rd_q <= 1'b0;
    end else begin
      alloc_seq_q <= alloc_seq_q + 32'(alloc_count);
      seq_inflight_q <= take[0];
      if (seq_inflight_q) begin
        seq_wr_q <= !seq_wr_q;
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + 32'(pop_count);
        seq_rd_q  <= !seq_rd_q;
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
