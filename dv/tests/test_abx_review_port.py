import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from abx_model import fp
from abx_model.desc import IN_FP32, IN_INT8, OP_WSUM, OUT_FP32, OUT_INT32
from abx_tb import Latency, TestFailure, bring_up, graphs, seed_from_env
from abx_tb.env import COUNTERS, REG_COUNTER, REG_CPL_PROD, REG_CTRL
from abx_tb.jobs import degrees, make_job
from abx_tb.memory import pauses
from abx_tb.port1 import PortWatch, wait_presented, wait_status, write_ctrl
from abx_tb.streams import move_streams

CACHED = int(cocotb.top.CACHE_KB.value) != 0
# AR transfers that port 1 may still complete after a write clearing port1_enable
PORT1_BOUND = 14 if CACHED else 6


# traffic

def mixed_job(env, nodes, hot_rows=8, rows=2000, hot_share=0.5, **fields):
    """Cached job whose edges name a few hot rows, which pile up on fills in flight, or a
    large table, which misses."""
    indptr = degrees(env.rng.integers(4, 24, nodes))
    edges = int(indptr[-1])
    indices = env.rng.integers(0, rows, edges)
    hot = env.rng.random(edges) < hot_share
    indices[hot] = env.rng.integers(0, hot_rows, int(hot.sum()))
    return make_job(env, indptr, 16, indices=indices, rows=rows, bypass=0, **fields)


def bypass_job(env, nodes):
    indptr, indices = graphs.uniform(nodes, 6, 400, env.rng)
    return make_job(env, indptr, 64, indices=indices, rows=400, bypass=1)


class Traffic:
    """Keeps jobs posted on the rings ahead of the completion records, so that a change of
    the port-1 setting always meets reads in flight, and checks the records as they land."""

    def __init__(self, env, makers, ahead=4):
        self.env = env
        self.makers = makers
        self.ahead = ahead
        self.jobs = []
        self.done = 0

    async def take_records(self, count):
        env = self.env
        for rec in await env.wait_records(count):
            job = env.match(rec)
            env.check_record(job)
            env.check_rows(job)
            self.done += 1

    async def top_up(self):
        env = self.env
        published = await env.read(REG_CPL_PROD)
        fresh = (published - env.cpl_seen) % (1 << env.cpl[1])
        if fresh:
            await self.take_records(fresh)
        if len(self.jobs) - self.done >= self.ahead:
            return
        for ring, make in self.makers.items():
            self.jobs.append(env.post(ring, make()))
        for ring in self.makers:
            await env.doorbell(ring)

    async def finish(self):
        await self.take_records(len(self.jobs) - self.done)
        await self.env.drain(max_cycles=40_000)


def cache_identities(got, jobs):
    lines = sum(len(j.result.feature_lines) for j in jobs)
    cached = sum(len(j.result.feature_lines) for j in jobs if not j.desc.bypass)
    beats = got["FEAT_BEATS0"] + got["FEAT_BEATS1"]
    problems = []
    if CACHED and got["CACHE_LOOKUP"] != cached:
        problems.append(f"CACHE_LOOKUP {got['CACHE_LOOKUP']} for {cached} cached line requests")
    if beats != got["CACHE_MISS"] + got["CACHE_BYPASS"]:
        problems.append(f"{beats} feature beats for {got['CACHE_MISS']} misses and "
                        f"{got['CACHE_BYPASS']} reads around the cache")
    if not CACHED and beats != lines:
        problems.append(f"{beats} feature beats for {lines} line requests without a cache")
    return problems


async def counter_low(env, name):
    return await env.read(REG_COUNTER + 8 * COUNTERS.index(name))


# port-1 bound after a disabling write

HELD_PHASES = range(-3, 11)
FREE_ROUNDS = 6


