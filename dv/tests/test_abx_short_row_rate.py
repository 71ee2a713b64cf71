import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model.desc import IN_BF16, IN_FP32, OP_MAX, OP_MEAN, OP_MIN, OP_SUM, OUT_BF16, OUT_FP32
from abx_tb import graphs
from abx_tb.env import FILL
from abx_tb.feeder import JobFeeder
from abx_tb.jobs import make_job
from test_abx_usecases import finish_checks, rate, sample, start

LINE = 64
NODES = 400
TABLE_ROWS = 64
WINDOW = 4_000


def line_aligned(env, desc):
    """Moves the output rows up to the next line boundary, inside the slack of their region."""
    base = -(-desc.out_base // LINE) * LINE
    start = base + desc.node_first * desc.out_stride
    end = base + (desc.node_first + desc.node_count) * desc.out_stride
    old = desc.out_base + desc.node_first * desc.out_stride
    env.output_regions.remove((old, old + (end - start)))
    env.memory.write(start, bytes([FILL]) * (end - start))
    env.output_regions.append((start, end))
    return desc.copy(out_base=base)


async def measure(dut, cases, degree, row_len, in_fmt, out_fmt):
    """Rows per cycle of each (name, op) case in turn on one bring-up, the jobs of each case
    checked against the model before the next starts."""
    env = await start(dut, budget=400_000 * len(cases))
    for name, op in cases:
        def make(_, op=op):
            indptr, indices = graphs.from_degrees(np.full(NODES, degree, np.int64), TABLE_ROWS,
                                                  env.rng)
            desc = make_job(env, indptr, row_len, indices=indices, rows=TABLE_ROWS, op=op,
                            in_fmt=in_fmt, out_fmt=out_fmt)
            return line_aligned(env, desc)

        feeder = JobFeeder.from_descriptors(env, make, depth=3)
        while feeder.done < 1:
            await env.wait_cycles(50)
        first = await sample(env, "ROWS")
        await ClockCycles(dut.clk, WINDOW)
        last = await sample(env, "ROWS")
        value, window = rate(first, last)
        dut._log.info("%s: %.3f rows per cycle over %d cycles", name, value, window)
        print(f"MEASURE {name} rows_per_cycle={value:.4f} window={window}")
        jobs = await feeder.finish()
        await finish_checks(env, jobs)


@cocotb.test()
async def test_degree_one_fp32_rows(dut):
    """Degree-1 max nodes on 8-element FP32 rows written back to back from a line boundary.
    Rows per cycle are read from the ROWS counter over the window and printed."""
    await measure(dut, [("degree_1_fp32_8", OP_MAX)], 1, 8, IN_FP32, OUT_FP32)


@cocotb.test()
async def test_degree_two_bf16_rows(dut):
    """Degree-2 min nodes on 16-element BF16 rows, two 32-byte rows to a line."""
    await measure(dut, [("degree_2_bf16_16", OP_MIN)], 2, 16, IN_BF16, OUT_BF16)


@cocotb.test()
async def test_degree_one_fp32_rows_sum_mean(dut):
    """Degree-1 sum and mean nodes on the rows of the max case, one after the other."""
    await measure(dut, [("degree_1_fp32_8_sum", OP_SUM), ("degree_1_fp32_8_mean", OP_MEAN)], 1, 8,
                  IN_FP32, OUT_FP32)


@cocotb.test()
async def test_degree_two_bf16_rows_sum_mean(dut):
    """Degree-2 sum and mean nodes on the rows of the min case, one after the other."""
    await measure(dut, [("degree_2_bf16_16_sum", OP_SUM), ("degree_2_bf16_16_mean", OP_MEAN)], 2,
                  16, IN_BF16, OUT_BF16)
