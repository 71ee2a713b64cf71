`include "abx_assert.svh"

module abx_cover_top
  import abx_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      dispatch_i,
    input job_ctx_t  dispatch_ctx_i,
    input logic      done_i,
    input cpl_done_t done_record_i
);

  logic job_sample;
  logic error_sample;

  assign job_sample = dispatch_i && !dispatch_ctx_i.invalid && !dispatch_ctx_i.fetch_error;
  assign error_sample = done_i && done_record_i.err != ERR_NONE;

  // operations and formats of jobs that pass the descriptor check
  covergroup cg_job @(posedge clk_i iff (rst_ni && job_sample));
    cp_op: coverpoint dispatch_ctx_i.op {
      bins sum = {OP_SUM};
      bins wsum = {OP_WSUM};
      bins mean = {OP_MEAN};
      bins max = {OP_MAX};
      bins min = {OP_MIN};
      bins sample = {OP_SAMPLE};
    }
    cp_in_fmt: coverpoint dispatch_ctx_i.in_fmt {
      bins fp32 = {IN_FP32};
      bins bf16 = {IN_BF16};
      bins int8 = {IN_INT8};
    }
    cp_out_fmt: coverpoint dispatch_ctx_i.out_fmt {
      bins fp32 = {OUT_FP32};
      bins bf16 = {OUT_BF16};
      bins int32 = {OUT_INT32};
    }
    x_op_in_fmt: cross cp_op, cp_in_fmt;
  endgroup

  // error classes named in completion records
  covergroup cg_error @(posedge clk_i iff (rst_ni && error_sample));
    cp_err: coverpoint done_record_i.err {
      bins desc_fetch = {ERR_DESC_FETCH};
      bins desc_check = {ERR_DESC_CHECK};
      bins rowptr_read = {ERR_ROWPTR_READ};
      bins rowptr_bad = {ERR_ROWPTR_BAD};
      bins index_read = {ERR_INDEX_READ};
      bins weight_read = {ERR_WEIGHT_READ};
      bins index_range = {ERR_INDEX_RANGE};
      bins feat_read = {ERR_FEAT_READ};
      bins out_write = {ERR_OUT_WRITE};
      bins abort = {ERR_ABORT};
    }
  endgroup

  cg_job u_cg_job = new();
  cg_error u_cg_error = new();

endmodule

bind abx_top abx_cover_top u_cover_top (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .dispatch_i    (job_start_valid && job_start_ready),
    .dispatch_ctx_i(job_ctx[job_start_tag]),
    .done_i        (cpl_done_valid),
    .done_record_i (cpl_done)
);