async def disable_round(env, watch, held, phase):
    """Clear port1_enable and set it again. With held, ARREADY of port 1 is held low until
    reads wait at every stage, then released phase cycles after the write's AW and W
    handshakes (before them for a negative phase). Returns the port-1 AR transfers counted
    from the write's first BVALID cycle and from its handshake, and the cycles between the
    two."""
    dut = env.dut
    port = env.feat_mem[1]
    if held:
        port.hold(True)
        await wait_presented(env, 1, 80, 4_000)
        if phase < 0:
            port.hold(False, odds=0.0)
            await ClockCycles(dut.clk, -phase)
        else:
            watch.arm(phase, lambda: port.hold(False, odds=0.0))
    else:
        await ClockCycles(dut.clk, int(env.rng.integers(0, 16)))
    handshake, bvalid = await write_ctrl(env, watch, 0)
    await wait_status(env, 0, 20_000)
    off = watch.cycle
    port.hold(False)
    await ClockCycles(dut.clk, 2)
    if port.outstanding:
        raise TestFailure(f"port 1 has {port.outstanding} reads outstanding with "
                          "STATUS.port1_active low")
    await ClockCycles(dut.clk, int(env.rng.integers(20, 60)))
    enabled, _ = await write_ctrl(env, watch, 1)
    late = watch.within(watch.ar[1], off, enabled)
    if late:
        raise TestFailure(f"{len(late)} AR transfers on port 1 after STATUS.port1_active read 0 "
                          f"(cycle {off}), first at {late[0]}")
    await wait_status(env, 1, 20_000)
    return (len(watch.within(watch.ar[1], bvalid, enabled)),
            len(watch.within(watch.ar[1], handshake, enabled)), bvalid - handshake)


@cocotb.test()
async def test_port1_disable_bound_sweep(dut):
    """The disabling write lands at every phase of a port-1 ARREADY release around it, and at
    random points of free-running traffic, over cached and bypassed reads."""
    env = await bring_up(dut, rings=(0, 1), budget=30_000, lite_pause=0.0,
                         latency=Latency(low=30, high=120, seed=seed_from_env()))
    if not await env.read(REG_CTRL) & 1:
        raise TestFailure("port 1 not enabled out of reset on this build")
    watch = PortWatch(env)

    # small cached and bypassed jobs alternate, so that fills and non-allocating reads of one
    # job meet the bypassed reads of the next at port 1
    traffic = Traffic(env, {0: lambda: mixed_job(env, 12, rows=4000, hot_share=0.3),
                            1: lambda: bypass_job(env, 8)})

    rounds = [(True, phase) for phase in HELD_PHASES] + [(False, 0)] * FREE_ROUNDS
    counts = []
    early = []
    for held, phase in rounds:
        await traffic.top_up()
        transfers, from_handshake, delay = await disable_round(env, watch, held, phase)
        counts.append(transfers)
        early.append(from_handshake)
        dut._log.info("%s, phase %d: %d port-1 AR transfers from the first BVALID cycle (%d from "
                      "the AW and W handshake, BVALID %d cycles after it), bound %d",
                      "ARREADY held" if held else "free", phase, transfers, from_handshake, delay,
                      PORT1_BOUND)
        if transfers > PORT1_BOUND:
            env.deferred.append(f"{transfers} port-1 AR transfers after the first BVALID of the "
                                f"disabling write ({'held' if held else 'free'}, phase {phase}), "
                                f"at most {PORT1_BOUND} allowed")
    dut._log.info("port-1 AR transfers after a disabling write: at most %d from the first BVALID "
                  "cycle and %d from the AW and W handshake over %d rounds, bound %d", max(counts),
                  max(early), len(counts), PORT1_BOUND)
    print(f"PORT1_BOUND max_transfers={max(counts)} from_handshake={max(early)} "
          f"rounds={len(counts)} bound={PORT1_BOUND}")

    await traffic.finish()
    problems = cache_identities(await env.counters(), traffic.jobs)
    if problems:
        raise TestFailure("; ".join(problems))
    env.check_bursts()
    env.check_desc_reads()
    env.raise_deferred()


# fills returning while a port-1 change waits

CHANGES = 4


def squeeze(env, port, turn):
    """Hold AR of the giving port mostly stalled, so the change waits; None restores both."""
    for index in (0, 1):
        odds = 0.85 if index == port else env.pause
        env.feat_mem[index].ar.set_pause_generator(pauses(odds, env.seed * 37 + 5 * turn + index))


async def pending_change(env, watch, enable, turn):
    """Write the setting with the giving port squeezed and return the length of the wait,
    the R beats of each port and the hits seen during it, and the cycle of the change."""
    squeeze(env, 0 if enable else 1, turn)
    hits = await counter_low(env, "CACHE_HIT")
    ctrl = await env.read(REG_CTRL)
    handshake, _ = await write_ctrl(env, watch, ctrl & ~7 | enable)
    await wait_status(env, enable, 30_000)
    changed = watch.cycle
    hits = (await counter_low(env, "CACHE_HIT") - hits) % (1 << 32)
    squeeze(env, None, turn)
    beats = [len(watch.within(watch.r[p], handshake, changed)) for p in (0, 1)]
    return changed - handshake, beats, hits, changed


