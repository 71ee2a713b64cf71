`include "abx_assert.svh"

module abx_fp32_mul (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] product_o
);

  localparam int unsigned SigW = 24;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned ZerosW = 5;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned ExpW = 11;
  localparam int unsigned MaxRightShift = 63;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  function automatic logic [ZerosW-1:0] leading_zeros(input logic [SigW-1:0] value);
    logic [ZerosW-1:0] count;
    count = ZerosW'(SigW);
    for (int position = 0; position < SigW; position++) begin
      if (value[position]) begin
        count = ZerosW'(SigW - 1 - position);
      end
    end
    return count;
  endfunction

  // stage 1: classify and shift
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;
  logic [SigW-1:0] a_sig;
  logic [SigW-1:0] b_sig;
  logic [ZerosW-1:0] a_zeros;
  logic [ZerosW-1:0] b_zeros;
  logic signed [ExpW-1:0] exp_top;
  logic signed [ExpW-1:0] net_shift;

  assign a_nan = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign b_nan = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  assign a_inf = (a_i[30:23] == 8'hFF) && (a_i[22:0] == '0);
  assign b_inf = (b_i[30:23] == 8'hFF) && (b_i[22:0] == '0);
  assign a_zero = a_i[30:0] == '0;
  assign b_zero = b_i[30:0] == '0;
  assign a_sig = {a_i[30:23] != '0, a_i[22:0]};
  assign b_sig = {b_i[30:23] != '0, b_i[22:0]};
  assign a_zeros = leading_zeros(a_sig);
  assign b_zeros = leading_zeros(b_sig);

  // exponent of product bit 46 once both significands are normalized
  assign exp_top = ExpW'((a_i[30:23] == '0) ? 8'd1 : a_i[30:23])
                 + ExpW'((b_i[30:23] == '0) ? 8'd1 : b_i[30:23])
                 - ExpW'(127) - ExpW'(a_zeros) - ExpW'(b_zeros);

  // below the normal range, shift so that bit 46 carries exponent 1
  assign net_shift = (exp_top >= 1) ? ExpW'(a_zeros) + ExpW'(b_zeros)
                                    : ExpW'(a_zeros) + ExpW'(b_zeros) + exp_top - ExpW'(1);

  logic s1_valid_q;
  logic s1_sign_q;
  logic s1_nan_q;
  logic s1_inf_q;
  logic s1_zero_q;
  logic [ExpW-2:0] s1_exp_q;
  logic s1_right_q;
  logic [ShiftW-1:0] s1_shift_q;

  always_ff @(posedge clk_i) begin
    s1_sign_q  <= a_i[31] ^ b_i[31];
    s1_nan_q   <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    s1_inf_q   <= a_inf || b_inf;
    s1_zero_q  <= a_zero || b_zero;
    s1_exp_q   <= (exp_top >= 1) ? (ExpW - 1)'(exp_top) : (ExpW - 1)'(1);
    s1_right_q <= net_shift < 0;
    if (net_shift < 0) begin
      s1_shift_q <= (-net_shift > ExpW'(MaxRightShift)) ? ShiftW'(MaxRightShift)
                                                        : ShiftW'(-net_shift);
    end else begin
      s1_shift_q <= ShiftW'(net_shift);
    end
  end

  // significand product over stages 1 and 2, kept as sum and carry words
  // between them, because a product added up in stage 1 missed the clock
  logic [ProdW-1:0] s2_prod_q;

  abx_mul_split #(
      .AWidth     (SigW),
      .BWidth     (SigW),
      .CarrySelect(1'b1)
  ) u_sig_mul (
      .clk_i    (clk_i),
      .a_i      (b_sig),
      .b_i      (a_sig),
      .product_o(s2_prod_q)
  );

  // stage 2: carry the rest
  logic s2_valid_q;
  logic s2_sign_q;
  logic s2_nan_q;
  logic s2_inf_q;
  logic s2_zero_q;
  logic [ExpW-2:0] s2_exp_q;
  logic s2_right_q;
  logic [ShiftW-1:0] s2_shift_q;

  always_ff @(posedge clk_i) begin
    s2_sign_q  <= s1_sign_q;
    s2_nan_q   <= s1_nan_q;
    s2_inf_q   <= s1_inf_q;
    s2_zero_q  <= s1_zero_q;
    s2_exp_q   <= s1_exp_q;
    s2_right_q <= s1_right_q;
    s2_shift_q <= s1_shift_q;
  end

  // stage 3: normalize and cut
  logic [ProdW+63:0] right_wide;
  logic [ProdW-1:0] shifted;
  logic sticky;
  logic rest_high;
  logic rest_low;
  logic round_high;
  logic round_low;

  assign right_wide = {s2_prod_q, 64'd0} >> s2_shift_q;
  assign shifted = s2_right_q ? right_wide[ProdW+63:64] : s2_prod_q << s2_shift_q;
  assign sticky = s2_right_q && (right_wide[63:0] != '0);
  assign rest_high = (shifted[SigW-2:0] != '0) || sticky;
  assign rest_low = (shifted[SigW-3:0] != '0) || sticky;
  assign round_high = shifted[SigW-1] && (rest_high || shifted[SigW]);
  assign round_low = shifted[SigW-2] && (rest_low || shifted[SigW-1]);

  logic s3_valid_q;
  logic s3_sign_q;
  logic s3_nan_q;
  logic s3_inf_q;
  logic s3_zero_q;
  logic [ExpW-2:0] s3_exp_q;
  logic [SigW-1:0] s3_kept_q;
  logic s3_round_q;

  always_ff @(posedge clk_i) begin
    s3_sign_q  <= s2_sign_q;
    s3_nan_q   <= s2_nan_q;
    s3_inf_q   <= s2_inf_q;
    s3_zero_q  <= s2_zero_q;
    s3_exp_q   <= shifted[ProdW-1] ? s2_exp_q + (ExpW - 1)'(1) : s2_exp_q;
    s3_kept_q  <= shifted[ProdW-1] ? shifted[ProdW-1:SigW] : shifted[ProdW-2:SigW-1];
    s3_round_q <= shifted[ProdW-1] ? round_high : round_low;
  end

  // stage 4: round and pack
  logic [SigW:0] rounded;
  logic [SigW-1:0] mant;
  logic [ExpW-2:0] round_exp;
  logic [31:0] result;

  assign rounded = {1'b0, s3_kept_q} + (SigW + 1)'(s3_round_q);
  assign mant = rounded[SigW] ? rounded[SigW:1] : rounded[SigW-1:0];
  assign round_exp = rounded[SigW] ? s3_exp_q + (ExpW - 1)'(1) : s3_exp_q;

  always_comb begin
    if (s3_nan_q) begin
      result = CanonicalNan;
    end else if (s3_inf_q || (!s3_zero_q && (round_exp >= (ExpW - 1)'(255)))) begin
      result = {s3_sign_q, 8'hFF, 23'd0};
    end else if (s3_zero_q) begin
      result = {s3_sign_q, 31'd0};
    end else begin
      result = {s3_sign_q, mant[SigW-1] ? round_exp[7:0] : 8'd0, mant[SigW-2:0]};
    end
  end

  logic s4_valid_q;
  logic [31:0] s4_product_q;

  always_ff @(posedge clk_i) begin
    s4_product_q <= result;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  assign valid_o   = s4_valid_q;
  assign product_o = s4_product_q;

  `ABX_ASSERT_KNOWN(ValidInKnown, valid_i)
  `ABX_ASSERT_IMPLIES(OperandsKnown, valid_i, !$isunknown({a_i, b_i}))
  `ABX_ASSERT_IMPLIES(ProductKnown, valid_o, !$isunknown(product_o))
  `ABX_ASSERT_IMPLIES(NanIsCanonical,
                      valid_o && (product_o[30:23] == 8'hFF) && (product_o[22:0] != '0),
                      product_o == CanonicalNan)
  `ABX_ASSERT_IMPLIES(
      NormalizedProduct,
      s2_valid_q && !s2_nan_q && !s2_inf_q && !s2_zero_q && !sticky && (s2_exp_q > (ExpW - 1)'(1)),
      shifted[ProdW-1:ProdW-2] != '0)

endmodule
