`include "abx_assert.svh"

module abx_norm_scale
  import abx_pkg::*;
#(
    parameter int unsigned FactorDepth = 32,
    localparam int unsigned FactorCountW = $clog2(FactorDepth + 1),
    localparam int unsigned HalfLanes = Lanes / 2,
    localparam int unsigned UnitLanes = 8,
    localparam int unsigned Units = HalfLanes / UnitLanes
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  job_ctx_t [     NumJobs-1:0]            job_ctx_i,
    input  logic                                   recip_start_i,
    input  logic     [            31:0]            recip_degree_i,
    input  job_tag_t                               recip_tag_i,
    input  logic                                   unit_start_i,
    input  job_tag_t                               unit_tag_i,
    input  logic     [       Units-1:0][      2:0] unit_degree_i,
    input  logic                                   value_valid_i,
    input  job_tag_t                               value_tag_i,
    input  logic                                   value_last_i,
    input  logic                                   value_integer_i,
    input  logic     [   HalfLanes-1:0][LaneW-1:0] value_i,
    output logic                                   result_valid_o,
    output logic     [   HalfLanes-1:0][LaneW-1:0] result_o,
    output logic     [FactorCountW-1:0]            factor_count_o
);

  localparam int unsigned ScaleLatency = 7;
  localparam int unsigned RecipLatency = 13;
  localparam int unsigned FactorLatency = 2;
  localparam int unsigned ExpW = 12;
  localparam int unsigned FactorW = 56;

  // waiver: only the output settings and the operation of the job are read here
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t value_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign value_ctx = job_ctx_i[value_tag_i];

  // scale of each job, 1.0 for FP32 and BF16 features
  typedef struct packed {
    logic [23:0] sig;
    logic signed [ExpW-1:0] exp;
    logic sign;
    logic is_nan;
    logic is_inf;
    logic is_zero;
  } scale_t;

  function automatic scale_t scale_of(input job_ctx_t job);
    scale_t scale;
    logic [7:0] exponent;
    logic [23:0] sig;
    logic [4:0] zeros;
    exponent = job.int8_scale[30:23];
    sig = {exponent != '0, job.int8_scale[22:0]};
    zeros = '0;
    for (int position = 0; position < 24; position++) begin
      if (sig[position]) begin
        zeros = 5'(23 - position);
      end
    end
    scale.sig = sig << zeros;
    scale.exp = ExpW'((exponent == '0) ? 8'd1 : exponent) - ExpW'(150) - ExpW'(zeros)
        - ((job.op == OP_WSUM) ? ExpW'(job.wfrac) : ExpW'(0));
    scale.sign = job.int8_scale[31];
    scale.is_nan = exponent == 8'hFF && job.int8_scale[22:0] != '0;
    scale.is_inf = exponent == 8'hFF && job.int8_scale[22:0] == '0;
    scale.is_zero = job.int8_scale[30:0] == '0;
    if (job.in_fmt != IN_INT8) begin
      scale = '0;
      scale.sig = 24'h80_0000;
      scale.exp = -ExpW'(23);
    end
    return scale;
  endfunction

  // registered job scales
  scale_t [NumJobs-1:0] job_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_scale_q <= '0;
    end else begin
      for (int job = 0; job < NumJobs; job++) begin
        job_scale_q[job] <= scale_of(job_ctx_i[job]);
      end
    end
  end

  // mean node reciprocals
  logic recip_valid;
  logic [31:0] recip_factor;
  logic [5:0] recip_shift;
  job_tag_t [RecipLatency-2:0] recip_tag_q;
  scale_t recip_scale_q;

  abx_degree_recip u_recip (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (recip_start_i),
      .degree_i(recip_degree_i),
      .valid_o (recip_valid),
      .factor_o(recip_factor),
      .shift_o (recip_shift)
  );

  // early job scale pick
  always_ff @(posedge clk_i) begin
    recip_tag_q   <= {recip_tag_q[RecipLatency-3:0], recip_tag_i};
    recip_scale_q <= job_scale_q[recip_tag_q[RecipLatency-2]];
  end

  // node factor, the job scale times M, both normalized so that its top bit is at 54 or 55
  typedef struct packed {
    logic signed [ExpW-1:0] exp;
    logic [FactorW-1:0] factor;
  } node_factor_t;

  logic [31:0] recip_norm;
  logic [FactorLatency-1:0] node_valid_q;
  logic [FactorLatency-1:0][ExpW-1:0] node_exp_q;
  logic [FactorW-1:0] node_product;
  node_factor_t node_factor;

  // the factor is 2^31 exactly or below 2^31, so a shift with bit 31 folded in
  // normalizes it without a select
  assign recip_norm = {recip_factor[31] | recip_factor[30], recip_factor[29:0], 1'b0};

  abx_mul_split #(
      .AWidth(24),
      .BWidth(32)
  ) u_node_factor (
      .clk_i    (clk_i),
      .a_i      (recip_scale_q.sig),
      .b_i      (recip_norm),
      .product_o(node_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= '0;
    end else begin
      node_valid_q <= {node_valid_q[FactorLatency-2:0], recip_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    node_exp_q[0] <= recip_scale_q.exp - ExpW'(recip_shift)
        - (recip_factor[31] ? ExpW'(0) : ExpW'(1));
    for (int stage = 1; stage < FactorLatency; stage++) begin
      node_exp_q[stage] <= node_exp_q[stage-1];
    end
  end

  assign node_factor.exp = node_exp_q[FactorLatency-1];
  assign node_factor.factor = node_product;

  // degree 1 to 8 reciprocals
  typedef struct packed {
    logic [31:0] recip;
    logic [5:0]  shift;
  } small_recip_t;

  typedef small_recip_t [7:0] small_table_t;

  function automatic small_table_t small_table();
    small_table_t table_value;
    for (int index = 0; index < 8; index++) begin
      longint unsigned degree;
      longint unsigned log2;
      longint unsigned recip;
      small_recip_t entry;
      degree = (index == 0) ? 8 : longint'(index);
      log2   = 0;
      for (int bit_index = 1; bit_index < 4; bit_index++) begin
        if ((degree >> bit_index) != 0) begin
          log2 = longint'(bit_index);
        end
      end
      recip = (64'd1 << (31 + log2)) / degree;
      entry.recip = recip[31] ? 32'(recip) : 32'(recip << 1);
      entry.shift = 6'(31 + log2 + (recip[31] ? 0 : 1));
      table_value[index] = entry;
    end
    return table_value;
  endfunction

  localparam small_table_t SmallRecips = small_table();

  // unit factors, two cycles ahead
  localparam int unsigned UnitLead = 2;

  logic [UnitLead-1:0] unit_valid_q;
  scale_t unit_scale_q;
  logic [Units-1:0][31:0] unit_recip_q;
  logic [Units-1:0][5:0] unit_shift_q;
  logic [Units-1:0][1:0][ExpW-1:0] unit_exp_q;
  logic [Units-1:0][FactorW-1:0] unit_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_valid_q <= '0;
    end else begin
      unit_valid_q <= {unit_valid_q[UnitLead-2:0], unit_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    unit_scale_q <= job_scale_q[unit_tag_i];
    for (int unit = 0; unit < Units; unit++) begin
      unit_recip_q[unit]  <= SmallRecips[unit_degree_i[unit]].recip;
      unit_shift_q[unit]  <= SmallRecips[unit_degree_i[unit]].shift;
      unit_exp_q[unit][0] <= unit_scale_q.exp - ExpW'(unit_shift_q[unit]);
      unit_exp_q[unit][1] <= unit_exp_q[unit][0];
    end
  end

  for (genvar unit = 0; unit < Units; unit++) begin : g_unit
    abx_mul_split #(
        .AWidth(24),
        .BWidth(32)
    ) u_unit_factor (
        .clk_i    (clk_i),
        .a_i      (unit_scale_q.sig),
        .b_i      (unit_recip_q[unit]),
        .product_o(unit_product[unit])
    );
  end

  // a one-partial node reaches the scalers two cycles after its factor is formed,
  // so the factor is always at the queue head by then.
  logic use_mean_q;
  logic use_table_q;
  logic use_last_q;
  job_tag_t use_tag_q;
  logic factor_head_valid;
  node_factor_t factor_head;
  logic factor_pop;
  logic factor_push;
  logic factor_ready;
  logic value_mean;

  assign value_mean = value_valid_i && value_ctx.op == OP_MEAN && !unit_valid_q[UnitLead-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_mean_q  <= 1'b0;
      use_table_q <= 1'b0;
    end else begin
      use_mean_q  <= value_mean;
      use_table_q <= unit_valid_q[UnitLead-1];
    end
  end

  always_ff @(posedge clk_i) begin
    use_last_q <= value_last_i;
    use_tag_q  <= value_tag_i;
  end

  assign factor_pop  = use_mean_q && use_last_q;
  assign factor_push = node_valid_q[FactorLatency-1];

  abx_fifo #(
      .Width($bits(node_factor_t)),
      .Depth(FactorDepth)
  ) u_factor_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(factor_push),
      .push_ready_o(factor_ready),
      .push_data_i (node_factor),
      .pop_valid_o (factor_head_valid),
      .pop_ready_i (factor_pop),
      .pop_data_o  (factor_head),
      .count_o     (factor_count_o)
  );

  scale_t use_scale;
  logic [Units-1:0][FactorW-1:0] lane_factor;
  logic [Units-1:0][ExpW-1:0] lane_factor_exp;

  assign use_scale = job_scale_q[use_tag_q];

  always_comb begin
    for (int unit = 0; unit < Units; unit++) begin
      if (use_table_q) begin
        lane_factor[unit] = unit_product[unit];
        lane_factor_exp[unit] = unit_exp_q[unit][1];
      end else if (use_mean_q) begin
        lane_factor[unit] = factor_head.factor;
        lane_factor_exp[unit] = factor_head.exp;
      end else begin
        lane_factor[unit] = {use_scale.sig, 32'd0};
        lane_factor_exp[unit] = use_scale.exp - ExpW'(32);
      end
    end
  end

  // scaling and rounding
  logic [HalfLanes-1:0][LaneW-1:0] scaled;
  logic [HalfLanes-1:0] scaled_valid;
  logic [HalfLanes-1:0][15:0] narrowed;
  logic [ScaleLatency-1:0] narrow_q;

  for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_post
    abx_fp32_scale u_scale (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (value_valid_i),
        .raw_i        (value_ctx.out_fmt == OUT_INT32),
        .integer_i    (value_integer_i),
        .bf16_i       (value_ctx.out_fmt == OUT_BF16),
        .relu_i       (value_ctx.relu),
        .x_i          (value_i[lane]),
        .factor_i     (lane_factor[lane/UnitLanes]),
        .factor_exp_i (lane_factor_exp[lane/UnitLanes]),
        .factor_sign_i(use_scale.sign),
        .factor_nan_i (use_scale.is_nan),
        .factor_inf_i (use_scale.is_inf),
        .factor_zero_i(use_scale.is_zero),
        .valid_o      (scaled_valid[lane]),
        .result_o     (scaled[lane])
    );

    // exact here, the value is already rounded to eight bits
    abx_fp32_to_bf16 u_narrow (
        .fp32_i(scaled[lane]),
        .bf16_o(narrowed[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    narrow_q <= {narrow_q[ScaleLatency-2:0], value_ctx.out_fmt == OUT_BF16};
  end

  assign result_valid_o = scaled_valid[0];
  assign result_o = narrow_q[ScaleLatency-1] ? {(HalfLanes * 16)'(0), narrowed} : scaled;

  `ABX_ASSERT_IMPLIES(FactorReady, use_mean_q, factor_head_valid)
  `ABX_ASSERT_IMPLIES(UnitFactorsInStep, unit_valid_q[UnitLead-1],
                      value_valid_i && value_ctx.op == OP_MEAN)
  `ABX_ASSERT_IMPLIES(FactorQueueRoom, factor_push, factor_ready)
  `ABX_ASSERT_IMPLIES(RecipScaleKnown, recip_valid, !$isunknown(recip_scale_q))
  `ABX_ASSERT(ScaledLanesAgree, scaled_valid == '0 || scaled_valid == '1)

endmodule