@cocotb.skipif(not CACHED, reason="needs the feature cache")
@cocotb.test()
async def test_port1_change_with_fills_waiting(dut):
    """Hot rows and misses on two rings under random latency and backpressure on both feature
    ports, with port 1 disabled and enabled again while fills return and hits queue."""
    seed = seed_from_env()
    env = await bring_up(dut, rings=(0, 1), budget=30_000, pause=0.3,
                         latency=Latency(low=20, high=160, seed=seed))
    watch = PortWatch(env)
    traffic = Traffic(env, {0: lambda: mixed_job(env, 40), 1: lambda: mixed_job(env, 40, hot_rows=4)},
                      ahead=3)
    await traffic.top_up()
    await ClockCycles(dut.clk, 400)

    waits = []
    for turn in range(CHANGES):
        await traffic.top_up()
        off = await pending_change(env, watch, 0, turn)
        await ClockCycles(dut.clk, 2)
        if env.feat_mem[1].outstanding:
            raise TestFailure(f"port 1 has {env.feat_mem[1].outstanding} reads outstanding with "
                              "STATUS.port1_active low")
        await ClockCycles(dut.clk, int(env.rng.integers(100, 300)))
        await traffic.top_up()
        late = watch.within(watch.ar[1], off[3])
        if late:
            raise TestFailure(f"{len(late)} AR transfers on port 1 after STATUS.port1_active read "
                              f"0 (cycle {off[3]}), first at {late[0]}")
        on = await pending_change(env, watch, 1, turn)
        waits += [off[:3], on[:3]]
        dut._log.info("round %d: disable waited %d cycles (%s R beats on ports 0 and 1, %d hits), "
                      "enable waited %d cycles (%s R beats, %d hits)", turn, off[0], off[1], off[2],
                      on[0], on[1], on[2])
        await ClockCycles(dut.clk, int(env.rng.integers(100, 300)))

    # the case: fills returned and lookups hit while a change was waiting
    if not all(sum(beats) for _, beats, _ in waits):
        raise TestFailure(f"stimulus: a change saw no read return while it waited: {waits}")
    if not sum(hits for _, _, hits in waits):
        raise TestFailure(f"stimulus: no lookup hit while a change waited: {waits}")

    await traffic.finish()
    got = await env.counters()
    dut._log.info("cache counters: %s", {k: v for k, v in got.items() if k.startswith(("CACHE", "FEAT"))})
    problems = cache_identities(got, traffic.jobs)
    if problems:
        raise TestFailure("; ".join(problems))
    env.check_bursts()
    env.check_desc_reads()


# weighted sums with unequal line phases of the index and weight arrays

# byte offsets of col_base and weight_base within a line
PHASES = [(0, 4), (4, 0), (0, 32), (32, 0), (12, 44), (60, 0), (0, 60), (20, 52), (16, 48), (36, 8),
          (28, 4), (44, 24)]
# features, output, row length and the INT8 fields
FORMATS = [
    (IN_FP32, OUT_FP32, 16, {}),
    (IN_FP32, OUT_FP32, 100, {}),
    (IN_INT8, OUT_INT32, 32, {"wfrac": 6}),
    (IN_INT8, OUT_INT32, 200, {"wfrac": 11}),
    (IN_FP32, OUT_FP32, 8, {}),
    (IN_INT8, OUT_FP32, 16, {"wfrac": 9, "int8_scale": int(fp.bits32(np.float32(0.0213)))}),
    (IN_FP32, OUT_FP32, 64, {}),
    (IN_INT8, OUT_FP32, 130, {"wfrac": 3, "int8_scale": int(fp.bits32(np.float32(-1.75)))}),
]


def phase_job(env, case, phases):
    """Weighted sum over short and long nodes, a later first node on every other job, with
    its index and weight arrays moved to the given line phases."""
    in_fmt, out_fmt, row_len, fields = case
    nodes = 24
    degree = np.where(env.rng.random(nodes) < 0.4, env.rng.integers(0, 4, nodes),
                      env.rng.integers(10, 48, nodes))
    indptr = degrees(degree)
    rows = 96
    indices = env.rng.integers(0, rows, int(indptr[-1]))
    first = int(env.rng.integers(1, 5)) if env.rng.random() < 0.5 else 0
    spec = make_job(env, indptr, row_len, indices=indices, rows=rows, op=OP_WSUM, in_fmt=in_fmt,
                    out_fmt=out_fmt, node_first=first, bypass=int(env.rng.integers(0, 2)),
                    **fields)
    return move_streams(env, spec, *phases)


