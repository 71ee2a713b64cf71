`include "abx_assert.svh"

module abx_gather_issue_walk
  import abx_pkg::*;
  import abx_gather_issue_pkg::*;
#(
    parameter int unsigned RobEntries = 1024,
    parameter int unsigned CacheKb    = DefCacheKb
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,

    input  logic       queue_valid_i,
    input  logic       queue_hold_i,
    output logic       queue_pop_o,
    input  addressed_t queue_head_i,

    // head lane decision
    input logic      [Lanes4-1:0]               lane_active_i,
    input logic      [Lanes4-1:0][EntriesW-1:0] lane_entries_i,
    input logic      [Lanes4-1:0]               lane_marker_i,
    input logic      [Lanes4-1:0]               lane_closes_i,
    input err_e                                 err_i,
    input edge_idx_t                            err_edge_i,
    input logic                                 abort_i,

    output logic      [Lanes4-1:0] alloc_valid_o,
    output rob_meta_t [Lanes4-1:0] alloc_meta_o,
    input  logic      [       3:0] retired_count_i,

    input  logic                       port1_active_i,
    input  logic                       change_pending_i,
    input  logic      [           1:0] port_push_ready_i,
    output logic      [           1:0] port_push_o,
    output feat_req_t [           1:0] port_push_data_o,
    input  logic      [CacheLanes-1:0] cache_push_ready_i,
    output logic      [CacheLanes-1:0] cache_push_o,
    output line_req_t [CacheLanes-1:0] cache_push_data_o
);

  localparam int unsigned LineNumW = AddrW - 6;
  localparam int unsigned FreeW = $clog2(RobEntries + 1);
  localparam logic HasCache = CacheKb > 0;

  // packed lanes
  logic [Lanes4-1:0][EntriesW-1:0] decide_entries;
  logic [Lanes4-1:0] decide_marker;
  logic [Lanes4-1:0] decide_closes;
  logic [Lanes4-1:0][1:0] decide_lane;
  logic [Lanes4-1:0][AddrW-1:0] decide_addr;

  always_comb begin
    logic [2:0] packed_count;
    decide_entries = '0;
    decide_marker = '0;
    decide_closes = '0;
    decide_lane = '0;
    decide_addr = '0;
    packed_count = '0;
    for (int i = 0; i < Lanes4; i++) begin
      if (lane_active_i[i]) begin
        decide_entries[packed_count[1:0]] = lane_entries_i[i];
        decide_marker[packed_count[1:0]] = lane_marker_i[i];
        decide_closes[packed_count[1:0]] = lane_closes_i[i];
        decide_lane[packed_count[1:0]] = 2'(i);
        decide_addr[packed_count[1:0]] = queue_head_i.row_addr[i];
        packed_count = packed_count + 3'd1;
      end
    end
  end

  // line sequencer
  logic s_valid_q;
  head_t s_head_q;
  logic [Lanes4-1:0][EntriesW-1:0] s_entries_q;
  logic [Lanes4-1:0] s_marker_q;
  logic [Lanes4-1:0][LineNumW-1:0] s_line_q;
  logic [Lanes4-1:0][5:0] s_offset_q;
  logic [Lanes4-1:0] s_closes_q;
  logic [Lanes4-1:0][1:0] s_lane_q;
  logic s_abort_q;
  edge_idx_t [Lanes4-1:0] s_edge_q;
  err_e s_err_q;
  edge_idx_t s_err_edge_q;
  logic [2:0] cursor_lane_q;
  logic [EntriesW-1:0] cursor_line_q;
  logic s_finish;
  logic s_load;

  assign s_load = queue_valid_i && !queue_hold_i && (!s_valid_q || s_finish);
  assign queue_pop_o = s_load;

  // entries walked this cycle
  logic [Lanes4-1:0] walk_valid;
  logic [Lanes4-1:0][1:0] walk_lane;
  logic [Lanes4-1:0][EntriesW-1:0] walk_line;
  logic [Lanes4-1:0] walk_final;
  logic [Lanes4:0][2:0] walk_next_lane;
  logic [Lanes4:0][EntriesW-1:0] walk_next_line;

  // closed-form walk
  always_comb begin
    logic [Lanes4-1:0][EntriesW-1:0] ahead;
    logic [Lanes4-1:0][2:0] steps;
    logic [Lanes4-1:0][4:0] upto;
    logic [4:0] sum;
    logic open;
    open = 1'b1;
    sum  = '0;
    for (int k = 0; k < Lanes4; k++) begin
      logic [2:0] lane;
      logic [EntriesW-1:0] left;
      lane = cursor_lane_q + 3'(k);
      ahead[k] = (lane < 3'(Lanes4)) ? s_entries_q[lane[1:0]] : '0;
      left = (k == 0) ? ahead[k] - cursor_line_q : ahead[k];
      open = open && ahead[k] != '0;
      steps[k] = !open ? 3'd0 : (left > EntriesW'(5)) ? 3'd5 : 3'(left);
      sum = sum + 5'(steps[k]);
      upto[k] = sum;
    end
    walk_next_lane[0] = cursor_lane_q;
    walk_next_line[0] = cursor_line_q;
    for (int j = 0; j < Lanes4; j++) begin
      logic [1:0] offset;
      logic [4:0] passed;
      logic ends;
      logic [2:0] lane;
      offset = '0;
      for (int k = Lanes4 - 2; k >= 0; k--) begin
        if (5'(j) < upto[k+1]) begin
          offset = 2'(k + 1);
        end
      end
      if (5'(j) < upto[0]) begin
        offset = '0;
      end
      passed = (offset == '0) ? 5'd0 : upto[offset-2'd1];
      lane = cursor_lane_q + 3'(offset);
      ends = 5'(j + 1) == upto[offset];
      walk_valid[j] = 5'(j) < upto[Lanes4-1];
      walk_lane[j] = lane[1:0];
      walk_line[j] = (offset == '0) ? cursor_line_q + EntriesW'(j) : EntriesW'(5'(j) - passed);
      walk_final[j] = walk_valid[j] && ends
          && (lane == 3'(Lanes4 - 1) || offset == 2'(Lanes4 - 1) || ahead[offset+2'd1] == '0);
      if (walk_valid[j]) begin
        walk_next_lane[j+1] = ends ? lane + 3'd1 : lane;
        walk_next_line[j+1] = ends ? '0 : walk_line[j] + EntriesW'(1);
      end else begin
        walk_next_lane[j+1] = walk_next_lane[j];
        walk_next_line[j+1] = walk_next_line[j];
      end
    end
  end

  // issue limits
  logic [FreeW-1:0] free_q;
  logic [RobIdxW-1:0] next_entry_q;
  logic use_cache;
  logic [Lanes4-1:0] emit;
  logic [Lanes4-1:0][RobIdxW-1:0] emit_entry;
  logic [Lanes4-1:0] emit_port;
  logic [1:0] port_push;
  feat_req_t [1:0] port_push_data;
  logic [CacheLanes-1:0] cache_push;
  line_req_t [CacheLanes-1:0] cache_push_data;
  logic [2:0] emit_count;
  logic [RowBytesW-1:0] s_row_bytes;
  logic unused_head;

  // the copy in flops is safe because a context is loaded long before its
  // job's first edge gets here and holds until completion
  logic [NumJobs-1:0][RowBytesW-1:0] row_bytes_q;
  logic [NumJobs-1:0] bypass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_bytes_q <= '0;
      bypass_q <= '0;
    end else begin
      for (int t = 0; t < NumJobs; t++) begin
        row_bytes_q[t] <= job_ctx_i[t].row_bytes;
        bypass_q[t] <= job_ctx_i[t].bypass;
      end
    end
  end

  assign s_row_bytes = row_bytes_q[s_head_q.tag];
  assign use_cache   = HasCache && !bypass_q[s_head_q.tag];
  assign unused_head = ^{s_head_q.kind, s_head_q.count, s_head_q.last, s_head_q.err};

  // a data entry whose port would change waits during a drain, and every
  // later entry waits behind it, so that the giving port can run dry
  always_comb begin
    logic stop;
    logic [1:0] port_used;
    emit = '0;
    emit_port = '0;
    port_push = '0;
    port_push_data = '0;
    cache_push = '0;
    cache_push_data = '0;
    stop = !s_valid_q;
    port_used = '0;
    for (int j = 0; j < Lanes4; j++) begin
      logic is_data;
      logic ok;
      logic [AddrW-1:0] addr;
      emit_entry[j] = next_entry_q + RobIdxW'(j);
      if (RobEntries < MaxRobEntries) begin
        emit_entry[j] = emit_entry[j] & RobIdxW'(RobEntries - 1);
      end
      is_data = !s_marker_q[walk_lane[j]];
      emit_port[j] = port1_active_i && emit_entry[j][0];
      addr = {s_line_q[walk_lane[j]] + LineNumW'(walk_line[j]), 6'd0};
      ok = walk_valid[j] && FreeW'(j + 1) <= free_q;
      if (is_data) begin
        if (change_pending_i && emit_entry[j][0]) begin
          ok = 1'b0;
        end else if (use_cache) begin
          ok = ok && cache_push_ready_i[j];
        end else begin
          ok = ok && port_push_ready_i[emit_port[j]] && !port_used[emit_port[j]];
        end
      end
      if (stop || !ok) begin
        stop = 1'b1;
      end else begin
        emit[j] = 1'b1;
        if (is_data && use_cache) begin
          cache_push[j] = 1'b1;
          cache_push_data[j].addr = addr;
          cache_push_data[j].entry = emit_entry[j];
          cache_push_data[j].tag = s_head_q.tag;
        end else if (is_data) begin
          port_used[emit_port[j]] = 1'b1;
          port_push[emit_port[j]] = 1'b1;
          port_push_data[emit_port[j]].addr = addr;
          port_push_data[emit_port[j]].dest = {1'b0, emit_entry[j]};
        end
      end
    end
    emit_count = '0;
    for (int j = 0; j < Lanes4; j++) begin
      emit_count = emit_count + 3'(emit[j]);
    end
  end

  assign s_finish = s_valid_q && ((emit & walk_final) != '0 || s_entries_q == '0);

  // reorder entries
  rob_meta_t [Lanes4-1:0] emit_meta;

  // first line and row end
  logic [Lanes4-1:0][6:0] first_len;
  logic [Lanes4-1:0][RowBytesW:0] row_end;

  always_comb begin
    for (int l = 0; l < Lanes4; l++) begin
      logic [6:0] room;
      room = 7'(LineBytes) - 7'(s_offset_q[l]);
      row_end[l] = (RowBytesW + 1)'(s_row_bytes) + (RowBytesW + 1)'(s_offset_q[l]);
      first_len[l] = (s_row_bytes < RowBytesW'(room)) ? 7'(s_row_bytes) : room;
    end
  end

  always_comb begin
    for (int j = 0; j < Lanes4; j++) begin
      logic [1:0] lane;
      logic [1:0] edge_lane;
      logic [EntriesW-1:0] line;
      logic [RowBytesW-1:0] row_off;
      logic full_line;
      lane = walk_lane[j];
      edge_lane = s_lane_q[lane];
      line = walk_line[j];
      row_off = '0;
      full_line = (RowBytesW + 1)'(line) < (row_end[lane] >> 6);
      emit_meta[j] = '0;
      // a beat whose split equals its count holds one slot
      if (3'(edge_lane) < s_head_q.split || s_head_q.split == s_head_q.count
          || s_head_q.kind != ITEM_NODE) begin
        emit_meta[j].slot = s_head_q.slot;
        emit_meta[j].pos  = s_head_q.pos + 32'(edge_lane);
      end else begin
        emit_meta[j].slot = s_head_q.next_slot;
        emit_meta[j].pos  = s_head_q.next_pos + 32'(3'(edge_lane) - s_head_q.split);
      end
      emit_meta[j].slot_last = s_closes_q[lane] && line + EntriesW'(1) == s_entries_q[lane];
      if (s_marker_q[lane]) begin
        emit_meta[j].kind = ENT_MARKER;
        emit_meta[j].edge_num = s_abort_q ? s_edge_q[edge_lane] : s_err_edge_q;
        emit_meta[j].err = s_err_q;
      end else begin
        emit_meta[j].kind = ENT_DATA;
        emit_meta[j].edge_num = s_edge_q[edge_lane];
        emit_meta[j].err = ERR_NONE;
        emit_meta[j].weight = s_head_q.weight[edge_lane];
        emit_meta[j].edge_first = line == '0;
        emit_meta[j].edge_last = line + EntriesW'(1) == s_entries_q[lane];
        emit_meta[j].byte_lo = (line == '0) ? s_offset_q[lane] : 6'd0;
        row_off = (line == '0) ? '0 : RowBytesW'({line, 6'd0}) - RowBytesW'(s_offset_q[lane]);
        emit_meta[j].row_off = row_off;
        if (line == '0) begin
          emit_meta[j].byte_len = first_len[lane];
        end else if (full_line) begin
          emit_meta[j].byte_len = 7'(LineBytes);
        end else begin
          emit_meta[j].byte_len = 7'(row_end[lane][5:0]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_head_q <= '0;
      s_entries_q <= '0;
      s_marker_q <= '0;
      s_line_q <= '0;
      s_offset_q <= '0;
      s_closes_q <= '0;
      s_lane_q <= '0;
      s_abort_q <= 1'b0;
      s_edge_q <= '0;
      s_err_q <= ERR_NONE;
      s_err_edge_q <= '0;
      cursor_lane_q <= '0;
      cursor_line_q <= '0;
    end else begin
      if (s_load) begin
        s_valid_q <= 1'b1;
        s_head_q <= queue_head_i.head;
        s_entries_q <= decide_entries;
        s_marker_q <= decide_marker;
        for (int i = 0; i < Lanes4; i++) begin
          s_line_q[i]   <= decide_addr[i][AddrW-1:6];
          s_offset_q[i] <= decide_addr[i][5:0];
        end
        s_closes_q <= decide_closes;
        s_lane_q   <= decide_lane;
        s_abort_q  <= abort_i;
        for (int i = 0; i < Lanes4; i++) begin
          s_edge_q[i] <= lane_edge_of(queue_head_i.head, i);
        end
        s_err_q <= err_i;
        s_err_edge_q <= err_edge_i;
        cursor_lane_q <= '0;
        cursor_line_q <= '0;
      end else if (s_finish) begin
        s_valid_q <= 1'b0;
      end else begin
        for (int j = 0; j < Lanes4; j++) begin
          if (emit[j]) begin
            cursor_lane_q <= walk_next_lane[j+1];
            cursor_line_q <= walk_next_line[j+1];
          end
        end
      end
    end
  end

  // reorder allocation
  logic [Lanes4-1:0] alloc_valid_q;
  rob_meta_t [Lanes4-1:0] alloc_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= FreeW'(RobEntries);
      next_entry_q <= '0;
      alloc_valid_q <= '0;
      alloc_meta_q <= '0;
    end else begin
      free_q <= free_q + FreeW'(retired_count_i) - FreeW'(emit_count);
      next_entry_q <= (RobEntries < MaxRobEntries)
          ? (next_entry_q + RobIdxW'(emit_count)) & RobIdxW'(RobEntries - 1)
          : next_entry_q + RobIdxW'(emit_count);
      alloc_valid_q <= emit;
      for (int j = 0; j < Lanes4; j++) begin
        if (emit[j]) begin
          alloc_meta_q[j] <= emit_meta[j];
        end
      end
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_meta_o = alloc_meta_q;

  assign port_push_o = port_push;
  assign port_push_data_o = port_push_data;
  assign cache_push_o = cache_push;
  assign cache_push_data_o = cache_push_data;

  // checks
  logic [Lanes4-1:0] slot_open;
  slot_t last_slot_q;
  logic last_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_slot_q   <= '0;
      last_closed_q <= 1'b1;
    end else begin
      for (int j = 0; j < Lanes4; j++) begin
        if (emit[j]) begin
          last_slot_q   <= emit_meta[j].slot;
          last_closed_q <= emit_meta[j].slot_last;
        end
      end
    end
  end

  // slot order check
  assign slot_open[0] = !last_closed_q;

  for (genvar j = 1; j < Lanes4; j++) begin : g_open
    assign slot_open[j] = emit[j-1] ? !emit_meta[j-1].slot_last : slot_open[j-1];
  end

  for (genvar j = 0; j < Lanes4; j++) begin : g_check
    slot_t previous_slot;

    if (j == 0) begin : g_first
      assign previous_slot = last_slot_q;
    end else begin : g_later
      assign previous_slot = emit_meta[j-1].slot;

      `ABX_ASSERT_IMPLIES(AllocLanesFromZero, alloc_valid_o[j], alloc_valid_o[j-1])
      `ABX_ASSERT_IMPLIES(
          EntriesSequential, emit[j],
          emit_entry[j] == ((emit_entry[j-1] + RobIdxW'(1)) & RobIdxW'(RobEntries - 1)))
    end

    `ABX_ASSERT_IMPLIES(SlotLastBeforeNewSlot, emit[j] && slot_open[j],
                        emit_meta[j].slot == previous_slot)
    `ABX_ASSERT_NEVER(
        OddEntryDuringDrain,
        emit[j] && change_pending_i && emit_meta[j].kind == ENT_DATA && emit_entry[j][0])
  end

  `ABX_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `ABX_ASSERT_NEVER(FreeOverflow, 32'(free_q) + 32'(retired_count_i) > 32'(RobEntries))

`ifndef SYNTHESIS
  // feature table bounds, one bit wider because a table can end at 2^48
  logic [AddrW:0] table_end;

  assign table_end = (AddrW + 1)'(job_ctx_i[s_head_q.tag].feat_base)
      + (AddrW + 1)'(job_ctx_i[s_head_q.tag].feat_rows - 32'd1)
      * (AddrW + 1)'(job_ctx_i[s_head_q.tag].feat_stride) + (AddrW + 1)'(s_row_bytes);

  for (genvar p = 0; p < 2; p++) begin : g_table
    `ABX_ASSERT_IMPLIES(ReadInsideTable, port_push[p],
                        port_push_data[p].addr >= job_ctx_i[s_head_q.tag].feat_base
                        && (AddrW + 1)'(port_push_data[p].addr) < table_end)
  end

  for (genvar c = 0; c < CacheLanes; c++) begin : g_cache_table
    `ABX_ASSERT_IMPLIES(CacheReadInsideTable, cache_push[c],
                        cache_push_data[c].addr >= job_ctx_i[s_head_q.tag].feat_base
                        && (AddrW + 1)'(cache_push_data[c].addr) < table_end)
  end
`endif

endmodule
