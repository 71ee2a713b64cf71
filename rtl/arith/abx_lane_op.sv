`include "abx_assert.svh"

module abx_lane_op (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [ 2:0] kind_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  // kind encoding
  localparam logic [2:0] KindFpAdd = 3'd0;
  localparam logic [2:0] KindFpMax = 3'd1;
  localparam logic [2:0] KindFpMin = 3'd2;
  localparam logic [2:0] KindIntAdd = 3'd4;
  localparam logic [2:0] KindIntMax = 3'd5;
  localparam logic [2:0] KindIntMin = 3'd6;
  localparam int unsigned Latency = 4;

  logic add_valid;
  logic compare_valid;
  logic [31:0] compare_result;

  logic [Latency-1:0] is_add_q;
  logic [Latency-3:0][31:0] short_q;

  // one-stage results bypass
  abx_fp32_add u_add (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i && kind_i == KindFpAdd),
      .a_i         (a_i),
      .b_i         (b_i),
      .valid_o     (add_valid),
      .sum_o       (result_o),
      .pass_i      (!is_add_q[Latency-2]),
      .pass_value_i(short_q[Latency-3])
  );

  abx_fp32_maxmin u_maxmin (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i && (kind_i == KindFpMax || kind_i == KindFpMin)),
      .min_i   (kind_i == KindFpMin),
      .a_i     (a_i),
      .b_i     (b_i),
      .valid_o (compare_valid),
      .result_o(compare_result)
  );

  // integer lanes wrap around. sum and compare are split into halves, the upper
  // formed for both carries, because synthesis builds a whole one as a ripple chain.
  localparam int unsigned HalfW = 16;

  logic [HalfW:0] low_sum;
  logic [HalfW-1:0] high_sum;
  logic [HalfW-1:0] high_sum_carried;
  logic [31:0] int_sum;
  logic a_above;
  logic [31:0] int_result;
  logic [31:0] int_result_q;

  assign low_sum = {1'b0, a_i[HalfW-1:0]} + {1'b0, b_i[HalfW-1:0]};
  assign high_sum = a_i[31:HalfW] + b_i[31:HalfW];
  assign high_sum_carried = a_i[31:HalfW] + b_i[31:HalfW] + HalfW'(1);
  assign int_sum = {low_sum[HalfW] ? high_sum_carried : high_sum, low_sum[HalfW-1:0]};

  assign a_above = ($signed(a_i[31:HalfW]) > $signed(b_i[31:HalfW]))
                || ((a_i[31:HalfW] == b_i[31:HalfW]) && (a_i[HalfW-1:0] > b_i[HalfW-1:0]));

  always_comb begin
    unique case (kind_i)
      KindIntMax: int_result = a_above ? a_i : b_i;
      KindIntMin: int_result = a_above ? b_i : a_i;
      default: int_result = int_sum;
    endcase
  end

  always_ff @(posedge clk_i) begin
    int_result_q <= int_result;
  end

  logic fp_q;
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    is_add_q <= {is_add_q[Latency-2:0], kind_i == KindFpAdd};
    fp_q <= kind_i[2] == 1'b0;
    short_q[0] <= fp_q ? compare_result : int_result_q;
    for (int stage = 1; stage < Latency - 2; stage++) begin
      short_q[stage] <= short_q[stage-1];
    end
  end

  assign valid_o = valid_q[Latency-1];

  `ABX_ASSERT_KNOWN(ValidInKnown, valid_i)
  `ABX_ASSERT_IMPLIES(
      KindLegal, valid_i,
      kind_i inside {KindFpAdd, KindFpMax, KindFpMin, KindIntAdd, KindIntMax, KindIntMin})
  `ABX_ASSERT_IMPLIES(AdderInStep, valid_o && is_add_q[Latency-1], add_valid)
  `ABX_ASSERT_IMPLIES(CompareInStep, valid_q[0] && fp_q && !is_add_q[0], compare_valid)

endmodule
