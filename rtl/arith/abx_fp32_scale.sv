`include "abx_assert.svh"

module abx_fp32_scale (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        raw_i,
    input  logic        bf16_i,
    input  logic [31:0] x_i,
    input  logic [31:0] factor_i,
    input  logic [ 5:0] shift_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  localparam int unsigned Latency = 5;
  localparam int unsigned SigW = 24;
  localparam int unsigned ProdW = SigW + 32;
  localparam int unsigned ExpW = 11;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  function automatic logic [4:0] leading_zeros(input logic [SigW-1:0] value);
    logic [4:0] count;
    count = 5'(SigW);
    for (int position = 0; position < SigW; position++) begin
      if (value[position]) begin
        count = 5'(SigW - 1 - position);
      end
    end
    return count;
  endfunction

  // rounding position for a product whose top bit is at top
  function automatic logic [5:0] cut(input int top, input logic signed [ExpW-1:0] exp_base,
                                     input logic narrow);
    logic signed [ExpW-1:0] exponent;
    logic signed [ExpW-1:0] position;
    exponent = exp_base + ExpW'(top);
    position = ExpW'(top) - (narrow ? ExpW'(7) : ExpW'(23));
    if (exponent < 1) begin
      position = position + ExpW'(1) - exponent;
    end
    return (position > 63) ? 6'd63 : 6'(position);
  endfunction

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // stage 1: classify, normalize the significand, exponent of the product
  logic [7:0] exp_eff;
  logic [SigW-1:0] sig;
  logic [4:0] zeros;
  logic signed [ExpW-1:0] exp_base;

  assign exp_eff = (x_i[30:23] == '0) ? 8'd1 : x_i[30:23];
  assign sig = {x_i[30:23] != '0, x_i[22:0]};
  assign zeros = leading_zeros(sig);
  assign exp_base = ExpW'(exp_eff) - ExpW'(23) - ExpW'(zeros) - ExpW'(shift_i);

  logic [SigW-1:0] sig_q;
  logic [31:0] factor_q;
  logic [5:0] cut_low_q[1:3];
  logic [5:0] cut_high_q[1:3];
  logic signed [ExpW-1:0] exp_base_q[1:3];
  logic [3:0] narrow_q;
  logic [3:0] sign_q;
  logic [3:0] nan_q;
  logic [3:0] inf_q;
  logic [3:0] zero_q;
  logic [3:0] raw_q;
  logic [31:0] x_q[1:4];

  always_ff @(posedge clk_i) begin
    sig_q <= sig << zeros;
    factor_q <= factor_i;
    cut_low_q[1] <= cut(53, exp_base, bf16_i);
    cut_high_q[1] <= cut(54, exp_base, bf16_i);
    exp_base_q[1] <= exp_base;
    narrow_q <= {narrow_q[2:0], bf16_i};
    sign_q <= {sign_q[2:0], x_i[31]};
    nan_q <= {nan_q[2:0], x_i[30:23] == 8'hFF && x_i[22:0] != '0};
    inf_q <= {inf_q[2:0], x_i[30:0] == 31'h7F80_0000};
    zero_q <= {zero_q[2:0], x_i[30:0] == '0};
    raw_q <= {raw_q[2:0], raw_i};
    x_q[1] <= x_i;
    for (int stage = 2; stage <= 4; stage++) begin
      x_q[stage] <= x_q[stage-1];
    end
    for (int stage = 2; stage <= 3; stage++) begin
      cut_low_q[stage]  <= cut_low_q[stage-1];
      cut_high_q[stage] <= cut_high_q[stage-1];
      exp_base_q[stage] <= exp_base_q[stage-1];
    end
  end

  // stages 2 and 3: exact product
  logic [ProdW-1:0] product;

  abx_mul_split #(
      .AWidth(SigW),
      .BWidth(32)
  ) u_product (
      .clk_i    (clk_i),
      .a_i      (sig_q),
      .b_i      (factor_q),
      .product_o(product)
  );

  // stage 4: cut at the result precision and round to nearest even
  logic high;
  logic [5:0] position;
  logic [ProdW+63:0] spread;
  logic [SigW:0] kept;
  logic guard;
  logic sticky;
  logic signed [ExpW-1:0] exponent;

  assign high = product[54];
  assign position = high ? cut_high_q[3] : cut_low_q[3];
  assign spread = {product, 64'd0} >> position;
  assign kept = (SigW + 1)'(spread[ProdW+63:64]);
  assign guard = spread[63];
  assign sticky = spread[62:0] != '0;
  assign exponent = exp_base_q[3] + (high ? ExpW'(54) : ExpW'(53));

  logic [SigW:0] rounded_q;
  logic signed [ExpW-1:0] exponent_q;

  always_ff @(posedge clk_i) begin
    rounded_q  <= kept + (SigW + 1)'(guard && (sticky || kept[0]));
    exponent_q <= (exponent < 1) ? ExpW'(1) : exponent;
  end

  // stage 5: carry out of the significand, pack
  logic carry;
  logic [SigW:0] mant;
  logic signed [ExpW-1:0] final_exp;
  logic normal;
  logic [31:0] result;

  assign carry = narrow_q[3] ? rounded_q[8] : rounded_q[24];
  assign mant = carry ? rounded_q >> 1 : rounded_q;
  assign final_exp = carry ? exponent_q + ExpW'(1) : exponent_q;
  assign normal = narrow_q[3] ? mant[7] : mant[23];

  always_comb begin
    if (raw_q[3]) begin
      result = x_q[4];
    end else if (nan_q[3]) begin
      result = CanonicalNan;
    end else if (zero_q[3]) begin
      result = {sign_q[3], 31'd0};
    end else if (inf_q[3] || final_exp >= ExpW'(255)) begin
      result = {sign_q[3], 8'hFF, 23'd0};
    end else if (narrow_q[3]) begin
      result = {sign_q[3], normal ? final_exp[7:0] : 8'd0, mant[6:0], 16'd0};
    end else begin
      result = {sign_q[3], normal ? final_exp[7:0] : 8'd0, mant[22:0]};
    end
  end

  logic [31:0] result_q;
  logic raw_out_q;

  always_ff @(posedge clk_i) begin
    result_q  <= result;
    raw_out_q <= raw_q[3];
  end

  assign valid_o  = valid_q[Latency-1];
  assign result_o = result_q;

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)
  `ABX_ASSERT_IMPLIES(FactorRange, valid_i && !raw_i,
                      factor_i >= 32'h4000_0000 && factor_i <= 32'h8000_0000)
  `ABX_ASSERT_IMPLIES(ProductTopBit,
                      valid_q[2] && !raw_q[2] && !zero_q[2] && !nan_q[2] && !inf_q[2],
                      product[54:53] != '0 && product[55] == 1'b0)
  `ABX_ASSERT_IMPLIES(NanIsCanonical,
                      valid_o && !raw_out_q && result_o[30:23] == 8'hFF && result_o[22:0] != '0,
                      result_o == CanonicalNan)

endmodule
