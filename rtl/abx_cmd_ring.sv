`include "abx_assert.svh"

module abx_cmd_ring
  import abx_pkg::*;
#(
    parameter  int unsigned Slots  = 4,
    localparam int unsigned IndexW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // decoded register access
    input logic                 wr_en_i,
    input logic [          4:0] wr_off_i,
    input logic [LiteDataW-1:0] wr_data_i,
    input logic [LiteDataW-1:0] wr_mask_i,
    input logic                 abort_i,

    output logic [31:0] base_lo_o,
    output logic [15:0] base_hi_o,
    output logic [ 4:0] size_o,
    output logic        enable_o,
    output logic [ 1:0] prio_o,
    output logic [15:0] tail_o,
    output logic [15:0] head_o,
    output logic        work_o,

    // descriptor read-ahead
    output logic               fetch_want_o,
    input  logic               fetch_grant_i,
    output addr_t              fetch_addr_o,
    output logic  [IndexW-1:0] fetch_slot_o,

    input logic                 rsp_valid_i,
    input logic [   IndexW-1:0] rsp_slot_i,
    input logic                 rsp_beat_i,
    input logic [DescDataW-1:0] rsp_data_i,
    input logic                 rsp_err_i,

    // ring head for dispatch
    output logic                   head_ready_o,
    output logic                   head_err_o,
    output logic                   head_fence_o,
    output logic                   head_inval_o,
    output logic                   head_bypass_o,
    input  logic                   dispatch_i,
    output logic [DescDataW*2-1:0] desc_o,

    // check of the head ahead of selection
    input  logic probe_i,
    input  logic probe_done_i,
    input  logic probe_invalid_i,
    output logic head_checked_o,
    output logic head_invalid_o,

    // extension of the head
    output logic        ext_pair_o,
    output logic        ext_mark_o,
    output logic        ext_rsvd_o,
    output logic        ext_sample_o,
    output logic        ext_replace_o,
    output logic [ 6:0] ext_fanout_o,
    output logic [63:0] ext_seed_o
);

  localparam int unsigned CountW = $clog2(Slots + 1);

  // word 0 flag positions
  localparam int unsigned FlagBypass = 27;
  localparam int unsigned FlagInval = 29;
  localparam int unsigned FlagFence = 30;
  localparam int unsigned FlagExt = 31;

  // per-slot extension fields
  typedef struct packed {
    logic [63:0] seed;
    logic [6:0]  fanout;
    logic        replace;
    logic        sampling;
  } ext_fields_t;

  localparam int unsigned ExtFieldsW = $bits(ext_fields_t);

  logic [31:6] base_lo_q;
  logic [15:0] base_hi_q;
  logic [4:0] size_q;
  logic enable_q;
  logic [1:0] prio_q;
  logic [15:0] tail_q;
  logic [15:0] head_q;
  logic [15:0] fetch_q;

  logic size_ok;
  logic [15:0] index_mask;
  logic [15:0] tail_mask;
  logic reset_pointers;
  logic flush;
  logic [15:0] head_next;
  logic [31:0] cur_word;
  logic [31:0] wr_word;

  // slot queue
  logic [IndexW-1:0] slot_wr_q;
  logic [IndexW-1:0] slot_rd_q;
  logic [CountW-1:0] slot_count_q;
  logic [Slots-1:0][1:0] arrived_q;
  logic [Slots-1:0] err_q;
  logic [Slots-1:0] stale_q;
  logic [Slots-1:0] fence_q;
  logic [Slots-1:0] inval_q;
  logic [Slots-1:0] bypass_q;
  logic [Slots-1:0] ext_q;
  logic [Slots-1:0] mark_q;
  logic [Slots-1:0] rsvd_q;

  logic head_present;
  logic head_complete;
  logic head_drop;
  logic [IndexW-1:0] slot_next;
  logic next_complete;
  logic head_live;
  logic head_mark;
  logic head_ext;
  logic small_ring;
  logic head_pair;
  logic mark_drop;
  logic [1:0] pops;

  // response beat extension
  ext_desc_t rsp_ext;
  logic rsp_mark;
  logic rsp_rsvd;
  ext_fields_t rsp_fields;
  ext_fields_t ext_fields;
  logic ext_pair_q;
  logic ext_mark_q;
  logic ext_rsvd_q;

  // head probe result
  logic head_read;
  logic probing_q;
  logic checked_q;
  logic invalid_q;

  assign size_ok = size_q != 5'd0 && size_q <= 5'd16;
  assign index_mask = size_ok ? 16'(~(17'h1ffff << size_q)) : 16'h0000;
  assign tail_mask = 16'(~(17'h1ffff << size_q));

  // strobed register writes
  always_comb begin
    case (wr_off_i)
      RingBaseLo[4:0]: cur_word = {base_lo_q, 6'b0};
      RingBaseHi[4:0]: cur_word = {16'b0, base_hi_q};
      RingSize[4:0]: cur_word = {27'b0, size_q};
      RingCtrl[4:0]: cur_word = {26'b0, prio_q, 3'b0, enable_q};
      RingTail[4:0]: cur_word = {16'b0, tail_q};
      default: cur_word = '0;
    endcase
  end

  assign wr_word = (cur_word & ~wr_mask_i) | (wr_data_i & wr_mask_i);

  assign reset_pointers = wr_en_i && !enable_q
      && (wr_off_i == RingBaseLo[4:0] || wr_off_i == RingBaseHi[4:0]
          || wr_off_i == RingSize[4:0]);
  assign flush = enable_q && (abort_i || (wr_en_i && wr_off_i == RingCtrl[4:0] && !wr_word[0]));
  always_comb begin
    head_next = head_q;
    if (dispatch_i || mark_drop) begin
      head_next = (head_q + (head_pair && dispatch_i ? 16'd2 : 16'd1)) & index_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_q <= '0;
      base_hi_q <= '0;
      size_q    <= '0;
      enable_q  <= 1'b0;
      prio_q    <= '0;
      tail_q    <= '0;
      head_q    <= '0;
      fetch_q   <= '0;
    end else begin
      if (wr_en_i) begin
        case (wr_off_i)
          RingBaseLo[4:0]: if (!enable_q) base_lo_q <= wr_word[31:6];
          RingBaseHi[4:0]: if (!enable_q) base_hi_q <= wr_word[15:0];
          RingSize[4:0]: if (!enable_q) size_q <= wr_word[4:0];
          RingCtrl[4:0]: begin
            enable_q <= wr_word[0];
            prio_q   <= wr_word[5:4];
          end
          RingTail[4:0]: tail_q <= wr_word[15:0] & tail_mask;
          default: ;
        endcase
      end
      if (abort_i) begin
        enable_q <= 1'b0;
      end

      if (reset_pointers) begin
        tail_q  <= '0;
        head_q  <= '0;
        fetch_q <= '0;
      end else begin
        head_q <= head_next;
        if (flush) begin
          fetch_q <= head_next;
        end else if (fetch_grant_i) begin
          fetch_q <= (fetch_q + 16'd1) & index_mask;
        end
      end
    end
  end

  assign base_lo_o = {base_lo_q, 6'b0};
  assign base_hi_o = base_hi_q;
  assign size_o = size_q;
  assign enable_o = enable_q;
  assign prio_o = prio_q;
  assign tail_o = tail_q;
  assign head_o = head_q;
  assign work_o = enable_q && ((head_q ^ tail_q) & index_mask) != '0;

  // read-ahead request
  assign fetch_want_o = enable_q && size_ok && ((fetch_q ^ tail_q) & index_mask) != '0
      && slot_count_q < CountW'(Slots);
  assign fetch_addr_o = {base_hi_q, base_lo_q, 6'b0} + {26'b0, fetch_q & index_mask, 6'b0};
  assign fetch_slot_o = slot_wr_q;

  // a stale slot is dropped once both of its beats are in
  assign head_present = slot_count_q != '0;
  assign head_complete = &arrived_q[slot_rd_q];
  assign head_drop = head_present && head_complete && stale_q[slot_rd_q];

  // a pair waits at the head, line kept, until its extension has arrived. the
  // extension is read only once posted, so a half-posted pair holds back its
  // own ring alone.
  assign slot_next = slot_rd_q + 1'b1;
  assign next_complete = slot_count_q >= CountW'(2) && &arrived_q[slot_next];
  assign head_live = enable_q && head_present && head_complete && !stale_q[slot_rd_q];
  assign head_mark = !err_q[slot_rd_q] && mark_q[slot_rd_q];
  assign head_ext = !err_q[slot_rd_q] && ext_q[slot_rd_q] && !head_mark;
  assign small_ring = size_q == 5'd1;
  assign head_pair = head_ext && !small_ring;

  // an extension found at the head lost its descriptor to a read error and
  // leaves without a job
  assign mark_drop = head_live && head_mark;
  assign pops = 2'(head_drop || mark_drop) + (dispatch_i ? (head_pair ? 2'd2 : 2'd1) : 2'd0);

  // extension in beat 0
  assign rsp_ext = ext_desc_t'({256'b0, rsp_data_i});
  assign rsp_mark = rsp_ext.mark && rsp_ext.mark_op == ExtMarkOp;
  assign rsp_rsvd = rsp_beat_i ? rsp_data_i != '0
      : (rsp_ext.rsvd0a != '0 || rsp_ext.rsvd0b != '0 || rsp_ext.rsvd1a != '0
         || rsp_ext.rsvd1b != '0 || rsp_data_i[DescDataW-1:128] != '0);
  assign rsp_fields = '{
          seed: {rsp_ext.seed_hi, rsp_ext.seed_lo},
          fanout: rsp_ext.fanout,
          replace: rsp_ext.replace,
          sampling: rsp_ext.sample
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wr_q    <= '0;
      slot_rd_q    <= '0;
      slot_count_q <= '0;
      arrived_q    <= '0;
      err_q        <= '0;
      stale_q      <= '0;
      fence_q      <= '0;
      inval_q      <= '0;
      bypass_q     <= '0;
      ext_q        <= '0;
      mark_q       <= '0;
      rsvd_q       <= '0;
    end else begin
      if (flush) begin
        stale_q <= '1;
      end
      if (fetch_grant_i) begin
        slot_wr_q <= slot_wr_q + 1'b1;
        arrived_q[slot_wr_q] <= 2'b00;
        err_q[slot_wr_q] <= 1'b0;
        stale_q[slot_wr_q] <= flush;
        rsvd_q[slot_wr_q] <= 1'b0;
      end
      if (rsp_valid_i) begin
        arrived_q[rsp_slot_i][rsp_beat_i] <= 1'b1;
        if (rsp_err_i) begin
          err_q[rsp_slot_i] <= 1'b1;
        end
        if (rsp_rsvd) begin
          rsvd_q[rsp_slot_i] <= 1'b1;
        end
        if (!rsp_beat_i) begin
          fence_q[rsp_slot_i]  <= rsp_data_i[FlagFence];
          inval_q[rsp_slot_i]  <= rsp_data_i[FlagInval];
          bypass_q[rsp_slot_i] <= rsp_data_i[FlagBypass];
          ext_q[rsp_slot_i]    <= rsp_data_i[FlagExt];
          mark_q[rsp_slot_i]   <= rsp_mark;
        end
      end
      slot_rd_q <= slot_rd_q + IndexW'(pops);
      slot_count_q <= slot_count_q + CountW'(fetch_grant_i) - CountW'(pops);
    end
  end

  assign head_ready_o = head_live && !head_mark && (!head_pair || next_complete);
  assign head_err_o = err_q[slot_rd_q] || (head_pair && err_q[slot_next]);
  assign head_fence_o = fence_q[slot_rd_q] && !head_err_o;
  assign head_inval_o = inval_q[slot_rd_q] && !head_err_o;
  assign head_bypass_o = bypass_q[slot_rd_q] && !head_err_o;

  // the result of a probe belongs to the head it read, so it is dropped
  // whenever the head moves or the ring is flushed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probing_q <= 1'b0;
      checked_q <= 1'b0;
      invalid_q <= 1'b0;
    end else if (pops != '0 || flush || reset_pointers) begin
      probing_q <= 1'b0;
      checked_q <= 1'b0;
    end else if (probe_i) begin
      probing_q <= 1'b1;
    end else if (probe_done_i && probing_q) begin
      probing_q <= 1'b0;
      checked_q <= 1'b1;
      invalid_q <= probe_invalid_i;
    end
  end

  assign head_checked_o = checked_q;
  assign head_invalid_o = invalid_q;

  // extension flags at dispatch or probe
  assign head_read = dispatch_i || probe_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_pair_q <= 1'b0;
      ext_mark_q <= 1'b0;
      ext_rsvd_q <= 1'b0;
    end else if (head_read) begin
      ext_pair_q <= head_pair;
      ext_mark_q <= mark_q[slot_next];
      ext_rsvd_q <= rsvd_q[slot_next];
    end
  end

  abx_ram_1r1w #(
      .Depth(Slots),
      .Width(ExtFieldsW)
  ) u_ext_fields (
      .clk_i    (clk_i),
      .wr_en_i  (rsp_valid_i && !rsp_beat_i),
      .wr_addr_i(rsp_slot_i),
      .wr_data_i(rsp_fields),
      .rd_en_i  (head_read),
      .rd_addr_i(slot_next),
      .rd_data_o(ext_fields)
  );

  assign ext_pair_o = ext_pair_q;
  assign ext_mark_o = ext_mark_q;
  assign ext_rsvd_o = ext_rsvd_q;
  assign ext_sample_o = ext_fields.sampling;
  assign ext_replace_o = ext_fields.replace;
  assign ext_fanout_o = ext_fields.fanout;
  assign ext_seed_o = ext_fields.seed;

  // descriptor buffer per beat
  for (genvar b = 0; b < 2; b++) begin : g_beat
    abx_ram_1r1w #(
        .Depth(Slots),
        .Width(DescDataW)
    ) u_buffer (
        .clk_i    (clk_i),
        .wr_en_i  (rsp_valid_i && rsp_beat_i == 1'(b)),
        .wr_addr_i(rsp_slot_i),
        .wr_data_i(rsp_data_i),
        .rd_en_i  (head_read),
        .rd_addr_i(slot_rd_q),
        .rd_data_o(desc_o[b*DescDataW+:DescDataW])
    );
  end

  `ABX_ASSERT_NEVER(DispatchNotReady, dispatch_i && !head_ready_o)
  `ABX_ASSERT_NEVER(ProbeNotReady, probe_i && !head_ready_o)
  `ABX_ASSERT_NEVER(ProbeMeetsDispatch, probe_i && dispatch_i)
  `ABX_ASSERT_NEVER(ProbeTwice, probe_i && (probing_q || checked_q))
  `ABX_ASSERT_NEVER(PopPastCount, CountW'(pops) > slot_count_q)
  `ABX_ASSERT_NEVER(PairWithoutExtension, dispatch_i && head_pair && !next_complete)
  `ABX_ASSERT_NEVER(PairExtensionStale, dispatch_i && head_pair && stale_q[slot_next])
  `ABX_ASSERT_NEVER(MarkMeetsDispatch, dispatch_i && mark_drop)
  `ABX_ASSERT_NEVER(MarkReady, head_ready_o && head_mark)
  `ABX_ASSERT_NEVER(DropBoth, head_drop && mark_drop)
  `ABX_ASSERT_IMPLIES(ExtHeldBetweenDispatches, !$past(head_read), $stable({ext_pair_q, ext_mark_q,
                                                                            ext_rsvd_q}))
  `ABX_ASSERT_IMPLIES(SingleExtOnlyInSmallRing, head_ready_o && head_ext && !head_pair,
                      size_q == 5'd1)
  `ABX_COVER(PairDispatched, dispatch_i && head_pair)
  `ABX_COVER(PairWraps, dispatch_i && head_pair && ((head_q + 16'd1) & index_mask) == '0)
  `ABX_COVER(PairHeldHalfPosted,
             head_live && head_pair && ((tail_q - head_q) & index_mask) == 16'd1)
  `ABX_COVER(PairSecondLineError, dispatch_i && head_pair && err_q[slot_next])
  `ABX_COVER(MarkDropped, mark_drop)
  `ABX_COVER(ExtInSmallRing, dispatch_i && head_ext && small_ring)
  `ABX_ASSERT_NEVER(GrantNotWanted, fetch_grant_i && !fetch_want_o)
  `ABX_ASSERT_NEVER(SlotOverflow, slot_count_q > CountW'(Slots))
  `ABX_ASSERT_NEVER(BeatTwice, rsp_valid_i && arrived_q[rsp_slot_i][rsp_beat_i])
  `ABX_ASSERT_NEVER(BeatToFreeSlot,
                    rsp_valid_i && CountW'(IndexW'(rsp_slot_i - slot_rd_q)) >= slot_count_q)

endmodule
