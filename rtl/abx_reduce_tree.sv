`include "abx_assert.svh"

module abx_reduce_tree
  import abx_pkg::*;
  import abx_reduce_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic [                2:0]            kind_i,
    input  logic [          Lanes-1:0][LaneW-1:0] lanes_i,
    input  logic [MaxRowsPerGroup-1:0]            row_valid_i,
    input  logic [MaxRowsPerGroup-1:0][     31:0] block_weight_i,
    input  logic                                  weighted_i,
    input  logic [                3:0]            wfrac_i,
    input  logic [                1:0]            levels_i,
    input  logic                                  scan_i,
    input  logic [MaxRowsPerGroup-1:0]            row_end_i,
    output logic [          Lanes-1:0][LaneW-1:0] lanes_o,
    output logic [        Lanes/2-1:0][LaneW-1:0] level1_o,
    output logic [        Lanes/4-1:0][LaneW-1:0] level2_o
);

  localparam int unsigned MulLatency = 4;
  localparam int unsigned BlockLanes = Lanes / MaxRowsPerGroup;
  localparam int unsigned OpLatency = 4;
  localparam int unsigned Level1Lanes = Lanes / 2;
  localparam int unsigned Level2Lanes = Lanes / 4;
  localparam int unsigned Level3Lanes = Lanes / 8;
  localparam int unsigned RowsFull = 0;
  localparam int unsigned Rows16 = 1;
  localparam int unsigned Rows8 = 2;

  typedef struct packed {
    logic nan;
    logic saturate;
    logic sign;
    logic [23:0] kept;
    logic round;
  } fixed_cut_t;

  // weight * 2^frac = sig * 2^-right, and a right of 8 or less is at least 2^15
  function automatic fixed_cut_t fixed_cut(input logic [31:0] weight, input logic [3:0] frac);
    fixed_cut_t cut;
    logic [23:0] sig;
    logic [9:0] right;
    logic [47:0] spread;
    sig = {weight[30:23] != '0, weight[22:0]};
    right = 10'd150 - 10'(weight[30:23]) - 10'(frac);
    spread = {sig, 24'd0} >> (($signed(right) > 10'sd25) ? 10'd25 : right);
    cut.nan = weight[30:23] == 8'hFF && weight[22:0] != '0;
    cut.saturate = weight[30:23] == 8'hFF || $signed(right) <= 10'sd8;
    cut.sign = weight[31];
    cut.kept = spread[47:24];
    cut.round = spread[23] && (spread[22:0] != '0 || spread[24]);
    return cut;
  endfunction

  function automatic logic [15:0] fixed_weight(input fixed_cut_t cut);
    logic [16:0] magnitude;
    magnitude = 17'(cut.kept) + 17'(cut.round);
    if (cut.nan) return 16'h0000;
    if (cut.saturate) return cut.sign ? 16'h8000 : 16'h7FFF;
    if (cut.sign) return (magnitude >= 17'd32768) ? 16'h8000 : -magnitude[15:0];
    return (magnitude >= 17'd32767) ? 16'h7FFF : magnitude[15:0];
  endfunction

  // every input is registered here, so no port path reaches the multipliers,
  // the level muxes or the exit
  logic valid_q;
  logic weighted_q;
  logic [1:0] levels_q;
  logic [2:0] row_width_q;
  logic scan_q;
  logic [2:0] kind_q;
  logic [Lanes-1:0][LaneW-1:0] lanes_q;
  logic [MaxRowsPerGroup-1:0] row_valid_q;
  logic [MaxRowsPerGroup-1:0][31:0] block_weight_q;
  logic [3:0] wfrac_q;
  logic [MaxRowsPerGroup-1:0] row_end_q;
  logic [Lanes-1:0] lane_nan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      weighted_q <= 1'b0;
      levels_q <= '0;
      row_width_q <= '0;
      scan_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      weighted_q <= weighted_i;
      levels_q <= levels_i;
      row_width_q[RowsFull] <= levels_i == 2'd0;
      row_width_q[Rows16] <= levels_i == 2'd2;
      row_width_q[Rows8] <= levels_i == 2'd3;
      scan_q <= scan_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      kind_q <= kind_i;
      for (int lane = 0; lane < Lanes; lane++) begin
        lanes_q[lane] <= scan_i ? order_key_of(kind_i, lanes_i[lane]) : lanes_i[lane];
        lane_nan_q[lane] <= lane_nan_of(kind_i, lanes_i[lane]);
      end
      row_valid_q <= row_valid_i;
      block_weight_q <= block_weight_i;
      wfrac_q <= wfrac_i;
      row_end_q <= row_end_i;
    end
  end

  logic int_weighted;
  assign int_weighted = valid_q && weighted_q && kind_q[2];

  // weight multiply, one rounding per product
  logic [Lanes-1:0][LaneW-1:0] products;
  logic [Lanes-1:0] product_valid;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_mul
    abx_fp32_mul u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q && weighted_q && !kind_q[2]),
        .a_i      (lanes_q[lane]),
        .b_i      (block_weight_q[lane/BlockLanes]),
        .valid_o  (product_valid[lane]),
        .product_o(products[lane])
    );
  end

  // exact INT8 products on fixed-point weights, the conversion taking two stages
  logic int_weighted_q;
  fixed_cut_t [MaxRowsPerGroup-1:0] fixed_cut_q;
  logic [MaxRowsPerGroup-1:0][15:0] fixed_q;
  logic [1:0][Lanes-1:0][7:0] int_lanes_q;
  logic [Lanes-1:0][LaneW-1:0] int_products_q;
  logic [Lanes-1:0][LaneW-1:0] int_products_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_weighted_q <= 1'b0;
    end else begin
      int_weighted_q <= int_weighted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (int_weighted) begin
      for (int block = 0; block < MaxRowsPerGroup; block++) begin
        fixed_cut_q[block] <= fixed_cut(block_weight_q[block], wfrac_q);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        int_lanes_q[0][lane] <= lanes_q[lane][7:0];
      end
    end
    if (int_weighted_q) begin
      for (int block = 0; block < MaxRowsPerGroup; block++) begin
        fixed_q[block] <= fixed_weight(fixed_cut_q[block]);
      end
      int_lanes_q[1] <= int_lanes_q[0];
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_int_mul
    logic signed [15:0] weight;
    assign weight = fixed_q[lane/BlockLanes];

    always_ff @(posedge clk_i) begin
      int_products_q[lane] <= LaneW'($signed(int_lanes_q[1][lane]) * weight);
      int_products_d[lane] <= int_products_q[lane];
    end
  end

  logic [MulLatency-1:0][MaxRowsPerGroup-1:0] mul_rows_q;
  logic [MulLatency-1:0][2:0] mul_kind_q;
  logic [MulLatency-1:0] mul_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= '0;
    end else begin
      mul_valid_q <= {mul_valid_q[MulLatency-2:0], valid_q && weighted_q};
    end
  end

  always_ff @(posedge clk_i) begin
    mul_rows_q <= {mul_rows_q[MulLatency-2:0], row_valid_q};
    mul_kind_q <= {mul_kind_q[MulLatency-2:0], kind_q};
  end

  // tree input, straight or through the multipliers
  logic tree_valid;
  logic [2:0] tree_kind;
  logic [MaxRowsPerGroup-1:0] tree_rows;
  logic [Lanes-1:0][LaneW-1:0] tree_in;
  logic [31:0] tree_identity;
  logic pair_valid;

  assign tree_valid = weighted_q ? mul_valid_q[MulLatency-1] : valid_q;
  assign pair_valid = tree_valid && !scan_q;
  assign tree_kind = weighted_q ? mul_kind_q[MulLatency-1] : kind_q;
  assign tree_rows = weighted_q ? mul_rows_q[MulLatency-1] : row_valid_q;
  assign tree_in = !weighted_q ? lanes_q : mul_kind_q[MulLatency-1][2] ? int_products_d : products;
  assign tree_identity = lane_identity_of(tree_kind);

  // level-1 operands are picked and registered a cycle ahead of the adders, by
  // a row width decoded at the tree input, which keeps the path setting and its
  // wide fan-out out of the adder stages. every non-scan path is a cycle longer.
  logic operand_valid_q;
  logic [2:0] operand_kind_q;
  logic [3:0] operand_sides_q;
  logic [Level1Lanes-1:0][31:0] operand_left_q;
  logic [Level1Lanes-1:0][31:0] operand_right_q;
  logic [3:0] pairs_present;

  for (genvar p = 0; p < 4; p++) begin : g_pairs
    assign pairs_present[p] = tree_rows[2*p] || tree_rows[2*p+1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= pair_valid && !row_width_q[RowsFull];
    end
  end

  for (genvar m = 0; m < Level1Lanes; m++) begin : g_operand
    // 8-lane rows place pair blocks 1 and 2 swapped, so that level 2 pairs
    // lanes n and 16+n whatever the row width
    localparam int unsigned Swapped = (m / 8 == 1) ? m + 8 : (m / 8 == 2) ? m - 8 : m;

    logic [31:0] left;
    logic [31:0] right;
    logic left_present;
    logic right_present;

    // a full row passes unpaired, its halves in the two operands
    always_comb begin
      left = tree_in[m];
      right = tree_in[32+m];
      left_present = tree_rows[0] || row_width_q[RowsFull];
      right_present = tree_rows[1] || row_width_q[RowsFull];
      if (row_width_q[Rows16]) begin
        left = tree_in[2*(m/16)*16+m%16];
        right = tree_in[(2*(m/16)+1)*16+m%16];
        left_present = tree_rows[2*(m/16)];
        right_present = tree_rows[2*(m/16)+1];
      end
      if (row_width_q[Rows8]) begin
        left = tree_in[2*(Swapped/8)*8+Swapped%8];
        right = tree_in[(2*(Swapped/8)+1)*8+Swapped%8];
        left_present = tree_rows[2*(Swapped/8)];
        right_present = tree_rows[2*(Swapped/8)+1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pair_valid) begin
        operand_left_q[m]  <= left_present ? left : tree_identity;
        operand_right_q[m] <= right_present ? right : tree_identity;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid) begin
      operand_kind_q  <= tree_kind;
      operand_sides_q <= row_width_q[Rows8] ? pairs_present : {2{pairs_present[1:0]}};
    end
  end

  // level 1 adds row 2i to row 2i+1, an absent row adding the identity
  logic [Level1Lanes-1:0][31:0] level1_out;
  logic [Level1Lanes-1:0] level1_valid;
  logic [OpLatency-1:0][3:0] level1_sides_q;
  logic [OpLatency-1:0][2:0] level1_kind_q;

  for (genvar m = 0; m < Level1Lanes; m++) begin : g_level1
    abx_lane_op u_op (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (operand_valid_q),
        .kind_i  (operand_kind_q),
        .a_i     (operand_left_q[m]),
        .b_i     (operand_right_q[m]),
        .valid_o (level1_valid[m]),
        .result_o(level1_out[m])
    );
  end

  always_ff @(posedge clk_i) begin
    level1_sides_q <= {level1_sides_q[OpLatency-2:0], operand_sides_q};
    level1_kind_q  <= {level1_kind_q[OpLatency-2:0], operand_kind_q};
  end

  // level 2 adds pairs of pairs
  logic [Level2Lanes-1:0][31:0] level2_out;
  logic [Level2Lanes-1:0] level2_valid;
  logic [1:0] quads_present;
  logic [OpLatency-1:0][1:0] level2_quads_q;
  logic [OpLatency-1:0][2:0] level2_kind_q;
  logic [31:0] level2_identity_q;

  assign quads_present[0] = level1_sides_q[OpLatency-1][0] || level1_sides_q[OpLatency-1][1];
  assign quads_present[1] = level1_sides_q[OpLatency-1][2] || level1_sides_q[OpLatency-1][3];

  // presence of each side comes with the sums, decoded for the row width
  for (genvar n = 0; n < Level2Lanes; n++) begin : g_level2
    logic left_present;
    logic right_present;

    assign left_present = level1_sides_q[OpLatency-1][2*(n/8)];
    assign right_present = level1_sides_q[OpLatency-1][2*(n/8)+1];

    abx_lane_op u_op (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (level1_valid[0] && levels_q >= 2'd2),
        .kind_i  (level1_kind_q[OpLatency-1]),
        .a_i     (left_present ? level1_out[n] : level2_identity_q),
        .b_i     (right_present ? level1_out[16+n] : level2_identity_q),
        .valid_o (level2_valid[n]),
        .result_o(level2_out[n])
    );
  end

  always_ff @(posedge clk_i) begin
    level2_quads_q <= {level2_quads_q[OpLatency-2:0], quads_present};
    level2_kind_q  <= {level2_kind_q[OpLatency-2:0], level1_kind_q[OpLatency-1]};
  end

  // level 3 adds the two halves of an eight-row group
  logic [Level3Lanes-1:0][31:0] level3_out;
  logic [Level3Lanes-1:0] level3_valid;
  logic [31:0] level3_identity_q;

  // identities are formed a cycle ahead to keep the kind decode off the adders
  always_ff @(posedge clk_i) begin
    level2_identity_q <= lane_identity_of(level1_kind_q[OpLatency-2]);
    level3_identity_q <= lane_identity_of(level2_kind_q[OpLatency-2]);
  end

  for (genvar l = 0; l < Level3Lanes; l++) begin : g_level3
    abx_lane_op u_op (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (level2_valid[0] && levels_q == 2'd3),
        .kind_i  (level2_kind_q[OpLatency-1]),
        .a_i     (level2_quads_q[OpLatency-1][0] ? level2_out[l] : level3_identity_q),
        .b_i     (level2_quads_q[OpLatency-1][1] ? level2_out[8+l] : level3_identity_q),
        .valid_o (level3_valid[l]),
        .result_o(level3_out[l])
    );
  end

  assign level1_o = level1_out;
  assign level2_o = level2_out;

  // segmented max and min scan
  logic [Lanes-1:0][LaneW-1:0] scan_out;

  abx_reduce_scan u_scan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_q && scan_q),
      .kind_i     (kind_q),
      .keys_i     (lanes_q),
      .nan_i      (lane_nan_q),
      .row_valid_i(row_valid_q),
      .row_end_i  (row_end_q),
      .levels_i   (levels_q),
      .lanes_o    (scan_out)
  );

  // result at the exit of the path in use
  always_comb begin
    lanes_o = '0;
    if (scan_q) begin
      lanes_o = scan_out;
    end else begin
      unique case (levels_q)
        2'd0: lanes_o = {operand_right_q, operand_left_q};
        2'd1: lanes_o[Level1Lanes-1:0] = level1_out;
        2'd2: lanes_o[Level2Lanes-1:0] = level2_out;
        default: lanes_o[Level3Lanes-1:0] = level3_out;
      endcase
    end
  end

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)
  `ABX_ASSERT_IMPLIES(GroupNotEmpty, valid_q && levels_q != 2'd0, row_valid_q != '0)
  `ABX_ASSERT_IMPLIES(ScanOnlyMaxMin, valid_q && scan_q,
                      kind_q[1:0] != 2'd0 && !weighted_q && levels_q != 2'd0)
  `ABX_ASSERT_IMPLIES(ScanRowsFromZero, valid_q && scan_q,
                      ((row_valid_q + 8'd1) & row_valid_q) == '0)
  `ABX_ASSERT_IMPLIES(ProductsInStep, mul_valid_q[MulLatency-1] && !mul_kind_q[MulLatency-1][2],
                      product_valid[0])
  `ABX_ASSERT_IMPLIES(IntWeightsOnlyForSums, int_weighted, kind_q == 3'd4)
  `ABX_ASSERT_IMPLIES(Level3InStep, level2_valid[0] && levels_q == 2'd3,
                      level2_quads_q[OpLatency-1] != '0)
  `ABX_ASSERT(ProductLanesAgree, product_valid == '0 || product_valid == '1)
  `ABX_ASSERT(Level1LanesAgree, level1_valid == '0 || level1_valid == '1)
  `ABX_ASSERT(Level2LanesAgree, level2_valid == '0 || level2_valid == '1)
  `ABX_ASSERT(Level3LanesAgree, level3_valid == '0 || level3_valid == '1)
  `ABX_COVER(Level3Used, level3_valid[0])
  `ABX_COVER(ScanSeveralNodes, valid_q && scan_q && levels_q == 2'd3 && row_end_q[6:0] != '0)

endmodule
