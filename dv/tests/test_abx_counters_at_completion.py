from collections import Counter, deque
from itertools import count

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, RisingEdge

from abx_model import predicted_counters
from abx_model.desc import (IN_BF16, LINE, OP_MAX, OP_MEAN, OP_WSUM, OUT_BF16, STATUS_ABORTED,
                            STATUS_OK)
from abx_tb import TestFailure, bring_up, graphs
from abx_tb.env import COUNTERS, REG_ABORT, REG_COUNTER, REG_CTRL
from abx_tb.jobs import degrees, make_job

CTRL_PORT1 = 1
CTRL_COUNTER_CLEAR = 4

# counters in the order they are read, those counted nearest the end of a job first
READ_ORDER = ["ROWS", "EDGES", "PF_N", "PF_DELTA", "PF_D", "PF_B", "CACHE_BYPASS", "FEAT_BEATS0",
              "FEAT_BEATS1", "CACHE_LOOKUP", "CACHE_MISS", "PF_A", "PF_M", "PF_MD", "PF_MF",
              "PF_MP", "PF_ALPHA", "PF_P", "PF_BETA", "CACHE_HIT", "CACHE_MERGE", "ACTIVE",
              "TREE_BUSY", "INDEX_STALL"]

# only the first reads of a snapshot land within a few cycles of the record's answer, so
# each snapshot starts one place further along the order
snapshots = count()


def high(signal):
    return str(signal.value) == "1"


class RecordAnswers:
    """B handshakes of completion record writes, and AR handshakes of the register port.
    Every output write uses AWID 0, so the n-th B answers the n-th AW."""

    def __init__(self, env):
        self.env = env
        base, size_log2 = env.cpl
        self.ring = (base, base + (LINE << size_log2))
        self.addresses = deque()
        self.cycles = []
        self.register_reads = []
        self.waiters = {}
        cocotb.start_soon(self._run())

    def event(self, records):
        """Event set in the cycle of the answer to the given record, counted from bring-up."""
        event = Event()
        if len(self.cycles) >= records:
            event.set()
        else:
            self.waiters[records] = event
        return event

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if high(dut.s_axil_arvalid) and high(dut.s_axil_arready):
                self.register_reads.append(self.env.cycles.now)
            if high(dut.m_axi_out_awvalid) and high(dut.m_axi_out_awready):
                self.addresses.append(int(dut.m_axi_out_awaddr.value))
            if high(dut.m_axi_out_bvalid) and high(dut.m_axi_out_bready):
                if not self.addresses:
                    raise TestFailure("output write answered with no burst outstanding")
                addr = self.addresses.popleft()
                if self.ring[0] <= addr < self.ring[1]:
                    self.cycles.append(self.env.cycles.now)
                    waiter = self.waiters.pop(len(self.cycles), None)
                    if waiter is not None:
                        waiter.set()


class Snapshot:
    """Low words of every counter, read one after another from the cycle in which the
    write of a given completion record is answered, while another coroutine runs the jobs.
    With ctrl given, a counter clear is written first."""

    def __init__(self, env, answers, records, ctrl=None):
        self.env = env
        self.answers = answers
        self.records = records
        self.ctrl = ctrl
        shift = next(snapshots) % len(READ_ORDER)
        self.order = READ_ORDER[shift:] + READ_ORDER[:shift]
        self.event = answers.event(records)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        await self.event.wait()
        self.start = env.cycles.now
        self.answered = self.answers.cycles[self.records - 1]
        if self.ctrl is not None:
            await env.write(REG_CTRL, self.ctrl & CTRL_PORT1 | CTRL_COUNTER_CLEAR)
        values = {}
        for name in self.order:
            values[name] = await env.read(REG_COUNTER + 8 * COUNTERS.index(name))
        self.end = env.cycles.now
        return values

    def where(self):
        first = min((c for c in self.answers.register_reads if c >= self.start), default=None)
        return (f"record answered at cycle {self.answered}, first register AR accepted at cycle "
                f"{first}, reads until cycle {self.end}, {self.order[0]} read first")


class Window:
    """Jobs and port traffic since the last counter clear, which is always made with no job
    in flight."""

    def __init__(self, bench):
        env = bench.env
        self.bench = bench
        self.jobs = []
        self.beats = [port.r_bursts for port in env.feat_mem]
        self.desc_reads = len(env.desc_mem.history)

    def beats_seen(self):
        # every feature read is one beat, which the port monitors check
        return [port.r_bursts - start for port, start in zip(self.bench.env.feat_mem, self.beats)]

    def stream_reads(self):
        history = self.bench.env.desc_mem.history[self.desc_reads:]
        return Counter(addr for _, addr, _ in history if addr in self.bench.stream_lines)


