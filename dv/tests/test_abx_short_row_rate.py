import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model.desc import IN_FP32, OP_MAX, OUT_FP32
from abx_tb import graphs
from abx_tb.env import FILL
from abx_tb.jobs import make_job
from test_abx_usecases import Feeder, finish_checks, rate, sample, start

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


@cocotb.test()
async def test_degree_one_fp32_rows(dut):
    """Degree-1 max nodes on 8-element FP32 rows written back to back from a line boundary.
    Rows per cycle are read from the ROWS counter over the window and printed."""
    env = await start(dut, budget=400_000)

    def make(_):
        indptr, indices = graphs.from_degrees(np.ones(NODES, np.int64), TABLE_ROWS, env.rng)
        desc = make_job(env, indptr, 8, indices=indices, rows=TABLE_ROWS, op=OP_MAX,
                        in_fmt=IN_FP32, out_fmt=OUT_FP32)
        return line_aligned(env, desc)

    feeder = Feeder(env, make, depth=3)
    while feeder.done < 1:
        await env.wait_cycles(50)
    first = await sample(env, "ROWS")
    await ClockCycles(dut.clk, WINDOW)
    last = await sample(env, "ROWS")
    value, window = rate(first, last)
    dut._log.info("degree-1 max on 8-element FP32 rows: %.3f rows per cycle over %d cycles",
                  value, window)
    print(f"MEASURE degree_1_fp32_8 rows_per_cycle={value:.4f} window={window}")
    jobs = await feeder.finish()
    await finish_checks(env, jobs)
