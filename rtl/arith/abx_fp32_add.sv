`include "abx_assert.svh"

module abx_fp32_add (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] sum_o,
    input  logic        pass_i,
    input  logic [31:0] pass_value_i
);

  localparam int unsigned SigW = 24;
  localparam int unsigned ExtW = SigW + 3;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ExpW = 9;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  function automatic logic [ShiftW-1:0] leading_zeros(input logic [ExtW-1:0] value);
    logic [ShiftW-1:0] count;
    count = ShiftW'(ExtW);
    for (int position = 0; position < ExtW; position++) begin
      if (value[position]) begin
        count = ShiftW'(ExtW - 1 - position);
      end
    end
    return count;
  endfunction

  function automatic logic [ShiftW-1:0] trailing_zeros(input logic [SigW-1:0] value);
    logic [ShiftW-1:0] count;
    count = ShiftW'(ExtW);
    for (int position = SigW - 1; position >= 0; position--) begin
      if (value[position]) begin
        count = ShiftW'(position + 3);
      end
    end
    return count;
  endfunction

  // stage 1: classify and align
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic swap;
  logic [7:0] a_exp;
  logic [7:0] b_exp;
  logic [SigW-1:0] a_sig;
  logic [SigW-1:0] b_sig;
  logic a_exp_first;
  logic [7:0] a_lead;
  logic [7:0] b_lead;
  logic [ShiftW-1:0] a_shift;
  logic [ShiftW-1:0] b_shift;
  logic [ShiftW-1:0] shift;
  logic [SigW-1:0] near_sig;
  logic [ShiftW-1:0] far_zeros;
  logic [ExtW-1:0] aligned;

  assign a_nan = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign b_nan = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  assign a_inf = (a_i[30:23] == 8'hFF) && (a_i[22:0] == '0);
  assign b_inf = (b_i[30:23] == 8'hFF) && (b_i[22:0] == '0);
  assign swap = b_i[30:0] > a_i[30:0];
  assign a_exp = (a_i[30:23] == '0) ? 8'd1 : a_i[30:23];
  assign b_exp = (b_i[30:23] == '0) ? 8'd1 : b_i[30:23];
  assign a_sig = {a_i[30:23] != '0, a_i[22:0]};
  assign b_sig = {b_i[30:23] != '0, b_i[22:0]};

  // both alignment orders at once
  assign a_exp_first = a_exp >= b_exp;
  assign a_lead = a_exp - b_exp;
  assign b_lead = b_exp - a_exp;
  assign a_shift = (a_lead > 8'(ExtW)) ? ShiftW'(ExtW) : ShiftW'(a_lead);
  assign b_shift = (b_lead > 8'(ExtW)) ? ShiftW'(ExtW) : ShiftW'(b_lead);
  assign shift = a_exp_first ? a_shift : b_shift;
  assign near_sig = a_exp_first ? a_sig : b_sig;
  assign aligned = a_exp_first ? {b_sig, 3'b000} >> a_shift : {a_sig, 3'b000} >> b_shift;

  // sticky from trailing zeros
  assign far_zeros = a_exp_first ? trailing_zeros(b_sig) : trailing_zeros(a_sig);

  logic s1_valid_q;
  logic s1_sign_q;
  logic s1_sub_q;
  logic s1_nan_q;
  logic s1_inf_q;
  logic s1_flip_q;
  logic [7:0] s1_exp_q;
  logic [SigW-1:0] s1_near_q;
  logic [ExtW-1:0] s1_aligned_q;
  logic [ShiftW-1:0] s1_shift_q;
  logic [ShiftW-1:0] s1_zeros_q;

  // under equal exponents nothing is shifted, and the operands trade places
  // in stage 2 when b is the larger
  always_ff @(posedge clk_i) begin
    s1_sign_q <= swap ? b_i[31] : a_i[31];
    s1_sub_q <= a_i[31] ^ b_i[31];
    s1_nan_q <= a_nan || b_nan || (a_inf && b_inf && (a_i[31] != b_i[31]));
    s1_inf_q <= a_inf || b_inf;
    s1_flip_q <= swap && a_exp_first;
    s1_exp_q <= a_exp_first ? a_exp : b_exp;
    s1_near_q <= near_sig;
    s1_aligned_q <= aligned;
    s1_shift_q <= shift;
    s1_zeros_q <= far_zeros;
  end

  // stage 2: add or subtract
  logic sticky;
  logic [ExtW-1:0] aligned_sticky;
  logic [ExtW-1:0] larger_ext;
  logic [ExtW-1:0] smaller_ext;
  logic [ExtW:0] raw_sum;

  assign sticky = s1_zeros_q < s1_shift_q;
  assign aligned_sticky = {s1_aligned_q[ExtW-1:1], s1_aligned_q[0] | sticky};
  assign larger_ext = s1_flip_q ? aligned_sticky : {s1_near_q, 3'b000};
  assign smaller_ext = s1_flip_q ? {s1_near_q, 3'b000} : aligned_sticky;
  assign raw_sum = s1_sub_q ? {1'b0, larger_ext} - {1'b0, smaller_ext}
                            : {1'b0, larger_ext} + {1'b0, smaller_ext};

  logic s2_valid_q;
  logic s2_sign_q;
  logic s2_sub_q;
  logic s2_nan_q;
  logic s2_inf_q;
  logic [7:0] s2_exp_q;
  logic [ExtW:0] s2_sum_q;

  always_ff @(posedge clk_i) begin
    s2_sign_q <= s1_sign_q;
    s2_sub_q  <= s1_sub_q;
    s2_nan_q  <= s1_nan_q;
    s2_inf_q  <= s1_inf_q;
    s2_exp_q  <= s1_exp_q;
    s2_sum_q  <= raw_sum;
  end

  // stage 3: normalize
  logic [ShiftW-1:0] zeros;
  logic [7:0] exp_floor;
  logic [ShiftW-1:0] norm_shift;
  logic [ExtW-1:0] norm;
  logic [ExpW-1:0] norm_exp;

  assign zeros = leading_zeros(s2_sum_q[ExtW-1:0]);
  assign exp_floor = s2_exp_q - 8'd1;
  assign norm_shift = (8'(zeros) > exp_floor) ? ShiftW'(exp_floor) : zeros;

  always_comb begin
    if (s2_sum_q[ExtW]) begin
      norm = {s2_sum_q[ExtW:2], s2_sum_q[1] | s2_sum_q[0]};
      norm_exp = ExpW'(s2_exp_q) + ExpW'(1);
    end else begin
      norm = s2_sum_q[ExtW-1:0] << norm_shift;
      norm_exp = ExpW'(s2_exp_q) - ExpW'(norm_shift);
    end
  end

  logic s3_valid_q;
  logic s3_sign_q;
  logic s3_zero_q;
  logic s3_zero_sign_q;
  logic s3_nan_q;
  logic s3_inf_q;
  logic [ExpW-1:0] s3_exp_q;
  logic [ExtW-1:0] s3_norm_q;

  // an exact zero from cancellation is +0 under round to nearest
  always_ff @(posedge clk_i) begin
    s3_sign_q <= s2_sign_q;
    s3_zero_q <= s2_sum_q == '0;
    s3_zero_sign_q <= s2_sign_q && !s2_sub_q;
    s3_nan_q <= s2_nan_q;
    s3_inf_q <= s2_inf_q;
    s3_exp_q <= norm_exp;
    s3_norm_q <= norm;
  end

  // stage 4: round and pack
  logic round_up;
  logic [SigW:0] rounded;
  logic [SigW-1:0] mant;
  logic [ExpW-1:0] round_exp;
  logic [31:0] result;

  assign round_up = s3_norm_q[2] && ((s3_norm_q[1:0] != '0) || s3_norm_q[3]);
  assign rounded = {1'b0, s3_norm_q[ExtW-1:3]} + (SigW + 1)'(round_up);
  assign mant = rounded[SigW] ? rounded[SigW:1] : rounded[SigW-1:0];
  assign round_exp = rounded[SigW] ? s3_exp_q + ExpW'(1) : s3_exp_q;

  always_comb begin
    if (s3_nan_q) begin
      result = CanonicalNan;
    end else if (s3_inf_q || (round_exp >= ExpW'(255))) begin
      result = {s3_sign_q, 8'hFF, 23'd0};
    end else if (s3_zero_q) begin
      result = {s3_zero_sign_q, 31'd0};
    end else begin
      result = {s3_sign_q, mant[SigW-1] ? round_exp[7:0] : 8'd0, mant[SigW-2:0]};
    end
  end

  // output register bypass
  logic s4_valid_q;
  logic [31:0] s4_sum_q;

  always_ff @(posedge clk_i) begin
    s4_sum_q <= pass_i ? pass_value_i : result;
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

  assign valid_o = s4_valid_q;
  assign sum_o   = s4_sum_q;

  `ABX_ASSERT_KNOWN(ValidInKnown, valid_i)
  `ABX_ASSERT_IMPLIES(OperandsKnown, valid_i, !$isunknown({a_i, b_i}))
  `ABX_ASSERT_IMPLIES(SumKnown, valid_o, !$isunknown(sum_o))
  `ABX_ASSERT_IMPLIES(NanIsCanonical, valid_o && (sum_o[30:23] == 8'hFF) && (sum_o[22:0] != '0),
                      sum_o == CanonicalNan)
  `ABX_ASSERT_IMPLIES(NormalizedWhenNormal,
                      s3_valid_q && !s3_nan_q && !s3_inf_q && !s3_zero_q && (s3_exp_q > ExpW'(1)),
                      s3_norm_q[ExtW-1])

endmodule
