`include "abx_assert.svh"

module abx_cmd_ring
  import abx_pkg::*;
#(
    parameter  int unsigned Slots  = 4,
    localparam int unsigned IndexW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // register access, already decoded to this ring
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

    // head of the ring, ready for dispatch
    output logic                   head_ready_o,
    output logic                   head_err_o,
    output logic                   head_fence_o,
    output logic                   head_inval_o,
    output logic                   head_bypass_o,
    input  logic                   dispatch_i,
    output logic [DescDataW*2-1:0] desc_o
);

  localparam int unsigned CountW = $clog2(Slots + 1);

  // word 0 flag positions
  localparam int unsigned FlagBypass = 27;
  localparam int unsigned FlagInval = 29;
  localparam int unsigned FlagFence = 30;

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

  logic head_present;
  logic head_complete;
  logic head_drop;
  logic pop;

  assign size_ok = size_q != 5'd0 && size_q <= 5'd16;
  assign index_mask = size_ok ? 16'(~(17'h1ffff << size_q)) : 16'h0000;
  assign tail_mask = 16'(~(17'h1ffff << size_q));

  // registers, written under byte strobes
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
  assign head_next = dispatch_i ? ((head_q + 16'd1) & index_mask) : head_q;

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
          RingBaseLo[4:0]: base_lo_q <= wr_word[31:6];
          RingBaseHi[4:0]: base_hi_q <= wr_word[15:0];
          RingSize[4:0]: size_q <= wr_word[4:0];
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

  // slot queue, freed in ring order; a stale slot is dropped once both beats are in
  assign head_present = slot_count_q != '0;
  assign head_complete = &arrived_q[slot_rd_q];
  assign head_drop = head_present && head_complete && stale_q[slot_rd_q];
  assign pop = dispatch_i || head_drop;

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
    end else begin
      if (flush) begin
        stale_q <= '1;
      end
      if (fetch_grant_i) begin
        slot_wr_q <= slot_wr_q + 1'b1;
        arrived_q[slot_wr_q] <= 2'b00;
        err_q[slot_wr_q] <= 1'b0;
        stale_q[slot_wr_q] <= flush;
      end
      if (rsp_valid_i) begin
        arrived_q[rsp_slot_i][rsp_beat_i] <= 1'b1;
        if (rsp_err_i) begin
          err_q[rsp_slot_i] <= 1'b1;
        end
        if (!rsp_beat_i) begin
          fence_q[rsp_slot_i]  <= rsp_data_i[FlagFence];
          inval_q[rsp_slot_i]  <= rsp_data_i[FlagInval];
          bypass_q[rsp_slot_i] <= rsp_data_i[FlagBypass];
        end
      end
      if (pop) begin
        slot_rd_q <= slot_rd_q + 1'b1;
      end
      if (fetch_grant_i != pop) begin
        slot_count_q <= fetch_grant_i ? slot_count_q + 1'b1 : slot_count_q - 1'b1;
      end
    end
  end

  assign head_ready_o = enable_q && head_present && head_complete && !stale_q[slot_rd_q];
  assign head_err_o = err_q[slot_rd_q];
  assign head_fence_o = fence_q[slot_rd_q] && !err_q[slot_rd_q];
  assign head_inval_o = inval_q[slot_rd_q] && !err_q[slot_rd_q];
  assign head_bypass_o = bypass_q[slot_rd_q] && !err_q[slot_rd_q];

  // descriptor buffer, one array per beat
  for (genvar b = 0; b < 2; b++) begin : g_beat
    abx_ram_1r1w #(
        .Depth(Slots),
        .Width(DescDataW)
    ) u_buffer (
        .clk_i    (clk_i),
        .wr_en_i  (rsp_valid_i && rsp_beat_i == 1'(b)),
        .wr_addr_i(rsp_slot_i),
        .wr_data_i(rsp_data_i),
        .rd_en_i  (dispatch_i),
        .rd_addr_i(slot_rd_q),
        .rd_data_o(desc_o[b*DescDataW+:DescDataW])
    );
  end

  `ABX_ASSERT_NEVER(DispatchNotReady, dispatch_i && !head_ready_o)
  `ABX_ASSERT_NEVER(GrantNotWanted, fetch_grant_i && !fetch_want_o)
  `ABX_ASSERT_NEVER(SlotOverflow, slot_count_q > CountW'(Slots))
  `ABX_ASSERT_NEVER(BeatTwice, rsp_valid_i && arrived_q[rsp_slot_i][rsp_beat_i])
  `ABX_ASSERT_NEVER(BeatToFreeSlot,
                    rsp_valid_i && CountW'(IndexW'(rsp_slot_i - slot_rd_q)) >= slot_count_q)

endmodule
