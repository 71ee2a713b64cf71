`include "abx_assert.svh"

module abx_fp32_scale (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               raw_i,
    input  logic               integer_i,
    input  logic               bf16_i,
    input  logic               relu_i,
    input  logic        [31:0] x_i,
    // the factor is sampled one cycle after valid_i
    input  logic        [55:0] factor_i,
    input  logic signed [11:0] factor_exp_i,
    input  logic               factor_sign_i,
    input  logic               factor_nan_i,
    input  logic               factor_inf_i,
    input  logic               factor_zero_i,
    output logic               valid_o,
    output logic        [31:0] result_o
);

  localparam int unsigned Latency = 7;
  localparam int unsigned XW = 32;
  localparam int unsigned FactorW = 56;
  localparam int unsigned ProdW = XW + FactorW;
  localparam int unsigned ExpW = 12;
  localparam int unsigned PadW = ProdW + 2;
  localparam int unsigned Tops = 3;
  localparam int unsigned LowestTop = ProdW - Tops;
  localparam int unsigned MaxCut = ProdW + 1;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  function automatic logic [4:0] leading_zeros(input logic [XW-1:0] value);
    logic [4:0] count;
    count = '0;
    for (int position = 0; position < XW; position++) begin
      if (value[position]) begin
        count = 5'(XW - 1 - position);
      end
    end
    return count;
  endfunction

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // stage 1: classify and magnitude
  logic x_nan;
  logic x_inf;
  logic x_zero;
  logic x_sign;
  logic [XW-1:0] magnitude;
  logic signed [ExpW-1:0] x_exp;

  always_comb begin
    if (integer_i) begin
      x_nan = 1'b0;
      x_inf = 1'b0;
      x_zero = x_i == '0;
      x_sign = x_i[31];
      magnitude = x_i[31] ? -x_i : x_i;
      x_exp = '0;
    end else begin
      x_nan = x_i[30:23] == 8'hFF && x_i[22:0] != '0;
      x_inf = x_i[30:0] == 31'h7F80_0000;
      x_zero = x_i[30:0] == '0;
      x_sign = x_i[31];
      magnitude = XW'({x_i[30:23] != '0, x_i[22:0]});
      x_exp = ExpW'((x_i[30:23] == '0) ? 8'd1 : x_i[30:23]) - ExpW'(150);
    end
  end

  logic [XW-1:0] magnitude_q;
  logic signed [ExpW-1:0] x_exp_q;
  logic x_nan_q;
  logic x_inf_q;
  logic x_zero_q;
  logic x_sign_q;
  logic [Latency-2:0] raw_q;
  logic [Latency-2:0] narrow_q;
  logic [Latency-2:0] relu_q;
  logic [31:0] x_q[1:Latency-1];

  always_ff @(posedge clk_i) begin
    magnitude_q <= magnitude;
    x_exp_q <= x_exp;
    x_nan_q <= x_nan;
    x_inf_q <= x_inf;
    x_zero_q <= x_zero;
    x_sign_q <= x_sign;
    raw_q <= {raw_q[Latency-3:0], raw_i};
    narrow_q <= {narrow_q[Latency-3:0], bf16_i};
    relu_q <= {relu_q[Latency-3:0], relu_i};
    x_q[1] <= x_i;
    for (int stage = 2; stage < Latency; stage++) begin
      x_q[stage] <= x_q[stage-1];
    end
  end

  // stage 2: normalize, take factor
  logic [4:0] zeros;
  logic [XW-1:0] norm_q;
  logic [FactorW-1:0] factor_q;
  logic signed [ExpW-1:0] exp_q;
  logic [Latency-3:0] nan_q;
  logic [Latency-3:0] inf_q;
  logic [Latency-3:0] zero_q;
  logic [Latency-3:0] sign_q;

  assign zeros = leading_zeros(magnitude_q);

  always_ff @(posedge clk_i) begin
    logic nan;
    nan = x_nan_q || factor_nan_i || (x_zero_q && factor_inf_i) || (x_inf_q && factor_zero_i);
    norm_q <= magnitude_q << zeros;
    factor_q <= factor_i;
    exp_q <= x_exp_q - ExpW'(zeros) + factor_exp_i;
    nan_q <= {nan_q[Latency-4:0], nan};
    inf_q <= {inf_q[Latency-4:0], !nan && (x_inf_q || factor_inf_i)};
    zero_q <= {zero_q[Latency-4:0], !nan && (x_zero_q || factor_zero_i)};
    sign_q <= {sign_q[Latency-4:0], x_sign_q ^ factor_sign_i};
  end

  // stages 3 and 4: exact product, its top bit at 85, 86 or 87
  logic [ProdW-1:0] product;

  abx_mul_split #(
      .AWidth(XW),
      .BWidth(FactorW)
  ) u_product (
      .clk_i    (clk_i),
      .a_i      (norm_q),
      .b_i      (factor_q),
      .product_o(product)
  );

  // rounding cut and exponent for each top bit, subnormal results cut lower
  logic [Tops-1:0][6:0] cut_q[2];
  logic signed [Tops-1:0][ExpW-1:0] top_exp_q[2];

  always_ff @(posedge clk_i) begin
    for (int top = 0; top < Tops; top++) begin
      logic signed [ExpW-1:0] biased;
      logic signed [ExpW-1:0] position;
      biased   = exp_q + ExpW'(LowestTop + top + 127);
      position = ExpW'(LowestTop + top) - (narrow_q[1] ? ExpW'(7) : ExpW'(23));
      if (biased < 1) begin
        position = position + ExpW'(1) - biased;
      end
      cut_q[0][top] <= (position > ExpW'(MaxCut)) ? 7'(MaxCut) : 7'(position);
      top_exp_q[0][top] <= (biased < 1) ? ExpW'(1) : biased;
    end
    cut_q[1] <= cut_q[0];
    top_exp_q[1] <= top_exp_q[0];
  end

  // stage 5: precision cut
  logic [6:0] cut;
  logic signed [ExpW-1:0] top_exp;
  logic [PadW+ProdW-1:0] spread;
  logic [24:0] kept;
  logic guard;
  logic sticky;

  assign cut = product[ProdW-1] ? cut_q[1][2] : product[ProdW-2] ? cut_q[1][1] : cut_q[1][0];
  assign top_exp = product[ProdW-1] ? top_exp_q[1][2]
      : product[ProdW-2] ? top_exp_q[1][1] : top_exp_q[1][0];
  assign spread = {product, PadW'(0)} >> cut;
  assign kept = 25'(spread[PadW+ProdW-1:PadW]);
  assign guard = spread[PadW-1];
  assign sticky = spread[PadW-2:0] != '0;

  logic [24:0] kept_q;
  logic round_up_q;
  logic signed [ExpW-1:0] kept_exp_q;

  always_ff @(posedge clk_i) begin
    kept_q     <= kept;
    round_up_q <= guard && (sticky || kept[0]);
    kept_exp_q <= top_exp;
  end

  // stage 6: rounding
  logic [24:0] rounded_q;
  logic signed [ExpW-1:0] exponent_q;

  always_ff @(posedge clk_i) begin
    rounded_q  <= kept_q + 25'(round_up_q);
    exponent_q <= kept_exp_q;
  end

  // stage 7: pack and relu
  logic carry;
  logic [24:0] mant;
  logic signed [ExpW-1:0] final_exp;
  logic normal;
  logic [31:0] result;

  assign carry = narrow_q[5] ? rounded_q[8] : rounded_q[24];
  assign mant = carry ? rounded_q >> 1 : rounded_q;
  assign final_exp = carry ? exponent_q + ExpW'(1) : exponent_q;
  assign normal = narrow_q[5] ? mant[7] : mant[23];

  always_comb begin
    if (raw_q[5]) begin
      result = (relu_q[5] && x_q[6][31]) ? '0 : x_q[6];
    end else if (nan_q[4]) begin
      result = CanonicalNan;
    end else if (relu_q[5] && sign_q[4]) begin
      result = '0;
    end else if (zero_q[4]) begin
      result = {sign_q[4], 31'd0};
    end else if (inf_q[4] || final_exp >= ExpW'(255)) begin
      result = {sign_q[4], 8'hFF, 23'd0};
    end else if (narrow_q[5]) begin
      result = {sign_q[4], normal ? final_exp[7:0] : 8'd0, mant[6:0], 16'd0};
    end else begin
      result = {sign_q[4], normal ? final_exp[7:0] : 8'd0, mant[22:0]};
    end
  end

  logic [31:0] result_q;
  logic raw_out_q;

  always_ff @(posedge clk_i) begin
    result_q  <= result;
    raw_out_q <= raw_q[5];
  end

  assign valid_o  = valid_q[Latency-1];
  assign result_o = result_q;

  logic finite_q;
  assign finite_q = valid_q[3] && !raw_q[3] && !nan_q[2] && !inf_q[2] && !zero_q[2];

  `ABX_ASSERT_KNOWN(ValidKnown, valid_i)
  `ABX_ASSERT_IMPLIES(FactorNormalized,
                      valid_q[0] && !raw_q[0] && !factor_nan_i && !factor_inf_i && !factor_zero_i,
                      factor_i[55:54] != '0)
  `ABX_ASSERT_IMPLIES(ProductTopBit, finite_q, product[ProdW-1:LowestTop] != '0)
  `ABX_ASSERT_IMPLIES(NanIsCanonical,
                      valid_o && !raw_out_q && result_o[30:23] == 8'hFF && result_o[22:0] != '0,
                      result_o == CanonicalNan)

endmodule