def counter_problems(got, window, cache_built):
    """Exact counts against the model and the identities of the specification's Counters
    section, for a moment with no job in flight."""
    jobs = window.jobs
    statuses = {job.record.status for job in jobs}
    all_ok = statuses <= {STATUS_OK}
    reads = window.stream_reads()
    beats = window.beats_seen()
    problems = []

    # exact counts, for jobs that were not aborted
    if STATUS_ABORTED not in statuses:
        want = predicted_counters([job.result for job in jobs])
        direct = sum(len(job.result.feature_lines) for job in jobs
                     if job.desc.bypass or not cache_built)
        cached = sum(len(job.result.feature_lines) for job in jobs
                     if not (job.desc.bypass or not cache_built))
        exact = [
            ("EDGES", got["EDGES"], want["EDGES"]),
            ("ROWS", got["ROWS"], want["ROWS"]),
            ("PF_N", got["PF_N"], want["PF_N"]),
            ("CACHE_LOOKUP", got["CACHE_LOOKUP"], cached),
            ("FEAT_BEATS0 against R beats on port 0", got["FEAT_BEATS0"], beats[0]),
            ("FEAT_BEATS1 against R beats on port 1", got["FEAT_BEATS1"], beats[1]),
        ]
        if not cached:
            exact += [("FEAT_BEATS0 + FEAT_BEATS1 against line requests",
                       got["FEAT_BEATS0"] + got["FEAT_BEATS1"], direct),
                      ("CACHE_BYPASS against line requests", got["CACHE_BYPASS"], direct)]
        problems += [f"{name} {value}, expected {expected}" for name, value, expected in exact
                     if value != expected]
        if cached and got["CACHE_BYPASS"] < direct:
            problems.append(f"CACHE_BYPASS {got['CACHE_BYPASS']} below the {direct} line "
                            "requests of bypassed jobs")

    # identities whenever no job is in flight
    stream_reads = sum(reads.values())
    identities = [
        ("PF_M = PF_MD + PF_MF", got["PF_M"] == got["PF_MD"] + got["PF_MF"]),
        ("PF_MD = PF_A", got["PF_MD"] == got["PF_A"]),
        ("PF_MF = PF_ALPHA", got["PF_MF"] == got["PF_ALPHA"]),
        ("PF_MP = PF_B", got["PF_MP"] == got["PF_B"]),
        (f"PF_A + PF_B = index and weight line reads ({stream_reads})",
         got["PF_A"] + got["PF_B"] == stream_reads),
        ("every index and weight line read at most once", all(n == 1 for n in reads.values())),
        ("PF_D + PF_DELTA = PF_B", got["PF_D"] + got["PF_DELTA"] == got["PF_B"]),
        ("PF_N >= PF_M", got["PF_N"] >= got["PF_M"]),
        ("PF_P >= PF_B + PF_BETA", got["PF_P"] >= got["PF_B"] + got["PF_BETA"]),
        ("CACHE_HIT + CACHE_MISS + CACHE_MERGE <= CACHE_LOOKUP",
         got["CACHE_HIT"] + got["CACHE_MISS"] + got["CACHE_MERGE"] <= got["CACHE_LOOKUP"]),
        ("FEAT_BEATS0 + FEAT_BEATS1 = CACHE_MISS + CACHE_BYPASS",
         got["FEAT_BEATS0"] + got["FEAT_BEATS1"] == got["CACHE_MISS"] + got["CACHE_BYPASS"]),
    ]
    if all_ok:
        identities += [("PF_A + PF_B = PF_N", got["PF_A"] + got["PF_B"] == got["PF_N"]),
                       ("PF_DELTA = 0", got["PF_DELTA"] == 0)]
    problems += [name for name, ok in identities if not ok]
    return problems


