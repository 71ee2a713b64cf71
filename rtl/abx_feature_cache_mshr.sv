`include "abx_assert.svh"

module abx_feature_cache_mshr
  import abx_pkg::*;
#(
    parameter  int unsigned LineAddrW = 42,
    localparam int unsigned Mshrs     = 8,
    localparam int unsigned Targets   = 8,
    localparam int unsigned MshrW     = 3,
    localparam int unsigned CountW    = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // lookup as a request leaves stage 1
    input  logic [LineAddrW-1:0] look_line_i,
    output logic                 look_found_o,
    output logic [    MshrW-1:0] look_mshr_o,
    output logic                 look_full_o,

    // state seen by the stage-2 decision
    input  logic [LineAddrW-1:0] decide_line_i,
    output logic                 decide_found_o,
    output logic [    MshrW-1:0] decide_mshr_o,
    output logic [    Mshrs-1:0] live_o,
    output logic [    Mshrs-1:0] room_o,
    output logic                 free_valid_o,
    output logic [    MshrW-1:0] free_mshr_o,

    // updates from stage 2
    input logic                     alloc_i,
    input logic                     merge_i,
    input logic     [    MshrW-1:0] update_mshr_i,
    input logic     [LineAddrW-1:0] alloc_line_i,
    input rob_idx_t                 target_i,

    // a lookup in stage 2 that saw an MSHR holds its release
    input logic             held_valid_i,
    input logic [MshrW-1:0] held_mshr_i,

    // read returns, one per port
    input logic  [1:0]            ret_valid_i,
    input logic  [1:0][MshrW-1:0] ret_mshr_i,
    input line_t [1:0]            ret_data_i,
    input logic  [1:0]            ret_err_i,

    // fill write into the data array and tags
    output logic                  fill_ready_o,
    output logic  [LineAddrW-1:0] fill_line_o,
    output line_t                 fill_data_o,
    input  logic                  fill_block_i,
    output logic                  fill_write_o,

    // target delivery
    output logic       deliver_valid_o,
    output rob_write_t deliver_o,
    input  logic       deliver_ready_i,

    output logic idle_o
);

  typedef enum logic [2:0] {
    M_IDLE     = 3'd0,
    M_PENDING  = 3'd1,
    M_RETURNED = 3'd2,
    M_DELIVER  = 3'd3,
    M_DONE     = 3'd4
  } mshr_state_e;

  mshr_state_e [Mshrs-1:0] state_q;
  logic [Mshrs-1:0][LineAddrW-1:0] line_q;
  logic [Mshrs-1:0][CountW-1:0] count_q;
  rob_idx_t [Mshrs-1:0][Targets-1:0] target_q;
  line_t [Mshrs-1:0] data_q;
  logic [Mshrs-1:0] err_q;

  logic deliver_busy_q;
  logic [MshrW-1:0] deliver_mshr_q;
  logic [CountW-1:0] sent_q;

  // live, room and free
  always_comb begin
    free_valid_o = 1'b0;
    free_mshr_o  = '0;
    for (int m = 0; m < Mshrs; m++) begin
      live_o[m] = state_q[m] == M_PENDING || state_q[m] == M_RETURNED;
      room_o[m] = count_q[m] < CountW'(Targets);
    end
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (state_q[m] == M_IDLE) begin
        free_valid_o = 1'b1;
        free_mshr_o  = MshrW'(m);
      end
    end
  end

  // line compares, one for each stage
  always_comb begin
    look_found_o   = 1'b0;
    look_mshr_o    = '0;
    decide_found_o = 1'b0;
    decide_mshr_o  = '0;
    for (int m = 0; m < Mshrs; m++) begin
      if (live_o[m] && line_q[m] == look_line_i) begin
        look_found_o = 1'b1;
        look_mshr_o  = MshrW'(m);
      end
      if (live_o[m] && line_q[m] == decide_line_i) begin
        decide_found_o = 1'b1;
        decide_mshr_o  = MshrW'(m);
      end
    end
    look_full_o = look_found_o && !room_o[look_mshr_o];
  end

  // next fill: lowest returned MSHR, picked a cycle ahead so that the fill
  // line and the victim search start from flops. a returned MSHR stays so
  // until its fill is taken, and the delivery that follows holds off the
  // next fill until the pick has been made again.
  logic pick_valid;
  logic [MshrW-1:0] pick;
  logic pick_valid_q;
  logic [MshrW-1:0] pick_q;
  logic [LineAddrW-1:0] pick_line_q;
  logic fill_valid;
  logic [MshrW-1:0] fill_mshr;
  logic fill_take;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (state_q[m] == M_RETURNED) begin
        pick_valid = 1'b1;
        pick = MshrW'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      pick_valid_q <= pick_valid;
      pick_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_line_q <= line_q[pick];
  end

  assign fill_valid = pick_valid_q && !deliver_busy_q;
  assign fill_mshr = pick_q;

  // an errored fill skips the array write and needs no free data port
  assign fill_ready_o = fill_valid && !err_q[fill_mshr];
  assign fill_line_o = pick_line_q;
  assign fill_data_o = data_q[fill_mshr];
  assign fill_write_o = fill_ready_o && !fill_block_i;
  assign fill_take = fill_valid && (err_q[fill_mshr] || !fill_block_i);

  // delivery
  logic deliver_last;

  assign deliver_valid_o = deliver_busy_q;
  assign deliver_o.entry = target_q[deliver_mshr_q][sent_q[MshrW-1:0]];
  assign deliver_o.data = data_q[deliver_mshr_q];
  assign deliver_o.err = err_q[deliver_mshr_q];
  assign deliver_last = deliver_busy_q && deliver_ready_i && sent_q + 1'b1 == count_q[deliver_mshr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {Mshrs{M_IDLE}};
      count_q        <= '0;
      deliver_busy_q <= 1'b0;
      deliver_mshr_q <= '0;
      sent_q         <= '0;
      err_q          <= '0;
    end else begin
      // allocation and merge from stage 2
      if (alloc_i) begin
        state_q[update_mshr_i] <= M_PENDING;
        count_q[update_mshr_i] <= CountW'(1);
      end
      if (merge_i) begin
        count_q[update_mshr_i] <= count_q[update_mshr_i] + 1'b1;
      end

      // returns
      for (int p = 0; p < 2; p++) begin
        if (ret_valid_i[p]) begin
          state_q[ret_mshr_i[p]] <= M_RETURNED;
          err_q[ret_mshr_i[p]]   <= ret_err_i[p];
        end
      end

      // fill start
      if (fill_take) begin
        state_q[fill_mshr] <= M_DELIVER;
        deliver_busy_q     <= 1'b1;
        deliver_mshr_q     <= fill_mshr;
        sent_q             <= '0;
      end

      // one target per cycle
      if (deliver_busy_q && deliver_ready_i) begin
        sent_q <= sent_q + 1'b1;
        if (deliver_last) begin
          deliver_busy_q <= 1'b0;
          state_q[deliver_mshr_q] <= M_DONE;
        end
      end

      // release once no stage-2 lookup holds the MSHR
      for (int m = 0; m < Mshrs; m++) begin
        if (state_q[m] == M_DONE && !(held_valid_i && held_mshr_i == MshrW'(m))) begin
          state_q[m] <= M_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[update_mshr_i] <= alloc_line_i;
      target_q[update_mshr_i][0] <= target_i;
    end
    if (merge_i) begin
      target_q[update_mshr_i][count_q[update_mshr_i][MshrW-1:0]] <= target_i;
    end
    for (int p = 0; p < 2; p++) begin
      if (ret_valid_i[p]) begin
        data_q[ret_mshr_i[p]] <= ret_data_i[p];
      end
    end
  end

  always_comb begin
    idle_o = !deliver_busy_q;
    for (int m = 0; m < Mshrs; m++) begin
      if (state_q[m] != M_IDLE) begin
        idle_o = 1'b0;
      end
    end
  end

  // checks
  for (genvar m = 0; m < Mshrs; m++) begin : g_checks
    for (genvar n = m + 1; n < Mshrs; n++) begin : g_pair
      `ABX_ASSERT_NEVER(OneMshrPerLine, live_o[m] && live_o[n] && line_q[m] == line_q[n])
    end
    `ABX_ASSERT_NEVER(CountRange, 32'(count_q[m]) > Targets)
    `ABX_ASSERT_IMPLIES(LiveHasTarget, live_o[m], count_q[m] != '0)
  end
  `ABX_ASSERT_IMPLIES(AllocFree, alloc_i, state_q[update_mshr_i] == M_IDLE)
  `ABX_ASSERT_IMPLIES(MergeLive, merge_i, live_o[update_mshr_i] && room_o[update_mshr_i])
  `ABX_ASSERT_NEVER(AllocAndMerge, alloc_i && merge_i)
  `ABX_ASSERT_IMPLIES(ReturnPending0, ret_valid_i[0], state_q[ret_mshr_i[0]] == M_PENDING)
  `ABX_ASSERT_IMPLIES(ReturnPending1, ret_valid_i[1], state_q[ret_mshr_i[1]] == M_PENDING)
  `ABX_ASSERT_NEVER(TwoReturnsOneMshr, &ret_valid_i && ret_mshr_i[0] == ret_mshr_i[1])
  `ABX_ASSERT_IMPLIES(DeliverInRange, deliver_busy_q, sent_q < count_q[deliver_mshr_q])
  `ABX_ASSERT_IMPLIES(DeliverState, deliver_busy_q, state_q[deliver_mshr_q] == M_DELIVER)
  `ABX_ASSERT_NEVER(ErroredFillWrite, fill_write_o && err_q[fill_mshr])
  `ABX_ASSERT_IMPLIES(FillReturned, fill_valid, state_q[fill_mshr] == M_RETURNED)
  `ABX_ASSERT_IMPLIES(FillLineHeld, fill_valid, fill_line_o == line_q[fill_mshr])
  `ABX_ASSERT_HANDSHAKE(DeliverStable, deliver_valid_o, deliver_ready_i, deliver_o)

`ifndef SYNTHESIS
  // targets joined and delivered per MSHR, for the checks only
  logic [Mshrs-1:0][CountW-1:0] joined_q;
  logic [Mshrs-1:0][CountW-1:0] delivered_q;
  rob_idx_t [Mshrs-1:0][Targets-1:0] joined_entry_q;
  logic deliver_fire;
  logic [Mshrs-1:0] release_now;
  logic [MshrW-1:0] join_slot;
  rob_idx_t next_target;

  assign deliver_fire = deliver_busy_q && deliver_ready_i;
  assign join_slot = alloc_i ? '0 : joined_q[update_mshr_i][MshrW-1:0];
  assign next_target = joined_entry_q[deliver_mshr_q][delivered_q[deliver_mshr_q][MshrW-1:0]];

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      release_now[m] = state_q[m] == M_DONE && !(held_valid_i && held_mshr_i == MshrW'(m));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joined_q <= '0;
      delivered_q <= '0;
    end else begin
      if (deliver_fire) begin
        delivered_q[deliver_mshr_q] <= delivered_q[deliver_mshr_q] + 1'b1;
      end
      for (int m = 0; m < Mshrs; m++) begin
        if (release_now[m]) begin
          joined_q[m] <= '0;
          delivered_q[m] <= '0;
        end
      end
      if (alloc_i || merge_i) begin
        joined_q[update_mshr_i] <= (alloc_i ? '0 : joined_q[update_mshr_i]) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i || merge_i) begin
      joined_entry_q[update_mshr_i][join_slot] <= target_i;
    end
  end

  `ABX_ASSERT_IMPLIES(MergeOwnLine, merge_i, line_q[update_mshr_i] == alloc_line_i)
  `ABX_ASSERT_IMPLIES(
      DeliverJoinedTarget, deliver_fire,
      delivered_q[deliver_mshr_q] < joined_q[deliver_mshr_q] && deliver_o.entry == next_target)
  for (genvar m = 0; m < Mshrs; m++) begin : g_release_checks
    `ABX_ASSERT_IMPLIES(ReleaseAfterDelivery, release_now[m], delivered_q[m] == joined_q[m])
  end
`endif

endmodule
