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

  // d_n again, norm_d[k] lined up with stage k + 1
  logic [31:0] norm_d[1:Latency-2];

  always_ff @(posedge clk_i) begin
    norm_d[1] <= norm_q;
    for (int stage = 2; stage < Latency - 1; stage++) begin
      norm_d[stage] <= norm_d[stage-1];
    end
  end

  // stage 2: seed and z * y0 (Q.42)
  logic [SeedW-1:0] seed_q;
  logic [42:0] zy0_q;

  always_ff @(posedge clk_i) begin
    logic [SeedW-1:0] seed;
    seed = Seeds[norm_q[30:24]];
    seed_q <= seed;
    zy0_q  <= 43'(norm_q) * 43'(seed);
  end

  // stages 3 and 4: y1 = y0 * (2 - z * y0), Q.30
  logic [43:0] correction1;
  logic [54:0] y1_product;
  logic [31:0] y1;

  assign correction1 = {1'b1, 43'd0} - 44'(zy0_q);

  abx_mul_split #(
      .AWidth(44),
      .BWidth(SeedW)
  ) u_y1 (
      .clk_i    (clk_i),
      .a_i      (correction1),
      .b_i      (seed_q),
      .product_o(y1_product)
  );

  assign y1 = 32'(y1_product >> 22);

  // stages 5 and 6: z * y1 (Q.62)
  logic [63:0] zy1;
  logic [31:0] y1_q;
  logic [31:0] y1_d;

  abx_mul_split #(
      .AWidth(32),
      .BWidth(32)
  ) u_zy1 (
      .clk_i    (clk_i),
      .a_i      (norm_d[3]),
      .b_i      (y1),
      .product_o(zy1)
  );

  always_ff @(posedge clk_i) begin
    y1_q <= y1;
    y1_d <= y1_q;
  end

  // stage 7: 2 - z * y1, Q.31
  logic [32:0] correction2_q;
  logic [31:0] y1_e;

  always_ff @(posedge clk_i) begin
    logic [64:0] difference;
    difference = (65'd1 << 63) - 65'(zy1);
    correction2_q <= 33'(difference >> 31);
    y1_e <= y1_d;
  end

  // stages 8 and 9: y2 = y1 * (2 - z * y1), Q.30, then one below it
  logic [64:0] y2_product;
  logic [31:0] below;

  abx_mul_split #(
      .AWidth(32),
      .BWidth(33)
  ) u_y2 (
      .clk_i    (clk_i),
      .a_i      (y1_e),
      .b_i      (correction2_q),
      .product_o(y2_product)
  );

  // the estimate is at most two below the exact quotient, so one below it is never above
  assign below = 32'(y2_product >> 31) - 32'd1;

  // stages 10 and 11: remainder 2^62 - base * d_n
  logic [63:0] base_product;
  logic [31:0] base_q;
  logic [31:0] base_d;

  abx_mul_split #(
      .AWidth(32),
      .BWidth(32)
  ) u_check (
      .clk_i    (clk_i),
      .a_i      (below),
      .b_i      (norm_d[8]),
      .product_o(base_product)
  );

  always_ff @(posedge clk_i) begin
    base_q <= below;
    base_d <= base_q;
  end

  // stage 12: remainder
  logic [63:0] remainder_q;
  logic [31:0] base_e;

  always_ff @(posedge clk_i) begin
    remainder_q <= (64'd1 << 62) - base_product;
    base_e <= base_d;
  end

  // stage 13: add the whole divisors left in the remainder
  logic [31:0] factor_q;

  always_ff @(posedge clk_i) begin
    logic [ 2:0] extra;
    logic [63:0] divisor;
    divisor = 64'(norm_d[11]);
    extra = 3'(remainder_q >= divisor) + 3'(remainder_q >= 2 * divisor)
        + 3'(remainder_q >= 3 * divisor) + 3'(remainder_q >= 4 * divisor);
    factor_q <= base_e + 32'(extra);
  end

  assign valid_o  = valid_q[Latency-1];
  assign factor_o = factor_q;
  assign shift_o  = shift_q[Latency-1];

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)
  `ABX_ASSERT_IMPLIES(DegreePositive, valid_i, degree_i != '0)
  `ABX_ASSERT_IMPLIES(RemainderPositive, valid_q[Latency-2], !remainder_q[63])
  `ABX_ASSERT_IMPLIES(EstimateClose, valid_q[Latency-2], remainder_q < 5 * 64'(norm_d[11]))
  `ABX_ASSERT_IMPLIES(FactorRange, valid_o, factor_o >= 32'h4000_0000 && factor_o <= 32'h8000_0000)

endmodule
