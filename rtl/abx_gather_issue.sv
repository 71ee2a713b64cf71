`include "abx_assert.svh"

module abx_gather_issue
  import abx_pkg::*;
#(
    parameter int unsigned FeatPorts  = DefFeatPorts,
    parameter int unsigned RobEntries = 1024,
    parameter int unsigned CacheKb    = DefCacheKb
) (
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic       edge_valid_i,
    output logic       edge_ready_o,
    input  edge_beat_t edge_i,

    output logic      [EdgesPerBeat-1:0] alloc_valid_o,
    output rob_meta_t [EdgesPerBeat-1:0] alloc_meta_o,
    input  logic      [             3:0] retired_count_i,

    output logic      [1:0] bypass_req_valid_o,
    input  logic      [1:0] bypass_req_ready_i,
    output feat_req_t [1:0] bypass_req_o,

    output logic      [CacheLanes-1:0] cache_req_valid_o,
    input  logic      [CacheLanes-1:0] cache_req_ready_i,
    output line_req_t [CacheLanes-1:0] cache_req_o,

    input  logic       port1_enable_i,
    output logic       port1_active_o,
    output logic       port1_drain_o,
    input  logic [1:0] feat_idle_i,
    input  logic [1:0] cache_busy_i,

    output events_t events_o
);

  localparam int unsigned Lanes4 = EdgesPerBeat;
  localparam int unsigned LineNumW = AddrW - 6;
  localparam int unsigned EntriesW = 7;
  localparam int unsigned FreeW = $clog2(RobEntries + 1);
  localparam int unsigned AddrStages = 4;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned PortDepth = 4;
  localparam int unsigned CacheDepth = 2;
  localparam logic HasCache = CacheKb > 0;
  localparam logic TwoPorts = FeatPorts == 2;

  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    slot_t next_slot;
    logic [31:0] next_pos;
    logic [2:0] split;
    edge_idx_t edge_num;
    logic [2:0] count;
    logic last;
    err_e err;
    logic [Lanes4-1:0][31:0] weight;
  } head_t;

  typedef struct packed {
    head_t head;
    logic [Lanes4-1:0][AddrW-1:0] row_addr;
    logic [Lanes4-1:0] in_range;
  } addressed_t;

  // input and address pipeline; a beat is taken only with room for it in the
  // queue behind the pipeline, so the pipeline itself never stalls
  logic edge_fire;
  logic [AddrStages-1:0] pipe_valid_q;
  head_t [AddrStages-1:0] pipe_head_q;
  logic [QueueCountW-1:0] queue_count;
  logic [QueueCountW:0] queue_claimed;
  logic [Lanes4-1:0][AddrW-1:0] row_addr;
  logic [Lanes4-1:0] in_range;
  head_t in_head;

  always_comb begin
    queue_claimed = (QueueCountW + 1)'(queue_count);
    for (int s = 0; s < AddrStages; s++) begin
      queue_claimed = queue_claimed + (QueueCountW + 1)'(pipe_valid_q[s]);
    end
  end

  assign edge_ready_o = queue_claimed < (QueueCountW + 1)'(QueueDepth);
  assign edge_fire = edge_valid_i && edge_ready_o;

  always_comb begin
    in_head.kind = edge_i.kind;
    in_head.tag = edge_i.tag;
    in_head.slot = edge_i.slot;
    in_head.pos = edge_i.pos;
    in_head.next_slot = edge_i.next_slot;
    in_head.next_pos = edge_i.next_pos;
    in_head.split = edge_i.split;
    in_head.edge_num = edge_i.edge_num;
    in_head.count = edge_i.count;
    in_head.last = edge_i.last;
    in_head.err = edge_i.err;
    in_head.weight = edge_i.weight;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_head_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[AddrStages-2:0], edge_fire};
      pipe_head_q  <= {pipe_head_q[AddrStages-2:0], in_head};
    end
  end

  for (genvar i = 0; i < Lanes4; i++) begin : g_addr
    logic [31:0] index_q;
    addr_t base_q;
    logic [15:0] stride_q;
    logic [31:0] rows_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q  <= '0;
        base_q   <= '0;
        stride_q <= '0;
        rows_q   <= '0;
      end else if (edge_fire) begin
        index_q  <= edge_i.index[i];
        base_q   <= job_ctx_i[edge_i.tag].feat_base;
        stride_q <= job_ctx_i[edge_i.tag].feat_stride;
        rows_q   <= job_ctx_i[edge_i.tag].feat_rows;
      end
    end

    abx_gather_issue_addr u_addr (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (pipe_valid_q[0]),
        .index_i   (index_q),
        .stride_i  (stride_q),
        .base_i    (base_q),
        .rows_i    (rows_q),
        .row_addr_o(row_addr[i]),
        .in_range_o(in_range[i])
    );
  end

  // queue in front of the sequencer
  addressed_t queue_push;
  addressed_t queue_head;
  logic queue_valid;
  logic queue_pop;
  logic queue_push_ready;

  assign queue_push.head = pipe_head_q[AddrStages-1];
  assign queue_push.row_addr = row_addr;
  assign queue_push.in_range = in_range;

  abx_fifo #(
      .Width($bits(addressed_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pipe_valid_q[AddrStages-1]),
      .push_ready_o(queue_push_ready),
      .push_data_i (queue_push),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queue_count)
  );

  // job state at the sequencer's input
  logic [NumJobs-1:0] failed_q;
  err_e [NumJobs-1:0] fail_err_q;
  edge_idx_t [NumJobs-1:0] fail_edge_q;
  logic dropping_q;

  // decision: entries per lane, markers for dropped items
  logic [RowBytesW-1:0] head_row_bytes;
  logic head_abort;
  logic [Lanes4-1:0] lane_last;
  logic [Lanes4-1:0] lane_active;
  logic [Lanes4-1:0][EntriesW-1:0] lane_entries;
  logic [Lanes4-1:0] lane_marker;
  logic [Lanes4-1:0] lane_closes;
  logic [Lanes4-1:0][EntriesW-1:0] decide_entries;
  logic [Lanes4-1:0] decide_marker;
  logic [Lanes4-1:0] decide_closes;
  logic [Lanes4-1:0][1:0] decide_lane;
  logic [Lanes4-1:0][AddrW-1:0] decide_addr;
  err_e decide_err;
  edge_idx_t decide_err_edge;
  logic decide_fail;
  logic decide_abort;
  logic decide_dropping;

  assign head_row_bytes = job_ctx_i[queue_head.head.tag].row_bytes;
  assign head_abort = job_abort_i[queue_head.head.tag];

  // a lane ends its slot at the split point or at the end of a last beat
  for (genvar i = 0; i < Lanes4; i++) begin : g_lane_last
    assign lane_last[i] = (3'(i + 1) == queue_head.head.split
                           && queue_head.head.split != queue_head.head.count)
        || (3'(i + 1) == queue_head.head.count && queue_head.head.last);
  end

  // lanes in CSR order, since a failure in one slot fails the slots after it
  always_comb begin
    logic dropping;
    logic failed;
    lane_active = '0;
    lane_entries = '0;
    lane_marker = '0;
    lane_closes = '0;
    decide_err = ERR_NONE;
    decide_err_edge = '0;
    decide_fail = 1'b0;
    decide_abort = 1'b0;
    decide_dropping = dropping_q;
    dropping = dropping_q;
    failed = failed_q[queue_head.head.tag];
    case (queue_head.head.kind)
      ITEM_NODE: begin
        decide_abort = head_abort;
        if (head_abort) begin
          decide_err = ERR_ABORT;
        end else if (failed) begin
          decide_err = fail_err_q[queue_head.head.tag];
          decide_err_edge = fail_edge_q[queue_head.head.tag];
        end
        for (int i = 0; i < Lanes4; i++) begin
          logic [RowBytesW:0] span;
          logic bad;
          span = (RowBytesW + 1)'(queue_head.row_addr[i][5:0]) + (RowBytesW + 1)'(head_row_bytes)
              + (RowBytesW + 1)'(LineBytes - 1);
          bad = (i == 0 && queue_head.head.err != ERR_NONE) || !queue_head.in_range[i];
          if (3'(i) >= queue_head.head.count) begin
            lane_entries[i] = '0;
          end else if (dropping) begin
            dropping = !lane_last[i];
          end else if (head_abort || failed || bad) begin
            lane_active[i] = 1'b1;
            lane_entries[i] = EntriesW'(1);
            lane_marker[i] = 1'b1;
            lane_closes[i] = 1'b1;
            dropping = !lane_last[i];
            if (!head_abort && !failed) begin
              failed = 1'b1;
              decide_fail = 1'b1;
              decide_err = (i == 0 && queue_head.head.err != ERR_NONE) ? queue_head.head.err
                  : ERR_INDEX_RANGE;
              decide_err_edge = queue_head.head.edge_num + 32'(i);
            end
          end else begin
            lane_active[i]  = 1'b1;
            lane_entries[i] = EntriesW'(span >> 6);
            lane_closes[i]  = lane_last[i];
          end
        end
        decide_dropping = dropping;
      end
      ITEM_ZERO: begin
        lane_active[0]  = 1'b1;
        lane_entries[0] = EntriesW'(1);
        lane_marker[0]  = 1'b1;
        lane_closes[0]  = 1'b1;
        if (head_abort) begin
          decide_err = ERR_ABORT;
        end else if (failed) begin
          decide_err = fail_err_q[queue_head.head.tag];
          decide_err_edge = fail_edge_q[queue_head.head.tag];
        end
      end
      default: begin
        lane_active[0] = 1'b1;
        lane_entries[0] = EntriesW'(1);
        lane_marker[0] = 1'b1;
        lane_closes[0] = 1'b1;
        decide_err = queue_head.head.err;
      end
    endcase
  end

  // lanes with entries packed to the front for the walk
  always_comb begin
    logic [2:0] packed_count;
    decide_entries = '0;
    decide_marker = '0;
    decide_closes = '0;
    decide_lane = '0;
    decide_addr = '0;
    packed_count = '0;
    for (int i = 0; i < Lanes4; i++) begin
      if (lane_active[i]) begin
        decide_entries[packed_count[1:0]] = lane_entries[i];
        decide_marker[packed_count[1:0]] = lane_marker[i];
        decide_closes[packed_count[1:0]] = lane_closes[i];
        decide_lane[packed_count[1:0]] = 2'(i);
        decide_addr[packed_count[1:0]] = queue_head.row_addr[i];
        packed_count = packed_count + 3'd1;
      end
    end
  end

  // sequencer: the lines of one beat, up to four entries a cycle
  logic s_valid_q;
  head_t s_head_q;
  logic [Lanes4-1:0][EntriesW-1:0] s_entries_q;
  logic [Lanes4-1:0] s_marker_q;
  logic [Lanes4-1:0][LineNumW-1:0] s_line_q;
  logic [Lanes4-1:0][5:0] s_offset_q;
  logic [Lanes4-1:0] s_closes_q;
  logic [Lanes4-1:0][1:0] s_lane_q;
  logic s_abort_q;
  err_e s_err_q;
  edge_idx_t s_err_edge_q;
  logic [2:0] cursor_lane_q;
  logic [EntriesW-1:0] cursor_line_q;
  logic s_finish;
  logic s_load;

  assign s_load = queue_valid && (!s_valid_q || s_finish);
  assign queue_pop = s_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
      fail_err_q <= {NumJobs{ERR_NONE}};
      fail_edge_q <= '0;
      dropping_q <= 1'b0;
    end else if (s_load) begin
      dropping_q <= decide_dropping;
      if (queue_head.head.kind == ITEM_JOB_END) begin
        failed_q[queue_head.head.tag] <= 1'b0;
      end else if (decide_fail) begin
        failed_q[queue_head.head.tag] <= 1'b1;
        fail_err_q[queue_head.head.tag] <= decide_err;
        fail_edge_q[queue_head.head.tag] <= decide_err_edge;
      end
    end
  end

  // entries walked this cycle
  logic [Lanes4-1:0] walk_valid;
  logic [Lanes4-1:0][1:0] walk_lane;
  logic [Lanes4-1:0][EntriesW-1:0] walk_line;
  logic [Lanes4-1:0] walk_final;
  logic [Lanes4:0][2:0] walk_next_lane;
  logic [Lanes4:0][EntriesW-1:0] walk_next_line;

  // the walk in closed form: the steps left in each lane from the cursor on,
  // capped at five, are summed, and step j lies in the first lane whose sum
  // passes j. a lane without entries ends the walk.
  always_comb begin
    logic [Lanes4-1:0][EntriesW-1:0] ahead;
    logic [Lanes4-1:0][2:0] steps;
    logic [Lanes4-1:0][4:0] upto;
    logic [4:0] sum;
    logic open;
    open = 1'b1;
    sum = '0;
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

  // issue limits: reorder space, port queues, the port-1 drain
  logic [FreeW-1:0] free_q;
  logic [RobIdxW-1:0] next_entry_q;
  logic port1_active_q;
  logic change_pending;
  logic use_cache;
  logic [1:0] port_push_ready;
  logic [1:0] port_empty;
  logic [CacheLanes-1:0] cache_push_ready;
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

  assign s_row_bytes = job_ctx_i[s_head_q.tag].row_bytes;
  assign use_cache = HasCache && !job_ctx_i[s_head_q.tag].bypass;
  assign unused_head = ^{s_head_q.kind, s_head_q.count, s_head_q.last, s_head_q.err};
  assign change_pending = TwoPorts && port1_enable_i != port1_active_q;

  // a data entry whose port would change waits during a drain, and every
  // later entry waits behind it so that the giving port can run dry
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
      emit_port[j] = port1_active_q && emit_entry[j][0];
      addr = {s_line_q[walk_lane[j]] + LineNumW'(walk_line[j]), 6'd0};
      ok = walk_valid[j] && FreeW'(j + 1) <= free_q;
      if (is_data) begin
        if (change_pending && emit_entry[j][0]) begin
          ok = 1'b0;
        end else if (use_cache) begin
          ok = ok && cache_push_ready[j];
        end else begin
          ok = ok && port_push_ready[emit_port[j]] && !port_used[emit_port[j]];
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

  // reorder entries of this cycle
  rob_meta_t [Lanes4-1:0] emit_meta;

  // per lane, the bytes of the first line and the row's end counted from the
  // first line's start, formed beside the walk so that only a compare on the
  // walked line is left after it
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
      if (3'(edge_lane) < s_head_q.split || s_head_q.kind != ITEM_NODE) begin
        emit_meta[j].slot = s_head_q.slot;
        emit_meta[j].pos  = s_head_q.pos + 32'(edge_lane);
      end else begin
        emit_meta[j].slot = s_head_q.next_slot;
        emit_meta[j].pos  = s_head_q.next_pos + 32'(3'(edge_lane) - s_head_q.split);
      end
      emit_meta[j].slot_last = s_closes_q[lane] && line + EntriesW'(1) == s_entries_q[lane];
      if (s_marker_q[lane]) begin
        emit_meta[j].kind = ENT_MARKER;
        emit_meta[j].edge_num = s_abort_q ? s_head_q.edge_num + 32'(edge_lane) : s_err_edge_q;
        emit_meta[j].err = s_err_q;
      end else begin
        emit_meta[j].kind = ENT_DATA;
        emit_meta[j].edge_num = s_head_q.edge_num + 32'(edge_lane);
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
      s_err_q <= ERR_NONE;
      s_err_edge_q <= '0;
      cursor_lane_q <= '0;
      cursor_line_q <= '0;
    end else begin
      if (s_load) begin
        s_valid_q <= 1'b1;
        s_head_q <= queue_head.head;
        s_entries_q <= decide_entries;
        s_marker_q <= decide_marker;
        for (int i = 0; i < Lanes4; i++) begin
          s_line_q[i]   <= decide_addr[i][AddrW-1:6];
          s_offset_q[i] <= decide_addr[i][5:0];
        end
        s_closes_q <= decide_closes;
        s_lane_q <= decide_lane;
        s_abort_q <= decide_abort;
        s_err_q <= decide_err;
        s_err_edge_q <= decide_err_edge;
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

  // reorder allocation and free space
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
  assign alloc_meta_o  = alloc_meta_q;

  // feature port queues; a one-port build has no port-1 queue and holds its
  // outputs at 0
  for (genvar p = 0; p < 2; p++) begin : g_port
    if (p < FeatPorts) begin : g_queue
      logic [$clog2(PortDepth+1)-1:0] count;

      abx_fifo #(
          .Width($bits(feat_req_t)),
          .Depth(PortDepth)
      ) u_port_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(port_push[p]),
          .push_ready_o(port_push_ready[p]),
          .push_data_i (port_push_data[p]),
          .pop_valid_o (bypass_req_valid_o[p]),
          .pop_ready_i (bypass_req_ready_i[p]),
          .pop_data_o  (bypass_req_o[p]),
          .count_o     (count)
      );

      assign port_empty[p] = count == '0;
    end else begin : g_absent
      logic unused_port;

      assign port_push_ready[p] = 1'b0;
      assign port_empty[p] = 1'b1;
      assign bypass_req_valid_o[p] = 1'b0;
      assign bypass_req_o[p] = '0;
      assign unused_port = ^{bypass_req_ready_i[p], port_push_data[p]};
    end

    `ABX_ASSERT_KNOWN(BypassValidKnown, bypass_req_valid_o[p])
    `ABX_ASSERT_IMPLIES(BypassKnown, bypass_req_valid_o[p], !$isunknown(bypass_req_o[p]))
    `ABX_ASSERT_HANDSHAKE(BypassStable, bypass_req_valid_o[p], bypass_req_ready_i[p],
                          bypass_req_o[p])
    `ABX_ASSERT_NEVER(PushFull, port_push[p] && !port_push_ready[p])
  end

  // cache lane queues
  if (HasCache) begin : g_cache
    for (genvar c = 0; c < CacheLanes; c++) begin : g_lane
      logic [1:0] count;

      abx_fifo #(
          .Width($bits(line_req_t)),
          .Depth(CacheDepth)
      ) u_cache_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(cache_push[c]),
          .push_ready_o(cache_push_ready[c]),
          .push_data_i (cache_push_data[c]),
          .pop_valid_o (cache_req_valid_o[c]),
          .pop_ready_i (cache_req_ready_i[c]),
          .pop_data_o  (cache_req_o[c]),
          .count_o     (count)
      );

      `ABX_ASSERT_NEVER(CacheQueueCount, count > 2'(CacheDepth))

      `ABX_ASSERT_HANDSHAKE(CacheStable, cache_req_valid_o[c], cache_req_ready_i[c], cache_req_o[c])
    end
  end else begin : g_no_cache
    assign cache_push_ready = '0;
    assign cache_req_valid_o = '0;
    assign cache_req_o = '0;

    logic unused_cache;

    assign unused_cache = ^{cache_req_ready_i, cache_push, cache_push_data};
  end

  // port-1 setting, switched once the giving port has run dry. a cache read
  // already presented to the giving port counts as in flight, because it must
  // keep its port until it is taken.
  logic giving_port;
  logic drained;

  assign giving_port = port1_active_q ? 1'b1 : 1'b0;
  assign drained = feat_idle_i[giving_port] && port_empty[giving_port] && !port_push[giving_port]
      && !cache_busy_i[giving_port];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port1_active_q <= TwoPorts;
    end else if (change_pending && drained) begin
      port1_active_q <= port1_enable_i;
    end
  end

  assign port1_active_o = port1_active_q;
  assign port1_drain_o  = change_pending;

  // events
  always_comb begin
    events_o = '0;
    events_o.edges = (edge_fire && edge_i.kind == ITEM_NODE) ? edge_i.count : 3'd0;
  end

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

  // a new slot only after the previous slot's last entry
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
        emit[j] && change_pending && emit_meta[j].kind == ENT_DATA && emit_entry[j][0])
  end

  `ABX_ASSERT_HANDSHAKE(EdgeStable, edge_valid_i, edge_ready_o, edge_i)
  `ABX_ASSERT_KNOWN(EdgeReadyKnown, edge_ready_o)
  `ABX_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `ABX_ASSERT_KNOWN(CacheValidKnown, cache_req_valid_o)
  `ABX_ASSERT_KNOWN(PortActiveKnown, port1_active_o)
  `ABX_ASSERT_NEVER(QueueOverflow, pipe_valid_q[AddrStages-1] && !queue_push_ready)
  `ABX_ASSERT_NEVER(AllocPastFree, FreeW'(emit_count) > free_q)
  `ABX_ASSERT_NEVER(FreeOverflow, 32'(free_q) + 32'(retired_count_i) > 32'(RobEntries))
  `ABX_ASSERT_NEVER(PortOneWhenInactive, port_push[1] && !port1_active_q)
  for (genvar i = 0; i < Lanes4; i++) begin : g_lane_check
    `ABX_ASSERT_NEVER(
        DataLaneOutOfRange,
        s_load && lane_entries[i] != '0 && !lane_marker[i] && !queue_head.in_range[i])
    `ABX_ASSERT_NEVER(ActiveLaneWithoutEntries, s_load && lane_active[i] && lane_entries[i] == '0)
  end

`ifndef SYNTHESIS
  // no read leaves the feature table
  for (genvar p = 0; p < 2; p++) begin : g_table
    addr_t table_end;

    assign table_end = job_ctx_i[s_head_q.tag].feat_base
        + AddrW'(job_ctx_i[s_head_q.tag].feat_rows - 32'd1)
        * AddrW'(job_ctx_i[s_head_q.tag].feat_stride) + AddrW'(s_row_bytes);

    `ABX_ASSERT_IMPLIES(ReadInsideTable, port_push[p],
                        port_push_data[p].addr >= job_ctx_i[s_head_q.tag].feat_base
                        && port_push_data[p].addr < table_end)
  end
`endif

endmodule
