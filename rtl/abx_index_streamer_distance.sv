`include "abx_assert.svh"

module abx_index_streamer_distance
  import abx_pkg::*;
#(
    localparam int unsigned PosW = $clog2(IndexLines)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            alloc_i,
    input logic [PosW-1:0] alloc_pos_i,
    input logic            arrive_i,
    input logic [PosW-1:0] arrive_pos_i,

    input logic       busy_i,
    input logic [2:0] edges_i,

    output logic [PosW-1:0] distance_o
);

  localparam int unsigned RttW = 10;
  localparam int unsigned RttShift = 3;
  localparam int unsigned WindowW = 8;
  localparam int unsigned RateW = 11;
  localparam int unsigned RateShift = 2;
  localparam int unsigned ProductW = RttW + RateW;
  // lines = rtt * edges per 256 cycles / 16 edges per line / 256
  localparam int unsigned LineShift = 12;
  localparam int unsigned Margin = 4;
  localparam int unsigned MaxDistance = IndexLines - 1;
  localparam int unsigned RttReset = 128;
  localparam int unsigned RateReset = 1024;

  // registered inputs
  logic alloc_q;
  logic [PosW-1:0] alloc_pos_q;
  logic arrive_q;
  logic [PosW-1:0] arrive_pos_q;
  logic busy_q;
  logic [2:0] edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_pos_q <= '0;
      arrive_q <= 1'b0;
      arrive_pos_q <= '0;
      busy_q <= 1'b0;
      edges_q <= '0;
    end else begin
      alloc_q <= alloc_i;
      alloc_pos_q <= alloc_pos_i;
      arrive_q <= arrive_i;
      arrive_pos_q <= arrive_pos_i;
      busy_q <= busy_i;
      edges_q <= edges_i;
    end
  end

  // round-trip probe
  logic probe_q;
  logic [PosW-1:0] probe_pos_q;
  logic [RttW-1:0] probe_timer_q;
  logic [RttW+RttShift-1:0] rtt_acc_q;
  logic probe_done;
  logic [RttW-1:0] probe_sample;

  // a longer round trip is taken at once and a shorter one is averaged in, so
  // that a rise in latency never waits several samples for a deeper window
  logic rtt_rise;

  assign probe_done = probe_q && arrive_q && arrive_pos_q == probe_pos_q;
  assign rtt_rise = probe_sample > RttW'(rtt_acc_q >> RttShift);
  assign probe_sample = (probe_timer_q == '1) ? probe_timer_q : probe_timer_q + RttW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q <= 1'b0;
      probe_pos_q <= '0;
      probe_timer_q <= '0;
      rtt_acc_q <= (RttW + RttShift)'(RttReset << RttShift);
    end else begin
      if (!probe_q) begin
        if (alloc_q) begin
          probe_q <= 1'b1;
          probe_pos_q <= alloc_pos_q;
          probe_timer_q <= '0;
        end
      end else if (probe_done) begin
        probe_q <= 1'b0;
        rtt_acc_q <= rtt_rise ? {probe_sample, RttShift'(0)}
            : rtt_acc_q - (rtt_acc_q >> RttShift) + (RttW + RttShift)'(probe_sample);
      end else if (probe_timer_q != '1) begin
        probe_timer_q <= probe_timer_q + RttW'(1);
      end
    end
  end

  // edge rate per window
  logic [WindowW-1:0] window_q;
  logic [RateW-1:0] window_edges_q;
  logic [RateW+RateShift-1:0] rate_acc_q;
  logic [RateW-1:0] window_total;
  logic [RateW+RateShift-1:0] rate_kept;

  // add the late count last
  assign window_total = window_edges_q + RateW'(edges_q);
  assign rate_kept = rate_acc_q - (rate_acc_q >> RateShift) + (RateW + RateShift)'(window_edges_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      window_edges_q <= '0;
      rate_acc_q <= (RateW + RateShift)'(RateReset << RateShift);
    end else if (busy_q) begin
      window_q <= window_q + WindowW'(1);
      if (window_q == '1) begin
        window_edges_q <= '0;
        rate_acc_q <= rate_kept + (RateW + RateShift)'(edges_q);
      end else begin
        window_edges_q <= window_total;
      end
    end
  end

  // run-ahead distance in lines
  logic [RttW-1:0] rtt_q;
  logic [RateW-1:0] rate_q;
  logic [ProductW-1:0] product_q;
  logic [ProductW-LineShift-1:0] lines;
  logic [ProductW-LineShift:0] padded;

  logic unused_fraction;

  assign lines = product_q[ProductW-1:LineShift];
  assign unused_fraction = ^product_q[LineShift-1:0];
  assign padded = {1'b0, lines} + (ProductW - LineShift + 1)'(Margin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtt_q <= RttW'(RttReset);
      rate_q <= RateW'(RateReset);
      product_q <= ProductW'(RttReset * RateReset);
      distance_o <= PosW'(((RttReset * RateReset) >> LineShift) + Margin);
    end else begin
      rtt_q <= RttW'(rtt_acc_q >> RttShift);
      rate_q <= RateW'(rate_acc_q >> RateShift);
      product_q <= rtt_q * rate_q;
      distance_o <= (padded > (ProductW - LineShift + 1)'(MaxDistance)) ? PosW'(MaxDistance)
          : PosW'(padded);
    end
  end

  `ABX_ASSERT_NEVER(DistanceTooSmall, distance_o < PosW'(Margin))
  `ABX_ASSERT_NEVER(EdgesPerCycle, edges_q > 3'(EdgesPerBeat))

endmodule
