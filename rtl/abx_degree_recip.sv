`include "abx_assert.svh"

module abx_degree_recip (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] degree_i,
    output logic        valid_o,
    output logic [31:0] factor_o,
    output logic [ 5:0] shift_o
);

  localparam int unsigned Latency = 13;
  localparam int unsigned SeedIndexW = 7;
  localparam int unsigned SeedW = 11;

  // 1 / z at the middle of each interval of z in [0.5, 1), scaled by 2^10
  typedef logic [SeedW-1:0] seed_table_t[2**SeedIndexW];

  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int i = 0; i < 2 ** SeedIndexW; i++) begin
      table_value[i] = SeedW'((2 * 524288 + 257 + 2 * i) / (2 * (257 + 2 * i)));
    end
    return table_value;
  endfunction

  localparam seed_table_t Seeds = seed_table();

  function automatic logic [4:0] top_bit(input logic [31:0] value);
    logic [4:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) begin
        position = 5'(bit_index);
      end
    end
    return position;
  endfunction

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // stage 1: normalize, d_n = d * 2^(31 - L) in [2^31, 2^32)
  logic [31:0] norm_q;
  logic [ 5:0] shift_q[Latency];

  always_ff @(posedge clk_i) begin
    logic [4:0] log2;
    log2 = top_bit(degree_i);
    norm_q <= degree_i << (5'd31 - log2);
    shift_q[0] <= 6'd31 + 6'(log2);
    for (int stage = 1; stage < Latency; stage++) begin
      shift_q[stage] <= shift_q[stage-1];
    end
  end

  // normalized divisor delay line
  logic [31:0] norm_d[1:Latency-2];

  always_ff @(posedge clk_i) begin
    norm_d[1] <= norm_q;
    for (int stage = 2; stage < Latency - 1; stage++) begin
      norm_d[stage] <= norm_d[stage-1];
    end
  end

  // stage 2: seed
  logic [SeedW-1:0] seed_q[3];

  always_ff @(posedge clk_i) begin
    seed_q[0] <= Seeds[norm_q[30:24]];
    seed_q[1] <= seed_q[0];
    seed_q[2] <= seed_q[1];
  end

  // stages 3 and 4: 2 - z * y0, Q.42
  logic [43:0] correction1;

  abx_mul_split #(
      .AWidth(SeedW),
      .BWidth(32),
      .PWidth(44),
      .Negate(1'b1),
      .Offset(44'd1 << 43)
  ) u_zy0 (
      .clk_i    (clk_i),
      .a_i      (seed_q[0]),
      .b_i      (norm_d[1]),
      .product_o(correction1)
  );

  // stages 5 and 6: y1 = y0 * (2 - z * y0), Q.30
  logic [54:0] y1_product;
  logic [31:0] y1;

  abx_mul_split #(
      .AWidth(SeedW),
      .BWidth(44)
  ) u_y1 (
      .clk_i    (clk_i),
      .a_i      (seed_q[2]),
      .b_i      (correction1),
      .product_o(y1_product)
  );

  assign y1 = 32'(y1_product >> 22);

  // stages 7 and 8: 2 - z * y1, Q.31
  logic [63:0] zy1_difference;
  logic [32:0] correction2;
  logic [31:0] y1_q[2];

  abx_mul_split #(
      .AWidth(32),
      .BWidth(32),
      .Negate(1'b1),
      .Offset(64'd1 << 63)
  ) u_zy1 (
      .clk_i    (clk_i),
      .a_i      (norm_d[5]),
      .b_i      (y1),
      .product_o(zy1_difference)
  );

  assign correction2 = zy1_difference[63:31];

  always_ff @(posedge clk_i) begin
    y1_q[0] <= y1;
    y1_q[1] <= y1_q[0];
  end

  // stages 9 and 10: y2 = y1 * (2 - z * y1), Q.30, less one
  logic [62:0] y2_less_one;
  logic [31:0] below;

  abx_mul_split #(
      .AWidth(32),
      .BWidth(33),
      .PWidth(63),
      .Offset(-(63'd1 << 31))
  ) u_y2 (
      .clk_i    (clk_i),
      .a_i      (y1_q[1]),
      .b_i      (correction2),
      .product_o(y2_less_one)
  );

  // the estimate is at most two below the exact quotient, so one below it is never above
  assign below = y2_less_one[62:31];

  // stages 11 and 12: remainder 2^62 - base * d_n, and the base plus each
  // correction that it can take
  logic [63:0] remainder;
  logic [31:0] base_q;
  logic [4:0][31:0] candidate_q;
  logic [33:0] triple_q;

  abx_mul_split #(
      .AWidth(32),
      .BWidth(32),
      .Negate(1'b1),
      .Offset(64'd1 << 62)
  ) u_check (
      .clk_i    (clk_i),
      .a_i      (below),
      .b_i      (norm_d[9]),
      .product_o(remainder)
  );

  always_ff @(posedge clk_i) begin
    base_q <= below;
    for (int extra = 0; extra < 5; extra++) begin
      candidate_q[extra] <= base_q + 32'(extra);
    end
    triple_q <= 34'(norm_d[10]) + 34'({norm_d[10], 1'b0});
  end

  // stage 13: add the whole divisors left in the remainder, which is below
  // 5 * d_n and so below 2^35
  localparam int unsigned RemainderW = 36;
  logic [31:0] factor_q;

  always_ff @(posedge clk_i) begin
    logic [RemainderW-1:0] rest;
    logic [RemainderW-1:0] divisor;
    logic [2:0] extra;
    rest = remainder[RemainderW-1:0];
    divisor = RemainderW'(norm_d[11]);
    extra = 3'(rest >= divisor) + 3'(rest >= 2 * divisor) + 3'(rest >= RemainderW'(triple_q))
        + 3'(rest >= 4 * divisor);
    factor_q <= candidate_q[extra];
  end

  assign valid_o  = valid_q[Latency-1];
  assign factor_o = factor_q;
  assign shift_o  = shift_q[Latency-1];

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)
  `ABX_ASSERT_IMPLIES(DegreePositive, valid_i, degree_i != '0)
  `ABX_ASSERT_IMPLIES(RemainderPositive, valid_q[Latency-2], !remainder[63])
  `ABX_ASSERT_IMPLIES(EstimateClose, valid_q[Latency-2], remainder < 5 * 64'(norm_d[Latency-2]))
  `ABX_ASSERT_IMPLIES(FactorRange, valid_o, factor_o >= 32'h4000_0000 && factor_o <= 32'h8000_0000)

endmodule
