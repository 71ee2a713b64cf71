`include "abx_assert.svh"

module abx_index_streamer_stream
  import abx_pkg::*;
#(
    parameter  int unsigned Recs      = NumJobs,
    localparam int unsigned RecW      = $clog2(Recs),
    localparam int unsigned PosW      = $clog2(IndexLines),
    localparam int unsigned LineNumW  = 30,
    localparam int unsigned LineAddrW = AddrW - 6,
    localparam int unsigned HalfW     = LineW / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // stream open per job
    input  logic                 open_valid_i,
    input  logic      [RecW-1:0] open_rec_i,
    input  job_tag_t             open_tag_i,
    input  logic                 open_used_i,
    input  addr_t                open_base_i,
    input  edge_idx_t            open_edge_first_i,
    input  edge_idx_t            open_edge_end_i,
    output logic      [Recs-1:0] rec_pop_o,

    input logic [NumJobs-1:0] job_abort_i,
    input logic [   PosW-1:0] distance_i,

    // entering beat line positions
    input  logic                ld_valid_i,
    input  logic [    RecW-1:0] ld_rec_i,
    input  logic [LineNumW-1:0] ld_first_line_i,
    input  logic [LineNumW-1:0] ld_last_line_i,
    input  logic [LineNumW-1:0] ld_target_i,

    // demand lookups
    input  logic                dm_valid_i,
    input  logic [    RecW-1:0] dm_rec_i,
    input  logic [LineNumW-1:0] dm_first_line_i,
    input  logic [LineNumW-1:0] dm_last_line_i,
    input  logic                dm_cross_i,
    input  logic                dm_enter_i,
    input  logic [LineNumW-1:0] dm_target_i,
    input  logic                dm_classify_i,
    output logic                dm_ready_o,
    output logic                dm_arrived_o,
    output logic                dm_err_first_o,
    output logic                dm_err_second_o,
    input  logic                dm_read_i,
    input  logic                dm_half_i,
    input  logic                dm_close_i,
    input  logic                dm_advance_i,
    output logic                dm_settled_o,
    output logic [   LineW-1:0] rd_data_o,

    // descriptor port
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output desc_req_t req_o,
    input  logic      rsp_valid_i,
    input  desc_rsp_t rsp_i,

    // round-trip probe
    output logic            alloc_o,
    output logic [PosW-1:0] alloc_pos_o,
    output logic            arrive_o,
    output logic [PosW-1:0] arrive_pos_o,

    // accounting events
    output logic ev_n_o,
    output logic ev_p_o,
    output logic ev_a_o,
    output logic ev_alpha_o,
    output logic ev_b_o,
    output logic ev_beta_o,
    output logic ev_d_o,
    output logic ev_delta_o,
    output logic ev_md_o,
    output logic ev_mf_o,
    output logic ev_mp_o,
    output logic ev_m_o
);

  localparam int unsigned CountW = PosW + 1;
  localparam int unsigned ReqFifoDepth = 4;
  localparam int unsigned NearW = PosW + 2;
  localparam int unsigned WordsPerLine = LineBytes / 4;

  // open pipeline
  logic open_q;
  logic [RecW-1:0] open_rec_q;
  job_tag_t open_tag_q;
  logic open_used_q;
  addr_t open_base_q;
  edge_idx_t open_edge_first_q;
  edge_idx_t open_edge_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_valid_i) begin
      open_rec_q <= open_rec_i;
      open_tag_q <= open_tag_i;
      open_used_q <= open_used_i;
      open_base_q <= open_base_i;
      open_edge_first_q <= open_edge_first_i;
      open_edge_end_q <= open_edge_end_i;
    end
  end

  // first line, offset and span
  localparam int unsigned AddrHalfW = AddrW / 2;

  addr_t open_offset;
  logic [AddrHalfW:0] open_low;
  logic [AddrHalfW-1:0] open_high;
  logic [31:0] open_span;
  logic open_empty;

  assign open_offset = AddrW'({open_edge_first_q, 2'b00});
  assign open_low = (AddrHalfW + 1)'(open_base_q[AddrHalfW-1:0])
      + (AddrHalfW + 1)'(open_offset[AddrHalfW-1:0]);
  assign open_high = open_base_q[AddrW-1:AddrHalfW] + open_offset[AddrW-1:AddrHalfW];
  assign open_span = open_edge_end_q - open_edge_first_q;
  assign open_empty = !open_used_q || open_edge_end_q <= open_edge_first_q;

  // line count, second cycle
  logic settle_q;
  logic [RecW-1:0] settle_rec_q;
  job_tag_t settle_tag_q;
  logic [AddrHalfW:0] settle_low_q;
  logic [AddrHalfW-1:0] settle_high_q;
  logic [31:0] settle_span_q;
  logic settle_empty_q;
  logic [32:0] open_lines_word;
  logic [LineNumW-1:0] open_lines;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= open_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_q) begin
      settle_rec_q <= open_rec_q;
      settle_tag_q <= open_tag_q;
      settle_low_q <= open_low;
      settle_high_q <= open_high;
      settle_span_q <= open_span;
      settle_empty_q <= open_empty;
    end
  end

  logic [LineAddrW-1:0] open_addr;

  assign open_addr = {
    settle_high_q + AddrHalfW'(settle_low_q[AddrHalfW]), settle_low_q[AddrHalfW-1:6]
  };
  assign open_lines_word = {1'b0, settle_span_q} + 33'(settle_low_q[5:2]) + 33'(WordsPerLine - 1);
  assign open_lines = LineNumW'(open_lines_word[32:4]);

  logic unused_open;

  assign unused_open = ^{settle_low_q[1:0], open_lines_word[3:0]};

  // stream records
  logic [Recs-1:0] rec_valid_q;
  job_tag_t [Recs-1:0] rec_tag_q;
  logic [Recs-1:0][LineAddrW-1:0] rec_addr_q;
  logic [Recs-1:0][LineNumW-1:0] rec_lines_q;
  logic [Recs-1:0] rec_empty_q;
  logic [Recs-1:0][PosW-1:0] rec_base_q;
  logic [Recs-1:0][LineNumW-1:0] rec_count_q;
  logic [Recs-1:0] rec_started_q;
  logic [Recs-1:0] rec_done_q;
  logic [Recs-1:0] rec_closed_q;

  // ring state
  logic [IndexLines-1:0][1:0] arrived_q;
  logic [IndexLines-1:0] err_q;
  logic [IndexLines-1:0] untouched_q;
  logic [IndexLines-1:0] busy_q;
  logic [PosW-1:0] tail_q;
  logic [PosW-1:0] head_q;
  logic [CountW-1:0] occupancy_q;

  // roles
  logic [RecW-1:0] alloc_ptr_q;
  logic [RecW-1:0] release_ptr_q;
  logic [RecW-1:0] demand_ptr_q;
  logic [LineAddrW-1:0] next_addr_q;
  logic [LineNumW-1:0] release_count_q;
  logic [LineNumW-1:0] consumed_q;
  logic read_q;
  logic [LineNumW-1:0] read_line_q;
  logic entered_q;
  logic [LineNumW-1:0] demand_line_q;
  logic [LineNumW-1:0] limit_q;
  logic miss_pending_q;
  logic [LineNumW-1:0] demand_lines_q;

  // lookup beat ring positions
  logic [PosW-1:0] pos_first_q;
  logic [PosW-1:0] pos_last_q;
  logic [PosW-1:0] pos_target_q;
  logic pos_ok_q;
  logic [PosW-1:0] ld_base;
  logic ld_ok;
  logic [PosW-1:0] hold_base;
  logic hold_ok;

  // a beat that entered before its record started adds its positions again from
  // the stage's own lines.
  assign ld_base = rec_base_q[ld_rec_i];
  assign ld_ok = rec_valid_q[ld_rec_i] && rec_started_q[ld_rec_i];
  assign hold_base = rec_base_q[dm_rec_i];
  assign hold_ok = rec_valid_q[dm_rec_i] && rec_started_q[dm_rec_i];

  // the held positions are added by gates, so that synthesis cannot share the entry
  // adders and put them behind the late load select.
  function automatic logic [PosW-1:0] pos_add(input logic [PosW-1:0] a, input logic [PosW-1:0] b);
    logic carry;
    carry = 1'b0;
    for (int i = 0; i < PosW; i++) begin
      pos_add[i] = a[i] ^ b[i] ^ carry;
      carry = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_first_q <= '0;
      pos_last_q <= '0;
      pos_target_q <= '0;
      pos_ok_q <= 1'b0;
    end else if (ld_valid_i) begin
      pos_first_q <= ld_base + PosW'(ld_first_line_i);
      pos_last_q <= ld_base + PosW'(ld_last_line_i);
      pos_target_q <= ld_base + PosW'(ld_target_i);
      pos_ok_q <= ld_ok;
    end else if (dm_advance_i) begin
      pos_first_q <= pos_last_q;
    end else if (!pos_ok_q) begin
      pos_first_q <= pos_add(hold_base, PosW'(dm_first_line_i));
      pos_last_q <= pos_add(hold_base, PosW'(dm_last_line_i));
      pos_target_q <= pos_add(hold_base, PosW'(dm_target_i));
      pos_ok_q <= hold_ok;
    end
  end

  // demand lookups
  logic [LineNumW-1:0] dm_count;
  logic [NearW-1:0] first_ahead;
  logic [NearW-1:0] last_ahead;
  logic [NearW-1:0] target_ahead;
  logic first_allocated;
  logic first_ready;
  logic last_ready;
  logic last_allocated;
  logic target_allocated;
  logic classify_enter;
  logic miss_now;
  logic tagged_now;
  logic hit_untouched;

  assign dm_count = rec_count_q[demand_ptr_q];

  assign dm_ready_o = rec_valid_q[demand_ptr_q] && rec_started_q[demand_ptr_q] && pos_ok_q;
  // a looked-up line lies from 64 lines behind the allocation frontier to one past
  // it, so a short difference is compared.
  assign first_ahead = NearW'(dm_count) - NearW'(dm_first_line_i);
  assign last_ahead = NearW'(dm_count) - NearW'(dm_last_line_i);
  assign target_ahead = NearW'(dm_count) - NearW'(dm_target_i);
  assign first_allocated = first_ahead != '0 && !first_ahead[NearW-1];
  assign last_allocated = last_ahead != '0 && !last_ahead[NearW-1];

  assign first_ready = first_allocated && arrived_q[pos_first_q] == 2'b11;
  assign last_ready = last_allocated && arrived_q[pos_last_q] == 2'b11;
  assign dm_arrived_o = first_ready && (!dm_cross_i || last_ready);
  assign dm_err_first_o = err_q[pos_first_q];
  assign dm_err_second_o = err_q[pos_last_q];

  // short target difference
  assign target_allocated = target_ahead != '0 && !target_ahead[NearW-1]
      && dm_target_i < demand_lines_q;
  assign classify_enter = dm_valid_i && dm_classify_i && dm_enter_i;
  assign hit_untouched = last_allocated && untouched_q[pos_last_q];
  assign miss_now = classify_enter && !last_allocated;
  assign tagged_now = classify_enter && hit_untouched && target_allocated;

  // allocation
  logic alloc_live;
  logic alloc_started;
  logic [LineNumW-1:0] frontier;
  logic alloc_stop;
  logic [NearW-1:0] limit_ahead;
  logic limit_ok;
  logic fresh_ok;
  logic demand_alloc;
  logic prefetch_ok;
  logic ring_space;
  logic req_push_ready;
  logic alloc;
  logic alloc_move_on;

  assign alloc_live = rec_valid_q[alloc_ptr_q] && !rec_done_q[alloc_ptr_q];
  assign alloc_started = rec_started_q[alloc_ptr_q];
  assign frontier = rec_count_q[alloc_ptr_q];
  assign alloc_stop = rec_empty_q[alloc_ptr_q] || rec_closed_q[alloc_ptr_q]
      || job_abort_i[rec_tag_q[alloc_ptr_q]];
  // short limit differences
  assign limit_ahead = NearW'(limit_q) - NearW'(frontier);
  assign fresh_ok = distance_i == '0
      || (frontier[LineNumW-1:PosW] == '0 && frontier[PosW-1:0] < distance_i);
  assign limit_ok = (alloc_ptr_q == demand_ptr_q) ? !limit_ahead[NearW-1] : fresh_ok;
  assign demand_alloc = miss_pending_q || miss_now;
  assign prefetch_ok = !alloc_stop && frontier != rec_lines_q[alloc_ptr_q] && limit_ok
      && !tagged_now;
  assign ring_space = occupancy_q < CountW'(IndexLines);
  assign alloc = alloc_live && alloc_started && (demand_alloc || prefetch_ok) && ring_space
      && req_push_ready;
  assign alloc_move_on = alloc_live && alloc_started && !demand_alloc
      && (alloc_stop || frontier == rec_lines_q[alloc_ptr_q]);

  // release
  logic release_live;
  logic release_consumed;
  logic release_line;
  logic release_pop;

  assign release_live = rec_valid_q[release_ptr_q] && rec_started_q[release_ptr_q];
  assign release_consumed = rec_closed_q[release_ptr_q]
      || (release_ptr_q == demand_ptr_q && release_count_q < consumed_q);
  assign release_line = release_live && release_count_q < rec_count_q[release_ptr_q]
      && release_consumed && arrived_q[head_q] == 2'b11;
  assign release_pop = release_live && rec_done_q[release_ptr_q] && rec_closed_q[release_ptr_q]
      && release_count_q == rec_count_q[release_ptr_q];

  // next demand position
  logic entered_d;
  logic [LineNumW-1:0] demand_line_d;
  logic [LineNumW-1:0] limit_fresh;
  logic [LineNumW-1:0] limit_entered;
  logic [LineNumW-1:0] limit_held;
  logic [LineNumW-1:0] limit_d;

  // limits added ahead
  assign limit_fresh = LineNumW'(distance_i) - LineNumW'(1);
  assign limit_entered = dm_last_line_i + LineNumW'(distance_i);
  assign limit_held = entered_q ? demand_line_q + LineNumW'(distance_i) : limit_fresh;

  always_comb begin
    entered_d = entered_q;
    demand_line_d = demand_line_q;
    limit_d = limit_held;
    if (dm_close_i) begin
      entered_d = 1'b0;
      demand_line_d = '0;
      limit_d = limit_fresh;
    end else if (classify_enter) begin
      entered_d = 1'b1;
      demand_line_d = dm_last_line_i;
      limit_d = limit_entered;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_tag_q <= '0;
      rec_addr_q <= '0;
      rec_lines_q <= '0;
      rec_empty_q <= '0;
      rec_base_q <= '0;
      rec_count_q <= '0;
      rec_started_q <= '0;
      rec_done_q <= '0;
      rec_closed_q <= '0;
      alloc_ptr_q <= '0;
      release_ptr_q <= '0;
      demand_ptr_q <= '0;
      next_addr_q <= '0;
      release_count_q <= '0;
      consumed_q <= '0;
      read_q <= 1'b0;
      entered_q <= 1'b0;
      demand_line_q <= '0;
      limit_q <= '0;
      miss_pending_q <= 1'b0;
      tail_q <= '0;
      head_q <= '0;
      occupancy_q <= '0;
    end else begin
      // open
      if (settle_q) begin
        rec_valid_q[settle_rec_q] <= 1'b1;
        rec_tag_q[settle_rec_q] <= settle_tag_q;
        rec_addr_q[settle_rec_q] <= open_addr;
        rec_lines_q[settle_rec_q] <= open_lines;
        rec_empty_q[settle_rec_q] <= settle_empty_q;
        rec_count_q[settle_rec_q] <= '0;
        rec_started_q[settle_rec_q] <= 1'b0;
        rec_done_q[settle_rec_q] <= 1'b0;
        rec_closed_q[settle_rec_q] <= 1'b0;
      end

      // allocation
      if (alloc_live && !alloc_started) begin
        rec_started_q[alloc_ptr_q] <= 1'b1;
        rec_base_q[alloc_ptr_q] <= tail_q;
        next_addr_q <= rec_addr_q[alloc_ptr_q];
      end
      if (alloc) begin
        rec_count_q[alloc_ptr_q] <= frontier + LineNumW'(1);
        next_addr_q <= next_addr_q + LineAddrW'(1);
        tail_q <= tail_q + PosW'(1);
      end
      if (alloc_move_on) begin
        rec_done_q[alloc_ptr_q] <= 1'b1;
        alloc_ptr_q <= alloc_ptr_q + RecW'(1);
      end
      if (alloc && demand_alloc) begin
        miss_pending_q <= 1'b0;
      end else if (miss_now) begin
        miss_pending_q <= 1'b1;
      end

      // demand position
      entered_q <= entered_d;
      demand_line_q <= demand_line_d;
      limit_q <= limit_d;
      read_q <= dm_read_i && dm_valid_i;
      if (dm_close_i) begin
        rec_closed_q[demand_ptr_q] <= 1'b1;
        demand_ptr_q <= demand_ptr_q + RecW'(1);
        consumed_q <= '0;
        read_q <= 1'b0;
      end else if (read_q) begin
        consumed_q <= read_line_q;
      end

      // release
      if (release_line) begin
        head_q <= head_q + PosW'(1);
        release_count_q <= release_count_q + LineNumW'(1);
      end
      if (release_pop) begin
        rec_valid_q[release_ptr_q] <= 1'b0;
        release_ptr_q <= release_ptr_q + RecW'(1);
        release_count_q <= '0;
      end
      if (alloc != release_line) begin
        occupancy_q <= alloc ? occupancy_q + CountW'(1) : occupancy_q - CountW'(1);
      end
    end
  end

  assign rec_pop_o = release_pop ? Recs'(1) << release_ptr_q : '0;

  // demand record line count
  logic [RecW-1:0] demand_next;

  assign demand_next = demand_ptr_q + RecW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_lines_q <= '0;
    end else if (dm_close_i) begin
      demand_lines_q <= (settle_q && settle_rec_q == demand_next) ? open_lines
          : rec_lines_q[demand_next];
    end else if (settle_q && settle_rec_q == demand_ptr_q) begin
      demand_lines_q <= open_lines;
    end
  end

  // late release read
  always_ff @(posedge clk_i) begin
    read_line_q <= dm_first_line_i;
  end

  // allocation, return and release never write one line in the same cycle,
  // because they address different lines.
  for (genvar i = 0; i < IndexLines; i++) begin : g_line
    logic alloc_here;
    logic release_here;
    logic rsp_here;
    logic touch_here;

    assign alloc_here = alloc && tail_q == PosW'(i);
    assign release_here = release_line && head_q == PosW'(i);
    assign rsp_here = rsp_valid_i && rsp_i.dest[PosW-1:0] == PosW'(i);
    assign touch_here = classify_enter && last_allocated && pos_last_q == PosW'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrived_q[i] <= '0;
        err_q[i] <= 1'b0;
        untouched_q[i] <= 1'b0;
        busy_q[i] <= 1'b0;
      end else begin
        if (alloc_here) begin
          arrived_q[i] <= '0;
          err_q[i] <= 1'b0;
          untouched_q[i] <= !demand_alloc;
          busy_q[i] <= 1'b1;
        end else begin
          if (rsp_here) begin
            arrived_q[i][rsp_i.beat] <= 1'b1;
            err_q[i] <= err_q[i] || rsp_i.err;
          end
          if (touch_here) begin
            untouched_q[i] <= 1'b0;
          end
          if (release_here) begin
            busy_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // lines in flight per record
  logic [IndexLines-1:0][RecW-1:0] line_rec_q;
  logic [Recs-1:0] rec_flight_q;
  logic [Recs-1:0] rec_flight_d;

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      line_rec_q[tail_q] <= alloc_ptr_q;
    end
  end

  always_comb begin
    rec_flight_d = '0;
    for (int i = 0; i < IndexLines; i++) begin
      if (busy_q[i] && arrived_q[i] != 2'b11) begin
        rec_flight_d[line_rec_q[i]] = 1'b1;
      end
    end
    if (alloc) begin
      rec_flight_d[alloc_ptr_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_flight_q <= '0;
    end else begin
      rec_flight_q <= rec_flight_d;
    end
  end

  // by the time a job end reaches the lookup, only a pending miss can still
  // allocate for its record, so testing the miss is enough.
  assign dm_settled_o = !rec_flight_q[dm_rec_i] && !(miss_pending_q && alloc_ptr_q == dm_rec_i);

  // requests
  desc_req_t req_push;
  logic [$clog2(ReqFifoDepth+1)-1:0] req_count;

  assign req_push.addr = {next_addr_q, 6'd0};
  assign req_push.dest = DescDestW'(tail_q);

  abx_fifo #(
      .Width($bits(desc_req_t)),
      .Depth(ReqFifoDepth)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc),
      .push_ready_o(req_push_ready),
      .push_data_i (req_push),
      .pop_valid_o (req_valid_o),
      .pop_ready_i (req_ready_i),
      .pop_data_o  (req_o),
      .count_o     (req_count)
  );

  // line buffer, one half per beat because the macros have no write mask
  logic [1:0][HalfW-1:0] half_data;
  logic [1:0][ PosW-1:0] half_rd_addr;

  assign half_rd_addr[0] = dm_half_i ? pos_last_q : pos_first_q;
  assign half_rd_addr[1] = pos_first_q;

  for (genvar h = 0; h < 2; h++) begin : g_half
    abx_ram_1r1w #(
        .Depth(IndexLines),
        .Width(HalfW)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (rsp_valid_i && rsp_i.beat == 1'(h)),
        .wr_addr_i(rsp_i.dest[PosW-1:0]),
        .wr_data_i(rsp_i.data),
        .rd_en_i  (dm_read_i && dm_valid_i),
        .rd_addr_i(half_rd_addr[h]),
        .rd_data_o(half_data[h])
    );
  end

  assign rd_data_o = half_data;

  // probe
  assign alloc_o = alloc;
  assign alloc_pos_o = tail_q;
  assign arrive_o = rsp_valid_i && rsp_i.beat;
  assign arrive_pos_o = rsp_i.dest[PosW-1:0];

  // events
  logic allocated_prefetch;

  assign allocated_prefetch = alloc && !demand_alloc;
  assign ev_n_o = classify_enter;
  assign ev_p_o = allocated_prefetch || tagged_now;
  assign ev_b_o = allocated_prefetch;
  assign ev_mp_o = allocated_prefetch;
  assign ev_beta_o = tagged_now && arrived_q[pos_target_q] != 2'b11;
  assign ev_a_o = miss_now;
  assign ev_md_o = miss_now;
  assign ev_d_o = classify_enter && hit_untouched;
  assign ev_alpha_o = classify_enter && last_allocated && arrived_q[pos_last_q] != 2'b11;
  assign ev_mf_o = ev_alpha_o;
  assign ev_m_o = miss_now || ev_alpha_o;
  assign ev_delta_o = release_line && untouched_q[head_q];

  // checks
  `ABX_ASSERT_HANDSHAKE(ReqStable, req_valid_o, req_ready_i, req_o)
  `ABX_ASSERT_NEVER(OccupancyOverflow, occupancy_q > CountW'(IndexLines))
  `ABX_ASSERT_NEVER(AllocBusyLine, alloc && busy_q[tail_q])
  `ABX_ASSERT_NEVER(ReturnToFreeLine, rsp_valid_i && !busy_q[rsp_i.dest[PosW-1:0]])
  `ABX_ASSERT_NEVER(ReturnBeatTwice, rsp_valid_i && arrived_q[rsp_i.dest[PosW-1:0]][rsp_i.beat])
  `ABX_ASSERT_NEVER(ReturnDestRange, rsp_valid_i && rsp_i.dest[DescDestW-1:PosW] != '0)
  `ABX_ASSERT_IMPLIES(ReleaseAtBase, release_line,
                      head_q == rec_base_q[release_ptr_q] + PosW'(release_count_q))
  `ABX_ASSERT_NEVER(DemandOtherRecord, dm_valid_i && dm_rec_i != demand_ptr_q)
  `ABX_ASSERT_IMPLIES(DemandWhenReady, dm_valid_i && dm_classify_i, dm_ready_o)
  `ABX_ASSERT_IMPLIES(MissAtFrontier, miss_now,
                      alloc_ptr_q == demand_ptr_q && dm_last_line_i == frontier)
  `ABX_ASSERT_NEVER(MissPastLastLine, miss_now && dm_last_line_i >= rec_lines_q[demand_ptr_q])
  `ABX_ASSERT_NEVER(OpenBusyRecord, settle_q && rec_valid_q[settle_rec_q])
  `ABX_ASSERT_NEVER(PopWithLinesHeld, release_pop && release_line)
  `ABX_ASSERT_NEVER(ReadUnarrived, dm_read_i && dm_valid_i && !dm_arrived_o)
  `ABX_ASSERT_NEVER(QueuedReqsOutnumberLines, CountW'(req_count) > occupancy_q)
  `ABX_ASSERT_NEVER(CloseOpenMiss, dm_close_i && miss_pending_q)
  `ABX_ASSERT_NEVER(CloseBesideAllocation, dm_close_i && alloc && alloc_ptr_q == demand_ptr_q)
  `ABX_ASSERT_NEVER(CloseUnopened, dm_close_i && !rec_valid_q[demand_ptr_q])
  `ABX_ASSERT_IMPLIES(FirstNearFrontier, dm_valid_i && dm_ready_o,
                      first_allocated == (dm_first_line_i < dm_count))
  `ABX_ASSERT_IMPLIES(LastNearFrontier, dm_valid_i && dm_ready_o,
                      last_allocated == (dm_last_line_i < dm_count))
  `ABX_ASSERT_IMPLIES(TargetNearFrontier, dm_valid_i && dm_ready_o,
                      (target_ahead != '0 && !target_ahead[NearW-1]) == (dm_target_i < dm_count))
  `ABX_ASSERT(DemandLinesCopy, demand_lines_q == rec_lines_q[demand_ptr_q])
  `ABX_ASSERT_IMPLIES(FrontierWithinLines, alloc_live && !rec_empty_q[alloc_ptr_q],
                      frontier <= rec_lines_q[alloc_ptr_q])
  `ABX_ASSERT_IMPLIES(LimitNearFrontier, alloc_live && alloc_ptr_q == demand_ptr_q,
                      !limit_ahead[NearW-1] == (frontier <= limit_q))

endmodule