@cocotb.test()
async def test_weighted_sum_line_phases(dut):
    """FP32 and INT8 features, FP32 and fixed-point weights, rows short and long, index and
    weight arrays at different offsets within a line, against the model."""
    env = await bring_up(dut, budget=40_000)
    specs = []
    for i, phases in enumerate(PHASES):
        specs.append(phase_job(env, FORMATS[i % len(FORMATS)], phases))
    for i, spec in enumerate(specs):
        dut._log.info("job %d: format %s, row length %d, col_base %% 64 = %d, weight_base %% 64 = "
                      "%d, first node %d, %d edges", i, FORMATS[i % len(FORMATS)][:2], spec.row_len,
                      spec.col_base % 64, spec.weight_base % 64, spec.node_first,
                      env.memory.u32(spec.rowptr_base + 4 * (spec.node_first + spec.node_count))
                      - env.memory.u32(spec.rowptr_base + 4 * spec.node_first))
    jobs = await env.run_jobs(specs)
    got = await env.counters()
    edges = sum(j.result.edges for j in jobs)
    index = sum(j.result.index_lines + j.result.weight_lines for j in jobs)
    if got["EDGES"] != edges or got["PF_N"] != index:
        raise TestFailure(f"EDGES {got['EDGES']} and PF_N {got['PF_N']}, model {edges} and {index}")


RATE_LATENCY = 40
RATE_PHASES = [(0, 0), (0, 4), (0, 16), (0, 32), (12, 44), (60, 0)]
RATE_FLOOR = 0.95


async def edge_rate(env, spec, edges):
    """Run one job alone and return EDGES and INDEX_STALL per cycle over the middle of it,
    from 15% to 85% of its edges."""
    await env.write(REG_CTRL, 1 | 4)
    job = env.post(0, spec)
    await env.doorbell(0)
    samples = []
    while True:
        done = await counter_low(env, "EDGES")
        stall = await counter_low(env, "INDEX_STALL")
        samples.append((done, stall, env.cycles.now))
        if done >= edges:
            break
        if env.cycles.now > env.cycle_budget:
            raise TestFailure(f"watchdog: {done} of {edges} edges after {env.cycles.now} cycles")
        await ClockCycles(env.dut.clk, 48)
    middle = [s for s in samples if 0.15 * edges <= s[0] <= 0.85 * edges]
    if len(middle) < 4:
        raise TestFailure(f"only {len(middle)} samples in the middle of the job: {samples}")
    first, last = middle[0], middle[-1]
    window = last[2] - first[2]
    rec = (await env.wait_records(1))[0]
    env.check_record(env.match(rec))
    env.check_rows(job)
    await env.drain()
    return (last[0] - first[0]) / window, (last[1] - first[1]) / window, window


@cocotb.skipif(not CACHED, reason="needs the feature cache, so that the index side sets the rate")
@cocotb.test()
async def test_weighted_sum_line_phase_rate(dut):
    """One cached weighted sum on a hot 64-row table, run at several line phases of its index
    and weight arrays with a fixed latency and no pauses, edges per cycle compared. Rows of
    8 INT8 elements leave retire, unpack and the tree room for more than four edges per
    cycle, so the index side and gather's four lookups set the rate."""
    env = await bring_up(dut, budget=30_000, latency=Latency(fixed=RATE_LATENCY), pause=0.0,
                         lite_pause=0.0)
    indptr = degrees(np.full(100, 40))
    indices = env.rng.integers(0, 64, int(indptr[-1]))
    weights = fp.bits32((env.rng.standard_normal(len(indices)) * 2).astype(np.float32))
    rates = {}
    for phases in RATE_PHASES:
        spec = make_job(env, indptr, 8, indices=indices, rows=64, op=OP_WSUM, in_fmt=IN_INT8,
                        out_fmt=OUT_INT32, wfrac=6, weights=weights, bypass=0)
        spec = move_streams(env, spec, *phases)
        rates[phases] = await edge_rate(env, spec, int(indptr[-1]))
        dut._log.info("col_base %% 64 = %d, weight_base %% 64 = %d: %.3f edges per cycle, %.3f "
                      "index stall cycles per cycle, over %d cycles", *phases, *rates[phases])
        print(f"LINE_PHASE col={phases[0]} weight={phases[1]} edges_per_cycle="
              f"{rates[phases][0]:.3f} index_stall={rates[phases][1]:.3f}")
    reference = rates[RATE_PHASES[0]][0]
    slow = {p: round(r[0], 3) for p, r in rates.items() if r[0] < RATE_FLOOR * reference}
    if slow:
        raise TestFailure(f"edges per cycle below {RATE_FLOOR} of the {reference:.3f} of equal "
                          f"phases: {slow}")
