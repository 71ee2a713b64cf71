import time

import cocotb
import numpy as np

from abx_model.desc import ERR_FEAT_READ, LINE, STATUS_ERROR
from abx_tb import Latency, TestFailure, bring_up, graphs
from abx_tb.env import FILL
from abx_tb.jobs import degrees, make_job
from abx_tb.review import bytes_written, hold_lines, in_flight_peak, read_before

PAGE = 4096
ROW_LEN = 1024
ERROR_DELAY = 300
INDEX_LATENCY = 300
HUB_EDGES = 30_000


def timed(dut, started, what):
    dut._log.info("%s took %.1f s wall clock", what, time.monotonic() - started)


# failing node with half its row ready ahead of the error

@cocotb.test()
async def test_failing_node_writes_no_partial_row(dut):
    env = await bring_up(dut, rings=(0, 1), budget=300_000)
    degree = [3, 2, 4, 3, 2, 3]
    failing = 3
    indptr = degrees(degree)
    rows = 32
    indices = env.rng.integers(0, rows - 1, int(indptr[-1]))
    last_edge = int(indptr[failing + 1]) - 1
    # the failing row is named by no other edge, so only the last edge fails
    indices[last_edge] = rows - 1
    spec = make_job(env, indptr, ROW_LEN, indices=indices, rows=rows)

    # every output row starts 2 KB into a 4 KB page
    row_bytes = 4 * ROW_LEN
    span = row_bytes * len(degree)
    out_base = env.alloc.take(span + 2 * PAGE, PAGE) + PAGE // 2
    env.memory.write(out_base, bytes([FILL]) * span)
    env.output_regions.append((out_base, out_base + span))
    spec = spec.copy(out_base=out_base, out_stride=row_bytes)

    victim_row = spec.feat_base + (rows - 1) * spec.feat_stride
    victim_lines = list(range(victim_row, victim_row + row_bytes, LINE))
    faulty = victim_lines[-1]
    env.memory.read_fault_lines.add(faulty)
    held = hold_lines(env.feat_mem, {faulty: ERROR_DELAY})

    job = env.post(0, spec)
    indptr_other, indices_other = graphs.uniform(30, 4, 64, env.rng)
    other = env.post(1, make_job(env, indptr_other, 16, indices=indices_other, rows=64))
    await env.doorbell(0)
    await env.doorbell(1)
    records = await env.wait_records(2)
    for rec in records:
        env.match(rec)
    await env.drain()

    # the stimulus: the faulty line was held while the rest of its row returned
    holds = [h for port in held for h in port.held]
    if len(holds) != 1:
        raise TestFailure(f"faulty line {faulty:#x} read {len(holds)} times, expected once")
    hold = holds[0]
    others = [cycle for port in env.feat_mem for cycle, addr, _ in port.history
              if addr in victim_lines[:-1]]
    if len(others) != len(victim_lines) - 1:
        raise TestFailure(f"{len(others)} reads of the other lines of the failing row, "
                          f"expected {len(victim_lines) - 1}")
    dut._log.info("faulty line requested at cycle %d and answered from cycle %d, the rest of "
                  "its row requested by cycle %d", hold["accepted"], hold["due"], max(others))
    if max(others) + 100 > hold["due"]:
        raise TestFailure("the other lines of the failing row were not requested well ahead of "
                          "the error, so the case was not reached")

    # the record, from the model and from the case itself
    want = job.result.record
    rec = job.record
    expect = (STATUS_ERROR, ERR_FEAT_READ, failing, last_edge, failing)
    if (want.status, want.err, want.node, want.edge, want.rows_written) != expect:
        raise TestFailure(f"model record {want} disagrees with the case {expect}")
    env.check_record(job)
    env.check_record(other)
    env.check_rows(other)

    # rows: earlier nodes in full, nothing from the failing node on
    env.check_rows(job)
    low = out_base + failing * row_bytes
    touched = bytes_written(env.out_mem.written, low, out_base + span)
    if touched:
        first_node = (touched[0] - out_base) // row_bytes
        raise TestFailure(f"{len(touched)} bytes written from the failing node on, first at "
                          f"{touched[0]:#x} (node {first_node}, byte {(touched[0] - out_base) % row_bytes})")
    earlier = bytes_written(env.out_mem.written, out_base, low)
    if len(earlier) != failing * row_bytes:
        raise TestFailure(f"{len(earlier)} bytes of the earlier rows written, expected "
                          f"{failing * row_bytes}")

    # both checks must catch one byte of the failing row
    if not bytes_written({low: 1}, low, out_base + span):
        raise TestFailure("the write monitor check misses a byte of the failing row")
    saved = env.memory.read(low, 1)
    env.memory.write(low, bytes([saved[0] ^ 0xFF]))
    try:
        env.check_rows(job)
    except TestFailure:
        pass
    else:
        raise TestFailure("the memory check misses a byte of the failing row")
    finally:
        env.memory.write(low, saved)


# next job's index stream behind a hub that fills the index buffer

@cocotb.test()
async def test_next_job_waits_for_hub_index_stream(dut):
    # the budget is about twice the run, so a hang ends within the run time-out
    env = await bring_up(dut, budget=100_000)
    env.desc_mem.latency = Latency(fixed=INDEX_LATENCY)

    # cached on a 64-line table, so gathers hit and the index stream sets the pace
    rows = 64
    indptr_a = degrees([4, 6, HUB_EDGES])
    hub = make_job(env, indptr_a, 16, rows=rows, bypass=0)
    indptr_b, indices_b = graphs.uniform(40, 5, rows, env.rng)
    follower = make_job(env, indptr_b, 16, indices=indices_b, rows=rows)

    started = time.monotonic()
    await env.run_jobs([hub, follower])
    timed(dut, started, f"hub of {HUB_EDGES} edges and its follower ({env.cycles.now} cycles)")

    def lines(base, count):
        return set(range(base // LINE * LINE, base + 4 * count, LINE))

    history = env.desc_mem.history
    hub_index = lines(hub.col_base, int(indptr_a[-1]))
    next_index = lines(follower.col_base, int(indptr_b[-1]))
    next_pointers = lines(follower.rowptr_base, len(indptr_b))
    cycle = {}
    for c, addr, _ in history:
        cycle.setdefault(addr, c)
    last_hub = max(hub_index)
    # a line holding both row pointers and indices of the next job is read once for each
    shared = next_index & next_pointers
    early = read_before(history, next_index, last_hub, shared)
    if early is None:
        raise TestFailure(f"last index line {last_hub:#x} of the hub job never read")
    first_pointer = min(cycle[a] for a in next_pointers)
    first_index = min(cycle[a] for a in next_index - shared)
    peak = in_flight_peak(history, hub_index, INDEX_LATENCY)
    dut._log.info("hub: last index line requested at cycle %d, peak %d index lines in flight; "
                  "next job: first row-pointer read at %d, first index read at %d",
                  cycle[last_hub], peak, first_pointer, first_index)
    if early:
        raise TestFailure(f"{len(early)} index lines of the next job requested before the hub's "
                          f"last index line, first {early[0]:#x} at cycle {cycle[early[0]]}")
    if first_pointer > cycle[last_hub]:
        raise TestFailure("the next job's row pointers were read after the hub's last index line, "
                          "so its stream never waited on the hub and the case was not reached")

    # the order check must catch one index line of the next job moved ahead
    line = max(next_index - shared)
    moved = [(0, line, 0)] + history
    if read_before(moved, next_index, last_hub, shared) != [line]:
        raise TestFailure("the order check misses an early index read of the next job")
