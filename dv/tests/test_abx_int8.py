import cocotb

from abx_model.desc import IN_INT8, OP_MEAN, OUT_BF16, OUT_FP32, OUT_INT32
from abx_tb import bring_up
from abx_tb.jobs import OPS, op_job


@cocotb.test()
async def test_int8_ops(dut):
    env = await bring_up(dut, budget=600_000)
    specs = []
    for op in OPS:
        outs = (OUT_FP32, OUT_BF16) if op == OP_MEAN else (OUT_INT32, OUT_FP32, OUT_BF16)
        for out in outs:
            specs.append(op_job(env, op, IN_INT8, out, 24 if out == OUT_INT32 else 70,
                                relu=int(out == OUT_BF16)))
    await env.run_jobs(specs)
