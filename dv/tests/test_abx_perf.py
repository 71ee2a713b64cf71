import cocotb
from cocotb.triggers import ClockCycles

from abx_tb import Latency, TestFailure, bring_up, graphs
from abx_tb.jobs import make_job

WINDOW = 20_000
TARGET = 1.8


@cocotb.test()
async def test_throughput_use_case_1(dut):
    """Uniform graph, average degree 16, 150-cycle fixed latency, no pauses, bypass, FP32 rows of
    64 elements (four lines per edge, as 128 BF16 elements)."""
    env = await bring_up(dut, budget=200_000, latency=Latency(fixed=150), pause=0.0, lite_pause=0.0)
    indptr, indices = graphs.uniform(1_000, 16, 16_384, env.rng)
    spec = make_job(env, indptr, 64, indices=indices, rows=16_384)
    job = env.post(0, spec)
    await env.doorbell(0)

    # the window opens once the feature ports have started
    ports = env.feat_mem
    while sum(p.r_bursts for p in ports) < 2_000:
        await ClockCycles(dut.clk, 100)
        env.check_errors()
        if env.cycles.now > 50_000:
            raise TestFailure("feature reads did not start")
    start = sum(p.r_bursts for p in ports)
    await ClockCycles(dut.clk, WINDOW)
    beats = sum(p.r_bursts for p in ports) - start
    rate = beats / WINDOW
    total = len(job.result.feature_lines)
    dut._log.info("THROUGHPUT use case 1: %.3f feature read beats per cycle over %d cycles "
                  "(requirement %.1f, job %d lines)", rate, WINDOW, TARGET, total)
    print(f"THROUGHPUT use_case_1 beats_per_cycle={rate:.3f} window={WINDOW} target={TARGET}")

    records = await env.wait_records(1)
    env.check_record(env.match(records[0]))
    env.check_rows(job)
    await env.drain()
    env.check_feature_reads()
