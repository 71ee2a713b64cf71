`include "abx_assert.svh"

module abx_reduce_blocks
  import abx_pkg::*;
(
    input  logic                                  clk_i,
    input  logic [                1:0]            levels_i,
    input  logic [        Lanes/2-1:0][LaneW-1:0] level1_i,
    input  logic [        Lanes/4-1:0][LaneW-1:0] level2_i,
    input  logic [          Lanes-1:0][LaneW-1:0] exit_i,
    input  logic [MaxRowsPerGroup-1:0][      1:0] blocks_i,
    output logic [          Lanes-1:0][LaneW-1:0] lanes_o
);

  localparam int unsigned OpLatency = 4;
  localparam int unsigned PairLanes = Lanes / 2;
  localparam int unsigned QuadLanes = Lanes / 4;

  // pair sums wait one level for 16-lane rows and two for 8-lane rows, quad sums one
  logic [2*OpLatency-1:0][PairLanes-1:0][LaneW-1:0] pairs_q;
  logic [OpLatency-1:0][QuadLanes-1:0][LaneW-1:0] quads_q;

  always_ff @(posedge clk_i) begin
    pairs_q <= {pairs_q[2*OpLatency-2:0], level1_i};
    quads_q <= {quads_q[OpLatency-2:0], level2_i};
  end

  logic [PairLanes-1:0][LaneW-1:0] pairs;
  logic [PairLanes-1:0][LaneW-1:0] pairs_of_8;
  logic [QuadLanes-1:0][LaneW-1:0] quads;

  // pair sums of 8-lane rows leave the tree with blocks 1 and 2 swapped
  assign pairs_of_8 = {
    pairs_q[2*OpLatency-1][31:24],
    pairs_q[2*OpLatency-1][15:8],
    pairs_q[2*OpLatency-1][23:16],
    pairs_q[2*OpLatency-1][7:0]
  };
  assign pairs = (levels_i == 2'd2) ? pairs_q[OpLatency-1] : pairs_of_8;
  assign quads = quads_q[OpLatency-1];

  `ABX_ASSERT_NORESET(LevelsKnown, !$isunknown(levels_i))

  // block of row r at lanes r * S, its level given at its first row
  always_comb begin
    lanes_o = exit_i;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (levels_i == 2'd3) begin
        unique case (blocks_i[lane/8])
          2'd1: lanes_o[lane] = pairs[(lane/16)*8+lane%8];
          2'd2: lanes_o[lane] = quads[(lane/32)*8+lane%8];
          default: lanes_o[lane] = exit_i[lane%8];
        endcase
      end else if (levels_i == 2'd2) begin
        unique case (blocks_i[lane/16])
          2'd1: lanes_o[lane] = pairs[(lane/32)*16+lane%16];
          default: lanes_o[lane] = exit_i[lane%16];
        endcase
      end
    end
  end

endmodule
