`include "abx_assert.svh"

module abx_neighbor_reorder_retire
  import abx_pkg::*;
#(
    parameter  int unsigned DestSlots = DefDestSlots,
    localparam int unsigned Banks     = 8,
    localparam int unsigned BankW     = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // lanes taken from the banks
    input  logic [RetireWidth-1:0] take_i,
    input  logic [      BankW-1:0] head_bank_i,
    output logic                   go_o,

    // bank reads after the take
    input line_t     [Banks-1:0] rd_data_i,
    input rob_meta_t [Banks-1:0] rd_meta_i,
    input logic      [Banks-1:0] rd_err_i,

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

  localparam int unsigned SlotRows = DestSlots / Banks;
  localparam int unsigned SlotRowW = (SlotRows > 1) ? $clog2(SlotRows) : 1;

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
      inflight_q <= take_i[0];
      s1_take_q  <= take_i;
      s1_head_q  <= head_bank_i;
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
      s1_lane[i].meta = rd_meta_i[b];
      s1_lane[i].data = rd_data_i[b];
      s1_lane[i].data_err = rd_err_i[b];
      s1_lane[i].info = slot_bank_info[s1_lane[i].meta.slot[BankW-1:0]];
    end
  end

  assign first_slot = rd_meta_i[s1_head_q].slot;

  // slot table writes are registered, because the walker's load enable arrives late.
  // an entry retires several cycles after its slot loads in any case.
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

  // slot table banked by slot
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

  // two-beat output buffer
  logic [1:0][RetireWidth-1:0] buf_valid_q;
  retire_t [1:0][RetireWidth-1:0] buf_lane_q;
  logic buf_wr_q;
  logic buf_rd_q;
  logic [1:0] buf_count_q;
  logic pop;

  // buffer room
  logic room_early;
  logic room_on_pop;

  assign pop = buf_count_q != '0 && retire_ready_i;
  assign room_early = (3'(buf_count_q) + 3'(inflight_q)) < 3'd2;
  assign room_on_pop = (3'(buf_count_q) + 3'(inflight_q)) == 3'd2;
  assign go_o = room_early || room_on_pop && retire_ready_i;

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

  // registered slot frees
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
  `ABX_ASSERT_NEVER(BufferOverflow, 3'(buf_count_q) + 3'(inflight_q) > 3'd2 + 3'(pop))
  `ABX_ASSERT_HANDSHAKE(RetireStable, retire_valid_o[0], retire_ready_i, {retire_valid_o, retire_o})
  `ABX_ASSERT_IMPLIES(RetireLanesFromZero, retire_valid_o != '0, retire_valid_o[0])
  `ABX_ASSERT_KNOWN(RetireReadyKnown, retire_ready_i)

  for (genvar i = 1; i < RetireWidth; i++) begin : g_lane_checks
    slot_t prev_slot;
    assign prev_slot = s1_lane[i-1].meta.slot;
    `ABX_ASSERT_IMPLIES(SlotsConsecutive, inflight_q && s1_take_q[i],
                        s1_lane[i].meta.slot == prev_slot
                        || s1_lane[i].meta.slot == ((32'(prev_slot) == DestSlots - 1) ? '0
                        : prev_slot + 1'b1))
  end

endmodule
