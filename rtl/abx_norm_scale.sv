`include "abx_assert.svh"

module abx_norm_scale
  import abx_pkg::*;
#(
    parameter int unsigned FactorDepth = 32,
    localparam int unsigned FactorCountW = $clog2(FactorDepth + 1),
    localparam int unsigned HalfLanes = Lanes / 2
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  job_ctx_t [     NumJobs-1:0]            job_ctx_i,
    input  logic                                   recip_start_i,
    input  logic     [            31:0]            recip_degree_i,
    input  job_tag_t                               recip_tag_i,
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

  // the context of a job in flight does not change, so a registered copy is exact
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

  // degree reciprocal of every mean node, in node order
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

  // the job scale is picked a cycle before the reciprocal is ready, to keep
  // the select off the factor multiplier's input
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

  // the scalers take the factor one cycle after the value; a one-partial node
  // reaches them two cycles after its factor is formed, so the factor is
  // always at the queue head by then
  logic use_mean_q;
  logic use_last_q;
  job_tag_t use_tag_q;
  logic factor_head_valid;
  node_factor_t factor_head;
  logic factor_pop;
  logic factor_push;
  logic factor_ready;
  logic value_mean;

  assign value_mean = value_valid_i && value_ctx.op == OP_MEAN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_mean_q <= 1'b0;
    end else begin
      use_mean_q <= value_mean;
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
  logic [FactorW-1:0] lane_factor;
  logic signed [ExpW-1:0] lane_factor_exp;

  assign use_scale = job_scale_q[use_tag_q];
  assign lane_factor = use_mean_q ? factor_head.factor : {use_scale.sig, 32'd0};
  assign lane_factor_exp = use_mean_q ? factor_head.exp : use_scale.exp - ExpW'(32);

  // scaling and rounding to the output precision, INT32 output passing untouched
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
        .factor_i     (lane_factor),
        .factor_exp_i (lane_factor_exp),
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
  `ABX_ASSERT_IMPLIES(FactorQueueRoom, factor_push, factor_ready)
  `ABX_ASSERT_IMPLIES(RecipScaleKnown, recip_valid, !$isunknown(recip_scale_q))
  `ABX_ASSERT(ScaledLanesAgree, scaled_valid == '0 || scaled_valid == '1)

endmodule