class Bench:
    def __init__(self, env):
        self.env = env
        self.answers = RecordAnswers(env)
        self.cache_built = int(env.dut.CACHE_KB.value) > 0
        self.stream_lines = set()

    def job(self, indptr, row_len, indices=None, rows=None, **fields):
        """make_job with the row-pointer, index and weight arrays each on lines of their own,
        so that every descriptor-port read is told apart by its address."""
        env = self.env
        indptr = np.asarray(indptr, np.int64)
        nodes = len(indptr) - 1
        edges = int(indptr[-1])
        rows = rows or max(8, edges // 2 + 1)
        if indices is None:
            indices = env.rng.integers(0, rows, edges)

        # an array takes 4 bytes per entry and 4 more, so 15 entries modulo 16 fill whole lines
        pointers = np.concatenate([indptr, np.full((15 - len(indptr)) % 16, edges, np.int64)])
        columns = np.concatenate([np.asarray(indices, np.int64),
                                  np.zeros((15 - len(indices)) % 16, np.int64)])
        desc = make_job(env, pointers, row_len, indices=columns, rows=rows,
                        place={"node_count": nodes}, **fields)

        weighted = desc.op == OP_WSUM
        bases = [desc.rowptr_base, desc.col_base, desc.out_base]
        if weighted:
            bases.append(desc.weight_base)
        if any(base % LINE for base in bases):
            raise TestFailure(f"job {desc.job_id}: arrays not placed on whole lines")
        index_end = desc.weight_base if weighted else desc.out_base
        self.stream_lines.update(range(desc.col_base, index_end, LINE))
        if weighted:
            self.stream_lines.update(range(desc.weight_base, desc.out_base, LINE))
        return desc

    async def clear(self):
        env = self.env
        ctrl = await env.read(REG_CTRL)
        await env.write(REG_CTRL, ctrl & CTRL_PORT1 | CTRL_COUNTER_CLEAR)
        return Window(self)

    async def cleared_problems(self, label):
        """Every counter and the high-word latch read 0 after a clear with no job in flight."""
        got = await self.env.counters()
        nonzero = {name: value for name, value in got.items() if value}
        return [f"{label}: counters not 0 after a clear, {nonzero}"] if nonzero else []

    async def run(self, window, ring_jobs, label, during=None, clear=False):
        """Ring the doorbells of the posted jobs, read the counters from the cycle in which the
        last record is answered and check them there, and again once the block is idle. With
        clear, a counter clear is written at that cycle instead and the reads follow it."""
        env = self.env
        dut = env.dut
        jobs = [job for _, posted in ring_jobs for job in posted]
        records = len(self.answers.cycles) + len(jobs)
        ctrl = await env.read(REG_CTRL) if clear else None
        snapshot = Snapshot(env, self.answers, records, ctrl)
        for ring, _ in ring_jobs:
            await env.doorbell(ring)
        if during is not None:
            await during()
        early = await snapshot.task
        dut._log.info("%s: %s, counters %s", label, snapshot.where(), early)

        for record in await env.wait_records(len(jobs)):
            job = env.match(record)
            if during is not None and record.status == STATUS_ABORTED:
                continue
            env.check_record(job)
            env.check_rows(job)
        await env.drain()

        if clear:
            nonzero = {name: value for name, value in early.items() if value}
            if nonzero:
                return [f"{label}: counters read after the clear ({snapshot.where()}) not 0, "
                        f"{nonzero}"]
            return []

        window.jobs += jobs
        problems = [f"{label}, at completion ({snapshot.where()}): {p}"
                    for p in counter_problems(early, window, self.cache_built)]
        late = await env.counters()
        problems += [f"{label}, at idle: {p}"
                     for p in counter_problems(late, window, self.cache_built)]
        moved = {name: (early[name], late[name]) for name in COUNTERS if early[name] != late[name]}
        if moved:
            dut._log.info("%s: counters that changed after the last record was answered "
                          "(at completion, at idle): %s", label, moved)
        dut._log.info("%s: statuses %s, line requests %d, stream reads %d, counters at idle %s",
                      label, [job.record.status for job in jobs],
                      sum(len(job.result.feature_lines) for job in jobs),
                      sum(window.stream_reads().values()), late)
        return problems


async def start(dut, rings=(0,), budget=300_000):
    # no pauses on the register port, so the first read goes out as early as it can
    env = await bring_up(dut, budget=budget, rings=rings, lite_pause=0.0)
    return Bench(env)


def finish(problems):
    if problems:
        raise TestFailure("; ".join(problems[:12]))


@cocotb.test()
async def test_completion_counts_bypassed(dut):
    """Bypassed sum and weighted sum on short and long rows, one job per counter window."""
    bench = await start(dut)
    env = bench.env
    makers = [
        ("bypassed sum, FP32 rows of 16",
         lambda: bench.job(degrees(np.r_[env.rng.integers(0, 9, 50), [0, 0, 0, 40]]), 16)),
        ("bypassed weighted sum, BF16 rows of 100",
         lambda: bench.job(graphs.uniform(40, 6, 64, env.rng)[0], 100, rows=64, op=OP_WSUM,
                           in_fmt=IN_BF16, out_fmt=OUT_BF16)),
        ("bypassed weighted sum, FP32 rows of 8",
         lambda: bench.job(degrees(env.rng.integers(0, 12, 60)), 8, op=OP_WSUM)),
        ("bypassed max, FP32 rows of 33 with a 300-edge hub",
         lambda: bench.job(degrees([3, 300, 0, 7, 1, 12]), 33, op=OP_MAX)),
    ]
    problems = []
    for label, make in makers:
        window = await bench.clear()
        problems += await bench.cleared_problems(label)
        job = env.post(0, make())
        problems += await bench.run(window, [(0, [job])], label)
    finish(problems)


@cocotb.test()
async def test_completion_counts_cached(dut):
    """Cached jobs on small tables, so that lookups hit, miss and merge."""
    bench = await start(dut)
    env = bench.env
    makers = [
        ("cached sum, FP32 rows of 8 from 12 rows",
         lambda: bench.job(graphs.uniform(80, 5, 12, env.rng)[0], 8, rows=12, bypass=0)),
        ("cached weighted sum, FP32 rows of 64 from 40 rows",
         lambda: bench.job(graphs.uniform(50, 6, 40, env.rng)[0], 64, rows=40, op=OP_WSUM,
                           bypass=0)),
        ("cached mean, BF16 rows of 130 from 30 rows",
         lambda: bench.job(graphs.uniform(40, 4, 30, env.rng)[0], 130, rows=30, op=OP_MEAN,
                           in_fmt=IN_BF16, bypass=0)),
    ]
    problems = []
    for label, make in makers:
        window = await bench.clear()
        job = env.post(0, make())
        problems += await bench.run(window, [(0, [job])], label)
    finish(problems)


@cocotb.test()
async def test_completion_counts_back_to_back(dut):
    """Six jobs of two rings in flight together, counters read at the last record."""
    bench = await start(dut, rings=(0, 1))
    env = bench.env
    window = await bench.clear()
    first = [
        bench.job(graphs.uniform(60, 5, 16, env.rng)[0], 16, rows=16, bypass=0),
        bench.job(graphs.uniform(30, 6, 64, env.rng)[0], 96, rows=64, op=OP_WSUM),
        bench.job(degrees([]), 8),
    ]
    second = [
        bench.job(graphs.uniform(50, 4, 24, env.rng)[0], 16, rows=24, op=OP_MAX, in_fmt=IN_BF16,
                  bypass=0),
        bench.job(degrees([0] * 30 + [9, 0, 25] + [0] * 10 + [3]), 64),
        bench.job(graphs.uniform(40, 5, 20, env.rng)[0], 24, rows=20, op=OP_WSUM, bypass=0),
    ]
    ring_jobs = [(0, [env.post(0, d) for d in first]), (1, [env.post(1, d) for d in second])]
    finish(await bench.run(window, ring_jobs, "six jobs back to back"))


@cocotb.test()
async def test_completion_counts_clear_at_record(dut):
    """A clear written in the cycle the previous job's record is answered, then a job whose
    counts must be its own alone."""
    bench = await start(dut)
    env = bench.env
    problems = []

    window = await bench.clear()
    job = env.post(0, bench.job(graphs.uniform(40, 6, 48, env.rng)[0], 64, rows=48, op=OP_WSUM))
    problems += await bench.run(window, [(0, [job])], "weighted sum before the clear")

    # a late event of this job would land after the clear and show in the next window
    job = env.post(0, bench.job(graphs.uniform(60, 5, 16, env.rng)[0], 8, rows=16, bypass=0))
    problems += await bench.run(None, [(0, [job])], "cached sum cleared at its record",
                                clear=True)
    window = Window(bench)
    problems += await bench.cleared_problems("after the clear at the record")

    job = env.post(0, bench.job(graphs.uniform(50, 5, 64, env.rng)[0], 40, rows=64, op=OP_WSUM,
                                bypass=0))
    problems += await bench.run(window, [(0, [job])], "cached weighted sum after the clear")
    finish(problems)


@cocotb.test()
async def test_completion_counts_abort(dut):
    """An aborted job checked through the identities alone, then a job of another ring in a
    fresh window."""
    bench = await start(dut, rings=(0, 1), budget=400_000)
    env = bench.env
    problems = []

    window = await bench.clear()
    victim = env.post(0, bench.job(graphs.uniform(300, 8, 200, env.rng)[0], 64, rows=200,
                                   op=OP_WSUM, bypass=0))

    async def abort():
        await ClockCycles(dut.clk, 1200)
        await env.write(REG_ABORT, 1)

    problems += await bench.run(window, [(0, [victim])], "aborted job", during=abort)
    dut._log.info("aborted job record: %s", victim.record)
    if victim.record.status == STATUS_OK:
        problems.append("the job completed before the abort took effect, so no aborted job "
                        "was checked")
    elif victim.record.status != STATUS_ABORTED:
        problems.append(f"aborted job record {victim.record}")

    window = await bench.clear()
    job = env.post(1, bench.job(graphs.uniform(40, 5, 32, env.rng)[0], 16, rows=32, bypass=0))
    problems += await bench.run(window, [(1, [job])], "cached sum after the abort")
    finish(problems)
