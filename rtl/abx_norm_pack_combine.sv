`include "abx_assert.svh"

module abx_norm_pack_combine
  import abx_pkg::*;
#(
    parameter  int unsigned Levels    = 3,
    parameter  int unsigned OpLatency = 4,
    localparam int unsigned HalfLanes = Lanes / 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            read_i,
    input  logic [          2:0]            index_i,
    input  logic                            last_i,
    input  logic [          2:0]            kind_i,
    input  logic                            wide_i,
    input  logic                            half_i,
    input  logic [    Lanes-1:0][LaneW-1:0] word_i,
    output logic                            result_valid_o,
    output logic                            result_last_o,
    output logic [          2:0]            result_kind_o,
    output logic [HalfLanes-1:0][LaneW-1:0] result_o
);

  // registered pool words
  logic read_valid_q;
  logic [2:0] read_index_q;
  logic read_last_q;
  logic [2:0] read_kind_q;
  logic read_wide_q;
  logic read_half_q;
  logic [Lanes-1:0][LaneW-1:0] word_q;
  logic word_valid_q;
  logic [2:0] word_index_q;
  logic word_last_q;
  logic [2:0] word_kind_q;
  logic word_wide_q;
  logic word_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_i;
      word_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_index_q <= index_i;
    read_last_q  <= last_i;
    read_kind_q  <= kind_i;
    read_wide_q  <= wide_i;
    read_half_q  <= half_i;
    word_q       <= word_i;
    word_index_q <= read_index_q;
    word_last_q  <= read_last_q;
    word_kind_q  <= read_kind_q;
    word_wide_q  <= read_wide_q;
    word_half_q  <= read_half_q;
  end

  // three pairing levels, ((S0+S1)+(S2+S3))+((S4+S5)+(S6+S7)), with absent
  // partials adding the identity.
  logic [Levels:1] stage_valid;
  logic [Levels:1] stage_half;
  logic [Levels:1][2:0] stage_index;
  logic [Levels:1] stage_last;
  logic [Levels:1][2:0] stage_kind;
  logic [Levels:1][HalfLanes-1:0][LaneW-1:0] stage_data;

  // level 0, whole words
  logic [1:0][HalfLanes-1:0][LaneW-1:0] word_halves;
  logic [1:0][HalfLanes-1:0][LaneW-1:0] held0_q;
  logic held0_valid_q;
  logic word_odd;
  logic word_fire;
  logic word_sel;
  logic upper_valid_q;
  logic [2:0] upper_index_q;
  logic upper_last_q;
  logic [2:0] upper_kind_q;
  logic [HalfLanes-1:0][LaneW-1:0] upper_q;

  assign word_halves = word_q;
  assign word_odd = word_index_q[0];
  assign word_fire = word_valid_q && (word_odd || word_last_q);
  assign word_sel = !word_wide_q && word_half_q;

  always_ff @(posedge clk_i) begin
    if (word_valid_q && !word_odd) begin
      held0_q <= word_halves;
    end
    upper_q       <= word_halves[1];
    upper_index_q <= word_index_q;
    upper_last_q  <= word_last_q;
    upper_kind_q  <= word_kind_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_valid_q <= 1'b0;
      held0_valid_q <= 1'b0;
    end else begin
      upper_valid_q <= word_fire && word_wide_q;
      if (word_valid_q) begin
        held0_valid_q <= !word_odd && !word_last_q;
      end
    end
  end

  // one-hot level 0 selects
  typedef struct packed {
    logic a_held_upper;
    logic a_held_lower;
    logic a_word_lower;
    logic a_word_upper;
    logic b_upper;
    logic b_word_lower;
    logic b_word_upper;
  } operand_sel_t;

  operand_sel_t sel_q;
  logic [LaneW-1:0] sel_identity_q;

  always_ff @(posedge clk_i) begin
    logic upper_next;
    logic odd_next;
    logic half_next;
    logic [LaneW-1:0] identity_next;
    upper_next = word_fire && word_wide_q;
    odd_next   = read_index_q[0];
    half_next  = !read_wide_q && read_half_q;
    sel_q.a_held_upper <= upper_next || (odd_next && half_next);
    sel_q.a_held_lower <= !upper_next && odd_next && !half_next;
    sel_q.a_word_lower <= !upper_next && !odd_next && !half_next;
    sel_q.a_word_upper <= !upper_next && !odd_next && half_next;
    sel_q.b_upper <= upper_next && word_odd;
    sel_q.b_word_lower <= !upper_next && odd_next && !half_next;
    sel_q.b_word_upper <= !upper_next && odd_next && half_next;
    identity_next = upper_next ? lane_identity_of(word_kind_q) : lane_identity_of(read_kind_q);
    sel_identity_q <= (upper_next ? word_odd : odd_next) ? '0 : identity_next;
  end

  `ABX_ASSERT_NEVER(UpperHalfCollides, word_fire && upper_valid_q)
  `ABX_ASSERT_IMPLIES(WordOddHasPartner, word_valid_q && word_odd, held0_valid_q)
  `ABX_ASSERT_IMPLIES(WordEvenNotOverwritten, word_valid_q && !word_odd, !held0_valid_q)

  for (genvar level = 0; level < Levels; level++) begin : g_level
    logic fire;
    logic half;
    logic [2:0] index;
    logic last;
    logic [2:0] kind;
    logic [HalfLanes-1:0][LaneW-1:0] a;
    logic [HalfLanes-1:0][LaneW-1:0] b;
    logic [HalfLanes-1:0] lane_valid;
    logic [OpLatency-1:0] valid_q;
    logic [OpLatency-1:0] half_q;
    logic [OpLatency-1:0][2:0] index_q;
    logic [OpLatency-1:0] last_q;
    logic [OpLatency-1:0][2:0] kind_q;

    if (level == 0) begin : g_first
      // the held word's upper half is still in place during the second
      // cycle, since an even word that follows lands only at its end
      always_comb begin
        if (upper_valid_q) begin
          fire  = 1'b1;
          half  = 1'b1;
          index = upper_index_q;
          last  = upper_last_q;
          kind  = upper_kind_q;
        end else begin
          fire  = word_fire;
          half  = word_sel;
          index = word_index_q;
          last  = word_last_q;
          kind  = word_kind_q;
        end
        for (int lane = 0; lane < HalfLanes; lane++) begin
          a[lane] = ({LaneW{sel_q.a_held_upper}} & held0_q[1][lane])
              | ({LaneW{sel_q.a_held_lower}} & held0_q[0][lane])
              | ({LaneW{sel_q.a_word_lower}} & word_halves[0][lane])
              | ({LaneW{sel_q.a_word_upper}} & word_halves[1][lane]);
          b[lane] = ({LaneW{sel_q.b_upper}} & upper_q[lane])
              | ({LaneW{sel_q.b_word_lower}} & word_halves[0][lane])
              | ({LaneW{sel_q.b_word_upper}} & word_halves[1][lane]) | sel_identity_q;
        end
      end
    end else begin : g_upper
      // registered level input
      logic in_valid_q;
      logic in_half_q;
      logic [2:0] in_index_q;
      logic in_last_q;
      logic [2:0] in_kind_q;
      logic [HalfLanes-1:0][LaneW-1:0] in_data_q;
      logic [1:0][HalfLanes-1:0][LaneW-1:0] held_q;
      logic [1:0] held_valid_q;
      logic odd;
      logic pick_held_upper_q;
      logic pick_held_lower_q;
      logic pick_in_q;
      logic [LaneW-1:0] pick_identity_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          in_valid_q <= 1'b0;
        end else begin
          in_valid_q <= stage_valid[level];
        end
      end

      always_ff @(posedge clk_i) begin
        logic odd_next;
        in_half_q  <= stage_half[level];
        in_index_q <= stage_index[level];
        in_last_q  <= stage_last[level];
        in_kind_q  <= stage_kind[level];
        in_data_q  <= stage_data[level];
        odd_next = stage_index[level][level];
        pick_held_upper_q <= odd_next && stage_half[level];
        pick_held_lower_q <= odd_next && !stage_half[level];
        pick_in_q <= odd_next;
        pick_identity_q <= odd_next ? '0 : lane_identity_of(stage_kind[level]);
      end

      assign odd   = in_index_q[level];
      assign fire  = in_valid_q && (odd || in_last_q);
      assign half  = in_half_q;
      assign index = in_index_q;
      assign last  = in_last_q;
      assign kind  = in_kind_q;

      always_ff @(posedge clk_i) begin
        if (in_valid_q && !odd) begin
          held_q[in_half_q] <= in_data_q;
        end
      end

      for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_pick
        assign a[lane] = ({LaneW{pick_held_upper_q}} & held_q[1][lane])
            | ({LaneW{pick_held_lower_q}} & held_q[0][lane])
            | ({LaneW{!pick_in_q}} & in_data_q[lane]);
        assign b[lane] = ({LaneW{pick_in_q}} & in_data_q[lane]) | pick_identity_q;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          held_valid_q <= '0;
        end else if (in_valid_q) begin
          held_valid_q[half] <= !odd && !in_last_q;
        end
      end

      `ABX_ASSERT_IMPLIES(OddHasPartner, in_valid_q && odd, held_valid_q[half])
      `ABX_ASSERT_IMPLIES(EvenNotOverwritten, in_valid_q && !odd, !held_valid_q[half])
    end

    for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_lane
      abx_lane_op u_op (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (fire),
          .kind_i  (kind),
          .a_i     (a[lane]),
          .b_i     (b[lane]),
          .valid_o (lane_valid[lane]),
          .result_o(stage_data[level+1][lane])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[OpLatency-2:0], fire};
      end
    end

    always_ff @(posedge clk_i) begin
      half_q  <= {half_q[OpLatency-2:0], half};
      index_q <= {index_q[OpLatency-2:0], index};
      last_q  <= {last_q[OpLatency-2:0], last};
      kind_q  <= {kind_q[OpLatency-2:0], kind};
    end

    assign stage_valid[level+1] = valid_q[OpLatency-1];
    assign stage_half[level+1]  = half_q[OpLatency-1];
    assign stage_index[level+1] = index_q[OpLatency-1];
    assign stage_last[level+1]  = last_q[OpLatency-1];
    assign stage_kind[level+1]  = kind_q[OpLatency-1];

    `ABX_ASSERT(LanesAgree, lane_valid == '0 || lane_valid == '1)
  end

  `ABX_ASSERT_KNOWN(ReadKnown, read_i)
  `ABX_ASSERT_IMPLIES(RootIsLast, stage_valid[Levels], stage_last[Levels])
  `ABX_ASSERT_IMPLIES(RootIndexKnown, stage_valid[Levels], !$isunknown(stage_index[Levels]))

  assign result_valid_o = stage_valid[Levels];
  assign result_last_o  = stage_last[Levels];
  assign result_kind_o  = stage_kind[Levels];
  assign result_o       = stage_data[Levels];

endmodule
