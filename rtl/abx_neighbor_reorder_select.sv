`include "abx_assert.svh"

module abx_neighbor_reorder_select
  import abx_pkg::*;
#(
    parameter  int unsigned RobEntries = 1024,
    localparam int unsigned Banks      = 8,
    localparam int unsigned IdxW       = $clog2(RobEntries),
    localparam int unsigned BytesW     = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // allocation
    input logic      [EdgesPerBeat-1:0] alloc_valid_i,
    input rob_meta_t [EdgesPerBeat-1:0] alloc_meta_i,
    input logic      [             3:0] alloc_count_i,

    // bank fronts
    input logic [Banks-1:0]             front_valid_i,
    input logic [Banks-1:0][BytesW-1:0] bytes_here_i,
    input logic [Banks-1:0][BytesW-1:0] bytes_next_i,
    input logic [Banks-1:0][BytesW-1:0] bytes_after_i,

    // take
    input  logic                   go_i,
    output logic [       IdxW-1:0] head_o,
    output logic [RetireWidth-1:0] take_o,
    output logic [      Banks-1:0] bank_ok_o,
    output logic [      Banks-1:0] bank_take_o,
    output logic [            3:0] retired_count_o
);

  localparam int unsigned BankW = 3;
  localparam int unsigned SumW = 10;
  localparam int unsigned LaneW3 = 3;

  typedef logic [IdxW-1:0] idx_t;

  // pointers
  idx_t head_q;
  logic [IdxW:0] count_q;
  logic [LaneW3:0] take_count;

  // byte budget, one cycle ahead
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
        ahead_rows[k] = bytes_here_i[b];
      end else if (k < 2 * Banks) begin
        ahead_rows[k] = bytes_next_i[b];
      end else begin
        ahead_rows[k] = bytes_after_i[b];
      end
    end
    for (int n = 0; n <= Banks; n++) begin
      for (int m = 0; m < 2 * Banks; m++) begin
        ahead_shift[n][m] = ahead_rows[n+m];
      end
    end
  end

  // pairwise window sums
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

  // rotated retire select
  logic [Banks-1:0] head_onehot_q;
  logic [RetireWidth-1:0] lane_valid;
  logic [RetireWidth-1:0] lane_ok;
  logic [LaneW3:0] ok_count;
  logic [RetireWidth-1:0] take;
  logic [Banks-1:0] bank_ok;
  logic [Banks-1:0] bank_take;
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
        lane_valid[i] = lane_valid[i] | head_onehot_q[h] & front_valid_i[b];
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

  assign take = go_i ? lane_ok : '0;
  assign bank_take = go_i ? bank_ok : '0;
  assign take_count = go_i ? ok_count : '0;

  // one-hot ready count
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

  assign take_onehot = go_i ? ok_onehot : (Banks + 1)'(1);

  // allocations arrive late and enter the byte window after the count's select.
  // lane j of the allocation is entry head + count_q + j.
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
    end else if (go_i) begin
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
      count_q <= '0;
      retired_count_q <= '0;
    end else begin
      if (go_i) begin
        head_q  <= head_q + idx_t'(ok_count);
        count_q <= count_left + (IdxW + 1)'(alloc_count_i);
      end else begin
        count_q <= count_q + (IdxW + 1)'(alloc_count_i);
      end
      retired_count_q <= take_count;
    end
  end

  assign retired_count_o = retired_count_q;
  assign head_o = head_q;
  assign take_o = take;
  assign bank_ok_o = bank_ok;
  assign bank_take_o = bank_take;

  // checks
  `ABX_ASSERT_NEVER(RobOverflow, count_q + (IdxW + 1)'(alloc_count_i) > (IdxW + 1)'(RobEntries))
  `ABX_ASSERT_NEVER(RetireBeyondCount, (IdxW + 1)'(take_count) > count_q)
  `ABX_ASSERT(HeadOneHot, head_onehot_q == Banks'(1) << head_q[BankW-1:0])
  `ABX_ASSERT(TakeIsRun, $onehot(take_onehot))

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    `ABX_ASSERT(BankTakeIsRotatedTake, bank_take[b] == take[BankW'(b)-head_q[BankW-1:0]])
  end

endmodule
