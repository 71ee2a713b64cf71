`include "abx_assert.svh"

module abx_reduce_accum
  import abx_pkg::*;
  import abx_reduce_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  acc_meta_t                            op_meta_i,
    input  logic                                 path_weighted_i,
    input  logic      [          1:0]            path_levels_i,
    input  logic                                 path_fill_i,
    input  logic      [    Lanes-1:0][LaneW-1:0] tree_lanes_i,
    input  logic      [  Lanes/2-1:0][LaneW-1:0] tree_level1_i,
    input  logic      [  Lanes/4-1:0][LaneW-1:0] tree_level2_i,
    input  logic                                 pool_rd_en_i,
    input  logic      [PoolAddrW-1:0]            pool_rd_addr_i,
    output logic      [    Lanes-1:0][LaneW-1:0] pool_rd_data_o,
    output logic                                 sum_lands_o,
    output logic                                 fill_lands_o,
    output logic      [   ResultsW:0]            land_results_o
);

  localparam int unsigned PortLatency = 2;
  localparam int unsigned OperandLatency = 1;
  localparam int unsigned MulLatency = 4;
  localparam int unsigned MaxPathLatency = PortLatency + OperandLatency + MulLatency + 12;
  localparam int unsigned AccLatency = 5;
  localparam int unsigned FillLatency = 3;
  localparam int unsigned SlotLanes = 32;

  logic [4:0] path_latency;

  // the tree registers its inputs and the level-1 operands, and the exits are
  // registered here, so even a full row spends three cycles on the way
  assign path_latency = 5'(PortLatency) + (path_fill_i ? 5'(FillLatency)
      : 5'(OperandLatency) + (path_weighted_i ? 5'(MulLatency) : 5'd0)
      + 5'({path_levels_i, 2'b00}));

  acc_meta_t [MaxPathLatency-1:0] path_meta_q;
  acc_meta_t acc_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_meta_q <= '0;
    end else begin
      // an op leaves the line at its tap, so a longer path taken later never sees it again
      for (int stage = 0; stage < MaxPathLatency; stage++) begin
        if (5'(stage) >= path_latency) begin
          path_meta_q[stage] <= '0;
        end else if (stage == 0) begin
          path_meta_q[stage] <= op_meta_i;
        end else begin
          path_meta_q[stage] <= path_meta_q[stage-1];
        end
      end
    end
  end

  always_comb begin
    acc_in = '0;
    for (int stage = 0; stage < MaxPathLatency; stage++) begin
      if (path_latency == 5'(stage + 1)) begin
        acc_in = path_meta_q[stage];
      end
    end
  end

  // tree exits
  logic [  Lanes-1:0][LaneW-1:0] exit_lanes_q;
  logic [Lanes/2-1:0][LaneW-1:0] exit_level1_q;
  logic [Lanes/4-1:0][LaneW-1:0] exit_level2_q;

  always_ff @(posedge clk_i) begin
    exit_lanes_q  <= tree_lanes_i;
    exit_level1_q <= tree_level1_i;
    exit_level2_q <= tree_level2_i;
  end

  // every block of a packed group at its first row
  logic [Lanes-1:0][LaneW-1:0] block_lanes;

  abx_reduce_blocks u_blocks (
      .clk_i   (clk_i),
      .levels_i(path_levels_i),
      .level1_i(exit_level1_q),
      .level2_i(exit_level2_q),
      .exit_i  (exit_lanes_q),
      .blocks_i(acc_in.blocks),
      .lanes_o (block_lanes)
  );

  // accumulate: read the partial, add, write both pool copies
  logic acc_read;
  logic [Lanes-1:0][LaneW-1:0] acc_rd_data;
  acc_meta_t [AccLatency-1:0] acc_meta_q;
  logic [Lanes-1:0][LaneW-1:0] acc_lanes_q;
  logic [Lanes-1:0][LaneW-1:0] acc_sum;
  logic [Lanes-1:0] acc_sum_valid;
  logic pool_write;
  logic [PoolAddrW-1:0] pool_wr_addr;
  logic [Lanes-1:0][LaneW-1:0] pool_wr_data;

  assign acc_read = acc_in.valid && acc_in.has_data && !acc_in.first && !acc_in.fill;

  abx_ram_1r1w #(
      .Depth(PoolWords),
      .Width(Lanes * LaneW)
  ) u_pool_acc (
      .clk_i    (clk_i),
      .wr_en_i  (pool_write),
      .wr_addr_i(pool_wr_addr),
      .wr_data_i(pool_wr_data),
      .rd_en_i  (acc_read),
      .rd_addr_i(acc_in.word),
      .rd_data_o(acc_rd_data)
  );

  abx_ram_1r1w #(
      .Depth(PoolWords),
      .Width(Lanes * LaneW)
  ) u_pool_norm (
      .clk_i    (clk_i),
      .wr_en_i  (pool_write),
      .wr_addr_i(pool_wr_addr),
      .wr_data_i(pool_wr_data),
      .rd_en_i  (pool_rd_en_i),
      .rd_addr_i(pool_rd_addr_i),
      .rd_data_o(pool_rd_data_o)
  );

  // the first-write select reaches 2,048 operand bits, so each block of eight
  // lanes has a copy of its own, kept apart in synthesis
  (* keep *) logic [Lanes/8-1:0] acc_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_meta_q <= '0;
      acc_first_q <= '0;
    end else begin
      acc_meta_q <= {acc_meta_q[AccLatency-2:0], acc_in.fill ? acc_meta_t'('0) : acc_in};
      acc_first_q <= {(Lanes / 8) {acc_in.first && !acc_in.fill}};
    end
  end

  // the identity is decoded as the op enters, to keep the kind off the adders
  logic [31:0] acc_identity_q;

  always_ff @(posedge clk_i) begin
    acc_identity_q <= lane_identity_of(acc_in.kind);
  end

  always_ff @(posedge clk_i) begin
    if (acc_in.has_data && !acc_in.fill) begin
      acc_lanes_q <= acc_in.pack ? block_lanes : exit_lanes_q;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_acc
    abx_lane_op u_op (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (acc_meta_q[0].has_data),
        .kind_i  (acc_meta_q[0].kind),
        .a_i     (acc_first_q[lane/8] ? acc_identity_q : acc_rd_data[lane]),
        .b_i     (acc_lanes_q[lane]),
        .valid_o (acc_sum_valid[lane]),
        .result_o(acc_sum[lane])
    );
  end

  // join and keep the open node's value
  logic [Lanes-1:0][LaneW-1:0] fill_word_d;
  logic [Lanes-1:0][LaneW-1:0] fill_word_q;
  logic [SlotLanes-1:0][LaneW-1:0] open_value_q;
  logic [SlotLanes-1:0][LaneW-1:0] open_value_d;
  logic open_value_keep;
  acc_meta_t fill_meta_q;

  always_comb begin
    logic [2:0] first_end;
    logic [2:0] last_row;
    logic first_found;
    logic [SlotLanes-1:0][LaneW-1:0] joined;
    logic [SlotLanes-1:0][LaneW-1:0] last_block;
    first_end = '0;
    last_row = '0;
    first_found = 1'b0;
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      if (acc_in.rows[row]) begin
        last_row = 3'(row);
      end
      if (acc_in.ends[row] && !first_found) begin
        first_found = 1'b1;
        first_end   = 3'(row);
      end
    end
    if (!first_found) begin
      first_end = last_row;
    end

    // slots of the first node's last row and of the group's last row
    for (int lane = 0; lane < SlotLanes; lane++) begin
      logic [31:0] first_value;
      unique case (path_levels_i)
        2'd1: begin
          first_value = exit_lanes_q[(32*first_end+lane)%Lanes];
          last_block[lane] = exit_lanes_q[(32*last_row+lane)%Lanes];
        end
        2'd2: begin
          first_value = exit_lanes_q[(16*first_end+lane%16)%Lanes];
          last_block[lane] = exit_lanes_q[(16*last_row+lane%16)%Lanes];
        end
        default: begin
          first_value = exit_lanes_q[(8*first_end+lane%8)%Lanes];
          last_block[lane] = exit_lanes_q[(8*last_row+lane%8)%Lanes];
        end
      endcase
      joined[lane] = acc_in.joins ? lane_pick_of(acc_in.kind, open_value_q[lane], first_value) :
          first_value;
    end

    fill_word_d = exit_lanes_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [2:0] row;
      logic [4:0] offset;
      unique case (path_levels_i)
        2'd1: begin
          row = 3'(lane / 32);
          offset = 5'(lane % 32);
        end
        2'd2: begin
          row = 3'(lane / 16);
          offset = 5'(lane % 16);
        end
        default: begin
          row = 3'(lane / 8);
          offset = 5'(lane % 8);
        end
      endcase
      if (acc_in.joins && row == first_end) begin
        fill_word_d[lane] = joined[offset];
      end
    end

    open_value_keep = acc_in.valid && acc_in.fill && acc_in.has_data && !acc_in.ends[last_row];
    open_value_d = (first_end == last_row) ? joined : last_block;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_meta_q <= '0;
    end else begin
      fill_meta_q <= acc_in.fill ? acc_in : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_in.valid && acc_in.fill && acc_in.write) begin
      fill_word_q <= fill_word_d;
    end
    if (open_value_keep) begin
      open_value_q <= open_value_d;
    end
  end

  assign pool_write = acc_meta_q[AccLatency-1].has_data || (fill_meta_q.valid && fill_meta_q.write);
  assign pool_wr_addr = fill_meta_q.valid ? fill_meta_q.word : acc_meta_q[AccLatency-1].word;
  assign pool_wr_data = fill_meta_q.valid ? fill_word_q : acc_sum;

  assign sum_lands_o = acc_meta_q[AccLatency-1].valid;
  assign fill_lands_o = fill_meta_q.valid;
  assign land_results_o = (ResultsW + 1)'(acc_meta_q[AccLatency-1].results)
      + (ResultsW + 1)'(fill_meta_q.results);

  // a partial must never be read while its previous update is still in the adders
  logic read_hazard;

  always_comb begin
    read_hazard = 1'b0;
    for (int stage = 0; stage < AccLatency; stage++) begin
      if (acc_meta_q[stage].has_data && acc_meta_q[stage].word == acc_in.word) begin
        read_hazard = 1'b1;
      end
    end
  end

  `ABX_ASSERT_NEVER(ReadAfterWriteHazard, acc_read && read_hazard)
  `ABX_ASSERT_NEVER(WriteFirstHazard,
                    acc_in.has_data && acc_in.first && !acc_in.fill && read_hazard)
  `ABX_ASSERT_NEVER(LandingsMeet, sum_lands_o && fill_lands_o)
  `ABX_ASSERT_NEVER(PathTooLong, path_latency > 5'(MaxPathLatency))
  `ABX_ASSERT_IMPLIES(FillJoinHasValue, acc_in.valid && acc_in.joins, acc_in.rows[0])
  `ABX_ASSERT(AccLanesAgree, acc_sum_valid == '0 || acc_sum_valid == '1)
  for (genvar row = 0; row < MaxRowsPerGroup; row++) begin : g_block_check
    `ABX_ASSERT_IMPLIES(BlockWithinTree, acc_in.valid && acc_in.pack,
                        acc_in.blocks[row] <= path_levels_i)
  end
  `ABX_COVER(FillJoinEnds, acc_in.valid && acc_in.joins && acc_in.ends != '0)

endmodule
