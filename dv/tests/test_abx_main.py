import cocotb
import numpy as np

from abx_tb import bring_up, graphs
from abx_tb.env import REG_CTRL, REG_ID, REG_SPLIT, REG_STATUS, REG_VERSION
from abx_tb.jobs import degrees, make_job


@cocotb.test()
async def test_registers_after_reset(dut):
    env = await bring_up(dut)
    assert await env.read(REG_ID) == 0x41425847
    assert await env.read(REG_VERSION) == 0x00010100
    ports = int(dut.FEAT_PORTS.value) if hasattr(dut, "FEAT_PORTS") else 2
    assert await env.read(REG_CTRL) & 1 == (1 if ports == 2 else 0)
    assert await env.read(REG_SPLIT) == 2048
    assert await env.read(REG_STATUS) & 2
    env.check_errors()


@cocotb.test()
async def test_degree_zero_and_one(dut):
    env = await bring_up(dut)
    specs = [
        make_job(env, degrees([0] * 40), 16),
        make_job(env, degrees([1] * 40), 16),
        make_job(env, degrees([0, 1, 0, 0, 1, 1, 0, 2, 0, 0, 0, 1]), 16),
        make_job(env, degrees([]), 16),
    ]
    await env.run_jobs(specs)


@cocotb.test()
async def test_row_lengths(dut):
    env = await bring_up(dut, budget=400_000)
    specs = []
    for r in (1, 7, 8, 9, 16, 33, 64, 65, 1024):
        nodes = 6 if r == 1024 else 24
        deg = env.rng.integers(0, 5 if r == 1024 else 12, nodes)
        specs.append(make_job(env, degrees(deg), r))
    await env.run_jobs(specs)


@cocotb.test()
async def test_rows_straddle_lines_and_table_end(dut):
    env = await bring_up(dut)
    specs = []
    # row counts chosen so that the last row ends exactly at the table's end
    for r, stride, rows in ((9, 36, 16), (16, 68, 17), (33, 132, 16), (65, 260, 16), (7, 28, 16)):
        deg = env.rng.integers(1, 6, 20)
        indptr = degrees(deg)
        indices = env.rng.integers(0, rows, int(indptr[-1]))
        indices[::3] = rows - 1
        spec = make_job(env, indptr, r, indices=indices, rows=rows, feat_stride=stride)
        assert (rows - 1) * stride + 4 * r == spec.feat_lines * 64
        specs.append(spec)
    await env.run_jobs(specs)


@cocotb.test()
async def test_repeated_neighbor(dut):
    env = await bring_up(dut)
    specs = []
    for r in (8, 64, 100):
        indptr = degrees([12, 1, 1, 1, 9, 30])
        indices = np.full(int(indptr[-1]), 3)
        indices[20:25] = 5
        specs.append(make_job(env, indptr, r, indices=indices, rows=8))
    await env.run_jobs(specs)


@cocotb.test()
async def test_random_graphs(dut):
    env = await bring_up(dut, budget=400_000)
    specs = []
    for r, avg in ((16, 6), (64, 8), (32, 3), (200, 4)):
        indptr, indices = graphs.uniform(60, avg, 300, env.rng)
        specs.append(make_job(env, indptr, r, indices=indices, rows=300))
    await env.run_jobs(specs)


@cocotb.test()
async def test_rmat_graph(dut):
    env = await bring_up(dut, budget=400_000)
    indptr, indices = graphs.rmat(9, 1500, env.rng)
    await env.run_jobs([make_job(env, indptr, 16, indices=indices, rows=512),
                        make_job(env, indptr, 40, indices=indices, rows=512)])


@cocotb.test()
async def test_mixed_short_rows(dut):
    env = await bring_up(dut)
    specs = []
    for r in (8, 16, 32):
        deg = env.rng.integers(1, 10, 120)
        specs.append(make_job(env, degrees(deg), r, rows=200))
    await env.run_jobs(specs)


@cocotb.test()
async def test_long_degree_zero_run(dut):
    env = await bring_up(dut, budget=400_000)
    deg = np.zeros(10_000, np.int64)
    specs = [make_job(env, degrees(deg), 8),
             make_job(env, degrees([0] * 300 + [2] + [0] * 300 + [1]), 8)]
    await env.run_jobs(specs)


@cocotb.test()
async def test_node_first_offset(dut):
    env = await bring_up(dut)
    indptr = degrees(env.rng.integers(0, 6, 50))
    spec = make_job(env, indptr, 16, node_first=17)
    assert spec.node_count == 33
    await env.run_jobs([spec])


@cocotb.test()
async def test_random_start(dut):
    """Run under the simulator's random two-state start; the body is an ordinary job."""
    env = await bring_up(dut)
    indptr, indices = graphs.uniform(40, 5, 100, env.rng)
    await env.run_jobs([make_job(env, indptr, 24, indices=indices, rows=100)])
