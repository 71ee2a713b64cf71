`include "abx_assert.svh"

module abx_reduce_scan
  import abx_pkg::*;
  import abx_reduce_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic [                2:0]            kind_i,
    input  logic [          Lanes-1:0][LaneW-1:0] keys_i,
    input  logic [          Lanes-1:0]            nan_i,
    input  logic [MaxRowsPerGroup-1:0]            row_valid_i,
    input  logic [MaxRowsPerGroup-1:0]            row_end_i,
    input  logic [                1:0]            levels_i,
    output logic [          Lanes-1:0][LaneW-1:0] lanes_o
);

  localparam int unsigned ScanLevels = 3;

  // row r takes row r - 2^l when no node starts between them, so every row ends
  // up holding its node's value up to it. this is only exact for max and min.
  logic [ScanLevels:0][Lanes-1:0][LaneW-1:0] scan_data;
  logic [ScanLevels:0][Lanes-1:0] scan_nan;
  logic [ScanLevels:0][Lanes-1:0] scan_canon;
  logic [ScanLevels:0][MaxRowsPerGroup-1:0] scan_head;
  logic [ScanLevels:0] scan_valid;
  logic [ScanLevels:0][2:0] scan_kind;

  assign scan_valid[0] = valid_i;
  assign scan_kind[0]  = kind_i;
  assign scan_data[0]  = keys_i;
  assign scan_nan[0]   = nan_i;
  assign scan_canon[0] = '0;

  for (genvar row = 0; row < MaxRowsPerGroup; row++) begin : g_head
    if (row == 0) begin : g_first
      assign scan_head[0][row] = 1'b1;
    end else begin : g_later
      assign scan_head[0][row] = row_end_i[row-1] || !row_valid_i[row] || !row_valid_i[row-1];
    end
  end

  for (genvar level = 0; level < ScanLevels; level++) begin : g_scan
    localparam int unsigned Reach = 1 << level;

    logic [Lanes-1:0][LaneW-1:0] next_data;
    logic [Lanes-1:0] next_nan;
    logic [Lanes-1:0] next_canon;
    logic [MaxRowsPerGroup-1:0] next_head;

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      always_comb begin
        int unsigned row;
        int unsigned partner;
        unique case (levels_i)
          2'd1: row = lane / 32;
          2'd2: row = lane / 16;
          default: row = lane / 8;
        endcase
        unique case (levels_i)
          2'd1: partner = 32 * Reach;
          2'd2: partner = 16 * Reach;
          default: partner = 8 * Reach;
        endcase
        next_data[lane]  = scan_data[level][lane];
        next_nan[lane]   = scan_nan[level][lane];
        next_canon[lane] = scan_canon[level][lane];
        if (row >= Reach && lane >= partner && !scan_head[level][row]) begin
          logic [31:0] other;
          logic other_nan;
          other = scan_data[level][(lane-partner)%Lanes];
          other_nan = scan_nan[level][(lane-partner)%Lanes];
          // a NaN on either side wins as the canonical NaN
          if (other_nan || scan_nan[level][lane]) begin
            next_nan[lane]   = 1'b1;
            next_canon[lane] = 1'b1;
          end else if ((other > scan_data[level][lane]) == (scan_kind[level][1:0] == 2'd1)) begin
            next_data[lane] = other;
          end
        end
      end
    end

    for (genvar row = 0; row < MaxRowsPerGroup; row++) begin : g_flag
      if (row >= Reach) begin : g_reach
        assign next_head[row] = scan_head[level][row] || scan_head[level][row-Reach];
      end else begin : g_edge
        assign next_head[row] = scan_head[level][row];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scan_valid[level+1] <= 1'b0;
      end else begin
        scan_valid[level+1] <= scan_valid[level];
      end
    end

    always_ff @(posedge clk_i) begin
      if (scan_valid[level]) begin
        scan_data[level+1]  <= next_data;
        scan_nan[level+1]   <= next_nan;
        scan_canon[level+1] <= next_canon;
        scan_head[level+1]  <= next_head;
        scan_kind[level+1]  <= scan_kind[level];
      end
    end
  end

  // back from order keys; a lane never picked keeps its own NaN bits
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_out
    assign lanes_o[lane] = scan_canon[ScanLevels][lane] ? 32'h7FC0_0000 : value_of_key(
        scan_kind[ScanLevels], scan_data[ScanLevels][lane]
    );
  end

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)
  `ABX_ASSERT_IMPLIES(ScanShortRows, valid_i, levels_i != 2'd0)

endmodule
